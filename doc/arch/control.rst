Control, sequencer and slot scheduler
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The control unit turns APB writes into frame contexts, starts rows, hands out tokens and sends every
slice in its slot. It is built from seven modules:

- ``bly_reset_sync``, one per reset, synchronizes assertion and release;
- ``bly_reg_file`` holds the APB slave, the shadow, pending and active banks, counters and the
  interrupt, with two ``bly_cfg_check`` range checkers;
- ``bly_frame_ctx`` holds the two frame context entries and answers every start of frame;
- ``bly_seq`` applies the row start rule and runs the five stage slot counters;
- ``bly_rate_ctrl`` computes the QP of the CTU in search before search ranks its modes;
- ``bly_slot_sched`` drives ``m_slice`` from a slot queue;
- ``bly_slice_buffer`` keeps the two halves of the slice buffer.

The shared records are in ``bly_pkg``. The register map, the event numbering, the configuration
bank and the slot descriptors that only these modules use are in ``bly_ctrl_pkg``.

Resets
""""""

``bly_reset_sync`` samples its raw reset with three flops and delays the result by one more. None
of the four flops has an asynchronous reset, so assertion reaches the logic on a clock edge as well
as release. The first sampling flop can go metastable, so only the second reads it. The module
drives five signals:

.. list-table::
   :header-rows: 1

   * - output
     - high when
     - used as
   * - ``rst_n_out``
     - out of reset
     - asynchronous reset of the domain's flops
   * - ``rst_warn``
     - in the one cycle before ``rst_n_out`` falls
     - RAM enable block and capture block
   * - ``rst_gate``
     - out of reset and not in the warning cycle
     - data, wherever another domain's logic must know the state of this one
   * - ``rst_warn_next``, ``rst_gate_next``
     - ``rst_warn`` or ``rst_gate`` will be high in the next cycle
     - D input of a unit's own copy of the warning or gate

Assertion takes effect at the fourth edge after the raw input falls, and the warning covers the
third. Release takes effect at the fourth edge after the raw input rises. ``rst_gate`` exists so
that no reset net is also read as data, which lint reports as a mixed use.

The look-ahead outputs are formed from the second and third sampling flops and the last flop, never
from the first. A unit that gates an output port with the warning or the gate loads a plain flop
from the look-ahead and gates with that flop. Without it the path from the synchronizer through the
unit to its port would have no budget under the composing port budgets (Area and timing). The copy
has no reset, and it equals the synchronizer's own signal in every cycle from the second edge after
the synchronizer flops hold known values. The third sampling flop was added for this, and it moves
every reset edge of the Interface specification one cycle later than with two.

Registers
"""""""""

No output of ``bly_reg_file`` depends on an input port in the same cycle. Every output is a flop
or an AND of flops, so the unit adds no combinational path between the APB host and the core.

The read mux is registered in every cycle in which ``psel`` is high, so the access phase returns
the value captured at the end of the cycle before it.

The unit reads the gates only through flops loaded from the look-ahead. ``core_gate_q`` is a copy
without reset of ``core_rst_gate_next`` AND ``apb_rst_gate_next``, so it is low in a warning cycle
of either domain, and every path from the core into the registers passes through it. The register
gate itself enters only the ``pready`` flop and the flop that drives ``ctrl_core_enable``
(``ENABLE`` AND the register gate). Out of reset the register gate is low only in the warning
cycle, and ``apb_rst_n`` clears every control flop loaded in that cycle at the next edge, so no
other flop needs it. A bare copy of the register gate is avoided on purpose: a flop whose D pin
is an input port misses hold at the slow corner under the minimum input delay.

``pready`` is one flop. It is loaded with the register gate of the next cycle, with the wait state
of a MIP window write removed. The flop is still held by the reset at the release edge, so the
first access after a register reset waits one extra cycle, and its read data is never captured
while the flops are still in reset. The wait state is decided from the cycle before: in a
setup phase or a waiting access phase ``paddr`` and ``pwrite`` hold into the next cycle, so a MIP
window write whose second access cycle does not follow loads the flop low. A cycle that completes
an access loads it without the wait term, so ``pready`` is high in the idle cycle after an access.
The flop may be high in a setup phase that a wait state follows, which APB ignores.

The decode error is captured with the read data, and ``pslverr`` also rises when a MIP table access
meets the core reset, through ``core_gate_q``. ``STATUS.CORE_RESET`` is the one bit not taken from
the captured data. It is ``core_gate_q`` of the completing cycle, ORed in after the read data flop.

A write to the MIP table window has one wait state. Two flops follow it through its access phase:
the first raises ``ctrl_mip_wr_prepare`` if the setup cycle was not refused, the second raises
``ctrl_mip_wr_valid`` in the cycle that ``pready`` rises. ``pready`` is high for a MIP window write
only in the second access cycle, so an access held by the register reset starts the two flops again
after release (see MIP table copies). ``ctrl_mip_wr_valid`` is the AND of the second flop, the
``pready`` flop and ``core_gate_q``, so the table is never written while ``pready`` is low, also
not in a register warning that falls on the second access cycle. ``ctrl_mip_wr_prepare`` is gated by
``core_gate_q``, so neither strobe is high in a warning cycle of either domain. A core reset in
the first access cycle refuses the write through the decode of that cycle, and one in the second
through ``pslverr``, which rises as the strobe is held back.

Shadow writes merge by byte lane. A commit copies the whole shadow bank into the pending bank
and loads a settle counter with ``COMMIT_SETTLE - 1``. A ``bly_cfg_check`` instance checks the
pending bank in four pipeline stages:

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - field limits, ``W = ceil(width / 16)``
   * - 2
     - ``P``, ``OFFSET_MIN`` and the product ``bpp16 x W``
   * - 3
     - ``SLOT_BEATS``, ``2 P - D_READY`` and the lower offset bound
   * - 4
     - the upper offset bound, ``OFFSET + SLOT_BEATS <= 2 P - D_READY``

Each multiply by 448 is two shifts and a subtract. The pending bank is offered to a start of frame
only when the settle counter is zero, which is exactly when the check result belongs to it. A
second checker on the shadow registers drives ``STATUS.SHADOW_VALID``.

Events from the core pass one register stage, gated by ``core_gate_q``, before they reach
the counters and ``IRQ_STATUS``. A counter write and an event of the same cycle therefore meet at
that stage. The add of each counter is the only arithmetic between that stage and the counter.

Frame contexts
""""""""""""""

``bly_frame_ctx`` holds the two entries and their ``used`` flags, and every one of its outputs
leaves a flop. The input unit decides each start of frame (see the Input chapter) and sends a
registered request in the cycle after the beat: ``input_ctrl_sof_open`` with the entry index
``input_ctrl_sof_ctx`` when an entry was free, and ``input_ctrl_sof_numbered`` for every numbered
start of frame. At the edge that ends that cycle:

- the frame contexts write the entry from ``reg_ctx_bank``, ``reg_ctx_frame_number`` and the
  capture time, and set its ``used`` flag and ``ctrl_seq_ctx_open`` when ``reg_ctx_bank_valid`` is
  high;
- the registers count ``FRAME_NUMBER`` on ``input_ctrl_sof_numbered`` and take the bank on
  ``input_ctrl_sof_open`` (their ports ``ctx_reg_sof_numbered`` and ``ctx_reg_bank_taken``).

The entry therefore holds the number and bank that stood before the edge at which the registers
move on, and a start of frame in the next cycle finds both advanced. Every free entry takes
``time_ns`` in each cycle in which it does not open, so an entry that opens keeps the time of the
beat's cycle. An entry is written only when it opens. The ``used`` flags go to the input as
``ctrl_input_ctx_used`` and to the registers, and ``seq_ctrl_ctx_release`` clears one.

Sequencer
"""""""""

Ready rows enter a four-entry queue, each entry with its own wait counter. The counter covers
``D_READY`` less the two-cycle latency of the row-ready pulse and the cycle of the start decision,
so a row that meets no other term starts exactly ``D_READY`` after the beat that completed it. An
entry whose wait has run out without a start is marked late.

The other three terms of the row start rule are down-counters, loaded at each row start and
saturating at zero:

.. list-table::
   :header-rows: 1

   * - counter
     - loaded with
     - the head row may start when
   * - ``period_left_q``
     - ``P - 1`` of the row just started
     - it is zero
   * - ``slot_left_q``
     - ``OFFSET + SLOT_BEATS - 1`` of the row just started
     - it is at most the head row's ``OFFSET``
   * - ``slot_left_prev_q``
     - the previous value of ``slot_left_q``
     - it is at most ``4 x 448``

``P``, ``SLOT_BEATS`` and the budget in bytes of each entry are computed in two stages from the
frame context after it is written. The first row of a frame is ready at least one line later, so
they are always settled.

A row start loads the fetch slot with column 0, and every fetch handoff loads the next column
until ``last_col``. Each of the five ``bly_seq_slot`` instances holds its token, counts 0 to 447
and loads the next stage at count 447. The decide stage takes ``rc_seq_qp`` in place of the token's
QP. The CTU buffer entry is a two-bit count of fetch loads.

Each entry has an outstanding count, raised by every row-ready pulse and lowered by every slot end
of that entry, and a closed flag set by ``input_seq_frame_close``. ``seq_ctrl_ctx_release`` is high
for an open entry that is closed and has nothing outstanding, so a frame with no ready row is
released in the cycle after its closure.

Rate control
""""""""""""

Rate control keeps the last bit report of code, with a running sum that restarts at ``first_col``,
the last bound of the commit with a count of fallback CTUs that also restarts at ``first_col``, and
the complexity of search, each with the token of its stage. Code reports at a count that depends on
its CTU's bins, so the running sum and its token are copied at code count 447 and the rule reads
the copy. The fallback count saturates at 15, which already lifts every QP to ``QP_MAX``.

Two registers hold the expected bits ``G`` of the two CTUs searched last. They are cleared at
count 0 of the search slot of ``first_col``, so their sum is ``H(k)`` for every ``k``, including
the first three CTUs, and CTU 0 never sees the expected bits of the previous row. ``G(k)`` needs
one product of ``T`` (10 bits) and an entry of ``P`` (9 bits), which has a stage of its own at
count 22.

For the load floor the commit's coder cycles ``C`` and fallback flag are registered with its bound,
and three registers hold the load margins ``QP - QN`` (9 bits, signed) of the three CTUs searched
last. ``QN`` needs ``3 x L`` (8 bits times a constant, an add of ``L`` and ``2 L``) and no table.
The relief needs a subtract, an arithmetic shift by 4, a subtract and a clamp, all on 11 bits.

.. list-table::
   :header-rows: 1

   * - search count
     - action
   * - 0
     - both expected-bits registers cleared when the token has ``first_col``
   * - 16
     - complexity ``X(k)`` arrives
   * - 17
     - ``L(X(k) + 1)`` and ``L(bpp16)`` registered
   * - 18
     - known spend ``K(k)``, plan ``k x 15 x bpp16``, ``H(k)``, ``delta(k)`` and ``N(k)`` registered,
       with ``QN(k)``, ``QN(k) + 7`` and the relief ``rl(k)`` from ``C`` and the margin of CTU
       ``k - 3``
   * - 19
     - deviation ``D(k)``, ``dqb(k)``, ``QEu(k)`` (the larger of ``QEc(k)`` and ``QL(k) + 7``), the
       sum of ``QE(k)`` and ``dqf(k)``, and the limits ``max(lo(k), QF(k))`` and
       ``max(hi(k), QF(k))`` of the QP registered. For ``k < 3`` ``lo`` and ``hi`` are formed from
       ``QP_BASE`` or from ``rc_qp_q``, which still holds ``QP(k - 1)``
   * - 20
     - ``QP(k)``, the sum of the two terms clamped to ``lo(k)`` to ``hi(k)``, registered in
       ``rc_qp_q``, which drives ``rc_search_qp`` and ``rc_seq_qp``
   * - 21
     - margin ``m(k)`` and exponent ``e(k)`` registered, load margin ``QP(k) - QN(k)`` shifted into
       the first of its three registers
   * - 22
     - product ``T x P[e(k) mod 8]`` registered
   * - 23
     - ``G(k)`` shifted into the first expected-bits register, its old value into the second
   * - 21 to 447
     - ``QP(k)`` held, search lambda taken at 21, token loaded at 447

The QP register loads only at search count 20, so it keeps ``QP(k - 1)`` until then. The
sequencer reads it only at count 447 and search only from count 21, so neither sees the change.
The limits are registered at count 19, so count 20 holds one add of two terms and one clamp. The
counts are ``SEARCH_COMPLEXITY_COUNT``, ``RC_SAMPLE_COUNT``, ``RC_DEVIATION_COUNT``,
``RC_QP_COUNT``, ``SEARCH_LAMBDA_COUNT`` and ``CODE_BITS_LAST_COUNT`` in ``bly_pkg``. The checker
asserts that:

- the spend copy belongs to CTU ``k - 4`` and the bound to CTU ``k - 3`` of the same row and entry,
- code reports its bits no later than ``CODE_BITS_LAST_COUNT``,
- both expected-bits registers are zero at count 18 of CTU 0,
- ``rc_qp_q`` changes only at count 20 of a search slot and then lies in 0 to ``QP_MAX``,
- the QP of a CTU with ``k < 3`` lies within 12 of ``R(k)`` or equals ``QF(k)``,
- ``rc_qp_q`` is never below ``QF(k)``.

Slot scheduler and slice buffer
"""""""""""""""""""""""""""""""

The sequencer pushes a slot descriptor at every row start. The scheduler stamps it with a due time
``now + OFFSET - 2`` on a free-running 24-bit counter, which is the cycle that loads beat 0 into the
output register. Slots run back to back at the earliest, so one nominal slot counter serves all.
It counts every slot to its end, whether the slice is sent, cut or dropped. A flop set one cycle
ahead marks the cycle that loads the slot's last beat, which is possible because a slot holds at
least 20 beats. In that cycle ``sched_sbuf_slot_done`` is high, and the slice buffer switches its
read half, slice record included, at the end of it. ``sched_seq_slot_end`` follows one cycle later
and counts against the entry's outstanding rows. That is also the cycle in which a slot that
follows back to back loads its first beat, which happens when the last-slot term starts a row.
The new slot then finds the record of its own half already in place.

Header beats come from the frame context and the slice record of the read half. Payload beats are
read one cycle ahead from the half, and the last payload beat is masked to the payload length. The
read request and address are registered, set one cycle ahead from the slot counter, the payload
length of the slot and a send flag. The request of a cycle does not wait for that cycle's
``m_slice_tready``. We need no prefetch stage for this, because the bus never holds a beat without
cutting the slice. A stall clears the send flag at the end of the stall cycle, so the words read
in the stall cycle and in the cycle before it are never used, as the macro does not hold its
output. Note that ``m_slice_tready`` still decides whether a beat is loaded into the output
register, but it reaches only flops of the scheduler.

The output register follows five states: idle, send, hold of a stalled beat before a closing beat,
closing beat, and hold of a stalled last beat. A new slot is sent only if the bus is idle after the
current edge, which makes the drop rule of the Interface specification exact.

The beat on the bus is withdrawn in the warning cycle of the core reset. ``m_slice_tvalid`` is a
flop of its own, loaded from the next state of the output register and from ``core_rst_warn_next``,
the look-ahead of the synchronizer, so it is low in exactly the warning cycle. Every output of the
scheduler is driven by a flop, as the composing port budgets require.

Each half holds 2,880 words of 64 bits and is one ``bly_sram_sp``. The halves follow a running
slice count. Code picks its half with ``code_slice_wr_half`` and must count slices the same way,
restarting with the core reset. The row index cannot be used, because a frame with an odd number
of rows would then put the last slice of one frame and the first of the next into one half. The
slice record of a half (row, entry, QP of CTU 0 and payload length) is assembled from the code
token at ``first_col`` and from ``code_slot_done``. Writer and reader never share a half, because
a half is written only between ``slot_end(n - 2)`` and ``slot_start(n)``, so no write buffer is
needed.

A read in one cycle returns the addressed word on ``sbuf_sched_rd_data`` in the next cycle, from
the half that was the read half in the cycle of the read. The read half is a flop, toggled at the
end of every cycle with ``sched_sbuf_slot_done``. A read in that cycle therefore still addresses
the ending slot's half, and a read in the cycle after it addresses the next. ``sbuf_sched_info`` is
the record of the read half, selected by the same flop, so neither output of the slice buffer
depends on one of its inputs in the same cycle. The scheduler never reads in the cycle of
``sched_sbuf_slot_done``, because the last payload word of a slot is read in the cycle that loads
beat ``SLOT_BEATS - 2`` at the latest.

Signals of the unit
"""""""""""""""""""

These connections are added to the unit signal table above.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - to
     - meaning
   * - ``core_rst_gate_next``, ``apb_rst_gate_next``
     - reset synchronizers
     - registers
     - each domain out of reset and not warning in the next cycle
   * - ``core_rst_warn_next``
     - core reset synchronizer
     - input unit, frame contexts, slot scheduler
     - the core warns in the next cycle
   * - ``reg_ctx_bank``, ``reg_ctx_bank_valid``, ``reg_ctx_frame_number``
     - registers
     - frame contexts, input (bank and check only, as ``reg_input_bank`` and
       ``reg_input_bank_valid``)
     - the bank a start of frame would take now, its check, the next frame number
   * - ``input_ctrl_sof_numbered``, ``input_ctrl_sof_open``
     - input
     - registers, frame contexts
     - a start of frame was numbered, a free entry takes it and the bank is taken
   * - ``ctx_reg_used``, ``ctrl_input_ctx_used``
     - frame contexts
     - registers, input
     - entries in use
   * - ``ctrl_seq_ctx_open``
     - frame contexts
     - sequencer
     - the entry opened by a grant
   * - ``seq_sched_push``, ``seq_sched_slot``
     - sequencer
     - slot scheduler
     - row start with its slot descriptor
   * - ``sched_seq_slot_end``, ``sched_seq_slot_ctx``
     - slot scheduler
     - sequencer
     - end of a slot and its entry
   * - ``sched_sbuf_rd_valid``, ``sched_sbuf_rd_addr``, ``sbuf_sched_rd_data``,
       ``sbuf_sched_info``, ``sched_sbuf_slot_done``
     - slot scheduler, slice buffer
     - each other
     - payload reads, the slice record, and the cycle that loads a slot's last beat, at whose end
       the read half switches
   * - ``sched_reg_slice_valid``, ``sched_reg_payload_bytes``, ``sched_reg_budget_bytes``,
       ``sched_reg_row``
     - slot scheduler
     - registers
     - a slot that was sent, for the fill counters and ``LAST_SLICE``

The event struct is driven as follows: ``config_error`` and ``no_free_context`` by the input, ``row_late`` and ``frame_done`` by the sequencer, and ``slice_sent``, ``slice_cut``,
``slice_dropped`` and ``last_beat_stall`` by the slot scheduler.

Timing that other units must meet
"""""""""""""""""""""""""""""""""

- ``input_seq_row_ready`` is sampled at the second edge after the edge at which the completing beat
  is accepted, and ``input_seq_frame_close`` comes no earlier than the pulse of the frame's last
  row.
- Search reports the complexity at search count 16 and reads the QP from count 21, the commit
  reports the bound at reconstruct count 432, and code reports the bits of its CTU once, by code
  count 437 (section Entropy coder of this document).
- Code writes payload words from address 0 of its half and raises ``code_slot_done`` with the
  payload length no later than ``T_FLUSH - 2`` cycles after its last slot of the row ends.

Verification
""""""""""""

Three unit tests run under ``make test``.

.. list-table::
   :header-rows: 1

   * - test
     - reference
     - covers
   * - ``unit-ctrl``
     - expected values typed in from the Interface specification
     - reset values, access errors, strobes, commit of a whole bank, commit in the start-of-frame
       cycle and in the settle window, range checks at both offset bounds, QP and bit depth
       limits, frame context exhaustion and release in the start-of-frame cycle, counters with
       saturation and clear, W1C against an event, the fill counters with their saturation, the
       wrap of ``FRAME_NUMBER``, the MIP window with its wait
       state, prepare and write cycles and a refusal in either decode cycle, reset
       timing, each reset alone with a start of frame in its warning cycle and an access held
       across the register reset, and a register warning in either access cycle of a MIP write,
       with and without a core reset over the restarted access
   * - ``unit-sched``
     - ``bly_sched_ref.py``, written from the Interface specification and Rate control
     - every transferred beat and its edge, the QP of every CTU, late rows, cut slices, a stalled
       last beat, a dropped slot, a closing beat taken one edge before a slot and at its first edge, a narrow frame behind a wide one (third and fourth terms), a
       frame cut in its first row and released, a core reset in mid-slot, and three random runs
       on fixed seeds. Three ``readback`` runs drive a slice buffer of their own and check every
       word read back against the word written and the slice record in every read cycle, with
       reads of the two halves back to back across ``sched_sbuf_slot_done``
   * - ``unit-sync_stage``
     - the netlist of the top, elaborated and flattened by Yosys with every other unit a black box
     - the flop that samples ``rst_n`` or ``preset_n`` drives only the data input of the next
       synchronizer flop, and no logic or port reads it

``unit-sched`` also applies a core reset in the middle of a slot and checks that the slice stops
there, the frame is abandoned and the next frame starts from a clean state. Not covered by these
tests: the chroma pairing rules, which belong to the input unit, and a register reset while the
scheduler is sending.
