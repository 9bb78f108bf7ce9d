Beauly-VENC microarchitecture
=============================

Beauly-VENC codes each 16x16 CTU in a pipeline of five stages: fetch, search, decide, reconstruct
and code. Every stage spends exactly 448 cycles of the 480 MHz clock on one CTU, and a CTU moves to
the next stage exactly 448 cycles after it entered the current one, whatever its content and
whatever mode is programmed. Output timing is therefore a function of input timing and
configuration alone.

Only reconstruct predicts from reconstructed samples inside the picture row. It is the only stage in
the CTU-to-CTU dependency loop, and its output is what a decoder must reproduce. Search and decide
decide from original samples to the left and inside the CTU and from the reconstructed row above,
and code only codes what reconstruct committed.

The ports, registers and timing rules are in the Interface specification, the coded format in the
Bitstream specification and the Decoding process, and the decisions the encoder takes in the Encoder
algorithm and Rate control documents. This document covers the units, their schedules and the
signals between them.

Block diagram
-------------

::

   luma, chroma    +-------+   row    +---------------------------------------------------+
   AXI4-Stream --->| input |--buffer->| fetch -> search -> decide -> reconstruct -> code  |
                   +-------+          +---+-----------+--------+---------+------------+---+
                       |                  |   CTU buffer (4)   |  line store       |
                       | row ready        +--------------------+  (row above)      | slice buffer
                       v                                                            v
   APB --> registers --> frame contexts --> sequencer --> rate control     slot scheduler --> AXI4-Stream
                                                                                            slices

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work on one CTU
     - reads
     - writes
   * - fetch
     - copy the original 16x16 luma, two 8x8 chroma blocks and the original column to the left into a
       CTU buffer entry, replicating edge samples past the picture
     - row buffer
     - CTU buffer
   * - search
     - SATD plus estimated mode bits for every candidate mode at 4x4, 8x8 and 16x16, three candidates
       per block per level, chroma candidates, CTU complexity for rate control
     - CTU buffer, line store
     - candidate buffer
   * - decide
     - rebuild every candidate prediction, forward transforms, quantization, cost D + lambda R,
       choose partition, modes and transforms
     - CTU buffer, line store, candidate buffer, context snapshot
     - decision buffer
   * - reconstruct
     - closed-loop prediction, transform, quantization, inverse transform and reconstruction in
       z-order, the fallback beside it, binarization, bound and commit
     - decision buffer, CTU buffer, line store
     - line store, coefficient and bin buffers
   * - code
     - arithmetic coding of the committed bins, byte packing, exact bit count
     - bin buffer
     - slice buffer

The sequencer issues a token to fetch at ``row_start + 448 c`` for CTU ``c`` of a row. Each stage runs
its own slot counter from 0 to 447, starting in the cycle its token arrives, and hands the token to
the next stage at count 447. Stage ``k`` (fetch 0 to code 4) therefore holds CTU ``c`` from
``row_start + 448 (c + k)``. A stage without a token idles. Rows start at least ``max(W, R_MIN)``
slots apart, so a stage never receives a token while it holds one.

The token (``bly_token_t``) carries the frame context index, row, column, QP, CTU buffer entry and the
edge and availability flags. Rate control sets the QP of CTU ``k`` early in search's slot, search
takes its lambda from it, and the sequencer writes it into the token at the search-to-decide
handoff. Every unit reads the frame context entry named by its token, so the tail of
one frame and the head of the next can be in flight together with different settings.

Storage
-------

Every array that is read by index sits behind ``bly_sram_1r1w`` or ``bly_sram_sp``. The wrappers
place an array above 4,096 bits in ASAP7 macros and a smaller one in a flop register file. We bank
each buffer so that its consumer reads exactly the shape it uses in one cycle, and no port between
units carries more than one beat of samples.

Plane map
^^^^^^^^^

Sample planes of a CTU (original, levels, predictions) use one map over 16 banks, so a consumer
can read any row, any column or any block of a beat in a single cycle. Sample ``(x, y)`` of a
16-wide plane sits at word ``y`` of bank

``(x + g(y)) mod 16``, with ``g(y) = 8 (y mod 2) + 4 ((y div 2) mod 2) + (y div 4)``.

``g`` is a permutation of 0 to 15, so the following shapes fall in 16 different banks:

- a row of 16 (one beat of a 16x16 block, or a Cb row and a Cr row stored side by side),
- a column of 16, so every left reference run of a block inside the CTU,
- an aligned 4x4 block (one beat of 4x4 TUs),
- rows ``y`` and ``y + 1`` of eight samples for even ``y`` and ``x`` a multiple of 8 (one beat of an
  8x8 block).

A read forms one word address per bank, and these addresses are registered in the cycle of the
request. The banks are flop arrays. In the next cycle they are read directly by the registered
addresses, a lane rotation by ``g`` and the beat's fixed permutation follow, and the beat is
registered at the end of that cycle. A read therefore has a latency of two cycles, every consumer
gets its beat from flops, and the requester's address logic and the bank select sit in different
cycles. The module ``bly_plane_ram`` holds the banks, the address generation and the rotation,
with the word width and the number of planes as parameters. Its banks use ``bly_sram_1r1w`` with
the direct read, which the wrapper allows only within the flop limit.

Because the banks are read one cycle after the request, three rules follow:

- a read sees a write made in the cycle of its request, as well as every earlier write,
- a read misses a write made in the cycle after its request,
- the reset warning drops a read requested in the cycle before it, whose beat would arrive in the
  first cycle of reset, when no consumer takes it.

Buffers
^^^^^^^

.. list-table::
   :header-rows: 1

   * - buffer
     - organization
     - written by
     - read by
   * - CTU buffer, decide and reconstruct copies
     - plane map, 16 banks of 96 words of 12 bits: four entries of 24 words, luma rows 0 to 15, then
       chroma rows 0 to 7 with Cb at ``x`` 0 to 7 and Cr at ``x`` 8 to 15
     - fetch, one luma row per cycle at fetch counts 3 to 18, then one Cb and Cr row pair per cycle
       at counts 19 to 26
     - one beat, row or column per cycle by the stage named in the copy
   * - CTU buffer, search copy
     - four plane maps split by ``y mod 4``, each 16 banks of 12 words of 12 bits: two entries of
       six local rows, selected by bit 0 of the token's entry
     - fetch, as above
     - search, a four-row strip, four columns or an 8x8 block (64 samples) per cycle
   * - CTU buffer left columns
     - one word of two samples per plane row, entry and copy (96 x 24 bits), flop register file
     - fetch, one word per row at counts 3 to 26
     - one row per cycle by the stage named in the copy
   * - candidate buffer
     - two halves of 21 words (one block's three candidates, 120 bits), flop register file
     - search, one block per cycle at counts 424 to 444
     - decide, by block index
   * - decide prediction store
     - beats of the candidates under their beat number, 192 bits a word
     - decide's predictor
     - decide's residual path, one beat per cycle
   * - search prediction store
     - four plane maps split by ``y mod 4`` as in the search copy, one 16x16 plane per level
     - search's predictor, one beat per cycle
     - search's Hadamard unit, one 8x8 block (64 samples) per cycle
   * - coefficient buffer
     - plane map with 16-bit words, luma in rows 0 to 15, chroma rows in 16 to 23 as in the CTU buffer
     - reconstruct, one TU row per cycle
     - the binarizer, one 4x4 group per read, issued ahead of the group's preparation
   * - reconstruct prediction park
     - one TU's prediction beats while its residual is transformed, 192 bits a word
     - reconstruct's predictor
     - reconstruct's adder, one beat per cycle
   * - reconstruct original park
     - the original beats of a luma MIP TU until its prediction arrives, 16 words of 192 bits
     - the CTU copy, one beat per cycle
     - the luma TU engine's residual, one beat per cycle
   * - decision buffer, context snapshot
     - flops, double-buffered records under 1,000 bits
     - decide, the context store
     - reconstruct, decide
   * - MIP table copies in search, decide and reconstruct
     - 80 rows of 64 bytes in the byte order of the table, two macros each
     - the registers, one word per APB write while the encoder is idle
     - the stage's MIP readers, one row per cycle
   * - slice buffer, row buffer, line store
     - as before, in macros
     - 
     - 

Fetch writes the luma rows and then the chroma rows, because a luma row occupies all 16 banks of an
entry's copy. It reads the chroma lines of the row buffer at counts 17 to 24 and releases a half at
count 28. The left column is kept one plane row per word, so a row write never touches another
row's word. The entry travels in the token. The sequencer hands entries out by the count of fetch
loads modulo 4, continuous across rows, frames and gaps and cleared by the core reset, so fetch never
writes an entry that search, decide or reconstruct holds, and the two-entry search copy indexed by
bit 0 of the entry always holds the previous fetch. The search copy is four plane maps split by
``y mod 4``, so four-row strips, aligned 8x8 blocks, columns and aligned 4x4 blocks are each one
access of 64 lanes.

Every bank holds fewer than 4,096 bits, so the wrappers build all of them as flop register files:
about 57 kbit for the three copies, the left columns and the coefficient buffer, against 18 kbit for
the single flop CTU buffer before, in exchange for read multiplexers of one bank's depth instead of
whole-CTU multiplexers.

A stage with several readers of one copy gives the port to them by fixed priority (reconstruct: 4x4
loop, fallback, chroma lane, then the luma TU engine), and its checker asserts that no reader's beat
is late. Decide reads each block's original beats and references once and holds them across its
three candidates.

Reconstruction without a CTU array
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Reconstruct keeps no array of the reconstructed CTU. In z-order, the row above a block inside the CTU
is the bottom row of the last block rebuilt in the same column, and the column to its left is the
right column of the last block rebuilt in the same row. Two boundary registers of 16 luma samples
(and of 8 per chroma component) hold these, and a 3x3 register of interior corners keeps the
bottom-right sample of each rebuilt 4x4 unit, because the corner of a block at ``x0 > 0`` and
``y0 > 0`` is overwritten in both boundary registers before the block is predicted. Blocks in the
CTU's top row take their above run and corner straight from the line store, which is stable from
count 24, and blocks in its left column take theirs from the committed left column held from the
previous CTU. At the commit the boundary registers hold the CTU's bottom row and right column, which
go to the line store and to the next CTU's left column. The fallback reconstruction is six flat
values and needs no storage. Each lane parks its own prediction (luma 16 beats, chroma 4, the 4x4
loop one block) in flops, and the luma TU engine holds the original beats of a MIP TU in an original
park of 16 beats, because a MIP prediction arrives after the original. The testbench rebuilds the
committed CTU from the reconstruction writes through a bound monitor.

Transforms
^^^^^^^^^^

Every product in a transform is an 8-bit kernel constant times a sample, a coefficient or a
butterfly sum at its natural width. DCT-II runs in even-odd form, so the forward products of a
13-bit residual are 14, 15 and 16 bits wide by butterfly level. DST-VII and DCT-VIII share one set of
constant multipliers. The forward DCT-VIII is DST-VII applied to the reversed input with alternating
output signs, and the inverse DCT-VIII is the inverse DST-VII of the input with alternating signs,
reversed at the output. The multiplier count of each transform instance is listed with the
transforms. Decide's five-pair transform (``bly_mts_former``) is built from the same passes and
transpose stores, with sine column networks that give DST-VII and DCT-VIII from one set of
products and a group store that hands the coefficients out in 4x4 groups.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - top-level modules
   * - 1 input and row buffer
     - ``bly_input`` (stream sinks, line and frame checks, row buffer, fetch and the row stream to the stage copies of the CTU buffer)
   * - 2 neighbor store
     - ``bly_line_store``
   * - 3 predictor, 4 MIP engine
     - ``bly_pred``, ``bly_ref_gather``, ``bly_mip_table``, ``bly_search_mip``, instanced inside
       the stages. Search and decide hold their predictor in ``bly_block_pred``, which builds the
       request and the availability of a block of the work order
   * - 5 rough search
     - ``bly_search_stage``
   * - 6 transforms, 7 quantizer, 8 RD decision
     - ``bly_fwd_xform``, ``bly_inv_xform``, ``bly_quant``, ``bly_dequant`` inside the stages, and
       ``bly_decide_stage``
   * - 9 reconstruction
     - ``bly_recon_stage``
   * - 10 entropy coder
     - ``bly_ec_front`` (coefficient buffer, binarizer, bound, commit, bin buffer write side),
       ``bly_ec_ctx_store``, ``bly_ec_coder`` (bin buffer read side, arithmetic coder, packer)
   * - 11 rate control and slot scheduler
     - ``bly_rate_ctrl``, ``bly_slot_sched``, ``bly_slice_buffer``
   * - 12 registers and control
     - ``bly_reset_sync``, ``bly_reg_file`` (APB, shadow and pending banks, counters, interrupt),
       ``bly_frame_ctx``, ``bly_seq``

Unit signals
------------

The signals below connect the units in ``bly_venc_top``. Types are from ``bly_pkg``. Counts are slot
counts of the named stage.

.. list-table::
   :header-rows: 1

   * - signal
     - from
     - to
     - type
     - meaning
   * - ``core_rst_n``, ``core_rst_warn``
     - reset synchronizer
     - core units
     - logic
     - video core reset and its one-cycle warning, during which RAM enables and captures are blocked
   * - ``apb_rst_n``, ``apb_rst_warn``
     - reset synchronizer
     - registers
     - logic
     - APB and register reset and its warning
   * - ``ctrl_core_enable``
     - registers
     - input, sequencer
     - logic
     - encoder enabled
   * - ``ctrl_all_frame_ctx``
     - frame contexts
     - all core units
     - ``bly_frame_ctx_t [2]``
     - the two frame contexts
   * - ``input_ctrl_sof_numbered``, ``input_ctrl_sof_open``, ``input_ctrl_sof_ctx``
     - input
     - frame contexts, registers
     - logic
     - registered start of frame, one cycle after its beat: numbered, and an entry free for it
   * - ``ctrl_input_ctx_used``
     - frame contexts
     - input
     - logic [2]
     - entries in use
   * - ``reg_input_bank``, ``reg_input_bank_valid``
     - registers
     - input
     - ``bly_cfg_bank_t``, logic
     - the bank a start of frame in s1 takes, and its range check
   * - ``input_seq_row_ready``, ``input_seq_row``, ``input_seq_row_ctx``
     - input
     - sequencer
     - logic
     - a row's luma and chroma lines are complete
   * - ``input_seq_frame_close``, ``input_seq_frame_ctx``, ``input_seq_frame_rows``
     - input
     - sequencer
     - logic
     - the input has closed the frame, with the number of rows it made ready
   * - ``seq_ctrl_ctx_release``
     - sequencer
     - frame contexts
     - ``logic [1:0]``
     - the frame in that entry is closed and none of its rows or slots is outstanding
   * - ``seq_fetch_slot`` ... ``seq_code_slot``
     - sequencer
     - each stage, line store
     - ``bly_slot_t``
     - token, start pulse, busy and count of each stage
   * - ``fetch_stage_row_valid``, ``fetch_stage_row``
     - input (fetch)
     - search, decide, reconstruct
     - ``bly_ctu_row_t``
     - one row of a CTU buffer entry per cycle, written into each stage's own copy
   * - ``nbr_search_above``, ``nbr_decide_above``, ``nbr_recon_above``
     - line store
     - search, decide, reconstruct
     - ``bly_above_t``
     - reconstructed row above, valid from ``NBR_READY_COUNT``
   * - ``recon_nbr_bottom_valid``, ``recon_nbr_bottom_col``, ``recon_nbr_bottom``
     - reconstruct
     - line store
     - ``bly_bottom_t``
     - committed bottom row of a CTU, sent after the commit
   * - ``search_rc_complexity_valid``, ``search_rc_complexity``
     - search
     - rate control
     - ``logic [COMPLEXITY_W-1:0]``
     - CTU complexity at search count ``SEARCH_COMPLEXITY_COUNT`` (16)
   * - ``search_decide_cand_valid``, ``search_decide_cand_block``, ``search_decide_cand_list``,
       ``search_decide_cand_chroma``
     - search
     - decide (candidate buffer)
     - ``bly_cand_list_t``
     - one block's candidates per cycle, block ``b`` at search count ``CAND_WRITE_COUNT`` + ``b``
   * - ``rc_seq_qp``, ``rc_search_qp``
     - rate control
     - sequencer, search
     - ``logic [QP_W-1:0]``
     - QP of the CTU in search, one register valid from search count 21 to 447
   * - ``decide_recon_decision``
     - decide (decision buffer)
     - reconstruct, binarizer
     - ``bly_decision_t``
     - decision of the CTU in reconstruct, stable through its slot
   * - ``ec_decide_ctx_states``
     - context store
     - decide
     - ``bly_ctx_states_t``
     - the states with which the previous CTU of the slice is coded
   * - ``recon_ec_level_valid``, ``recon_ec_level_row``
     - reconstruct
     - coefficient buffer
     - ``bly_level_row_t``
     - one TU row of quantized levels
   * - ``recon_ec_tu_valid``, ``recon_ec_tu``
     - reconstruct
     - binarizer
     - ``bly_tu_desc_t``
     - every row of that TU is written
   * - ``recon_ec_fallback_valid``, ``recon_ec_fallback``
     - reconstruct
     - binarizer
     - ``bly_fallback_t``
     - the CTU's fallback DC offsets
   * - ``ec_recon_commit_valid``, ``ec_recon_commit``
     - commit
     - reconstruct, rate control
     - ``bly_commit_t``
     - commit decision at reconstruct count ``COMMIT_COUNT`` (432)
   * - ``code_rc_bits_valid``, ``code_rc_bits``
     - code
     - rate control
     - ``logic [BITS_W-1:0]``
     - exact bits of the CTU just coded
   * - ``code_slice_wr_valid``, ``code_slice_wr_half``, ``code_slice_wr_addr``, ``code_slice_wr_data``
     - code
     - slice buffer
     - 64-bit words
     - payload words, byte 0 in bits 7:0
   * - ``code_slot_done``, ``code_slot_payload_bytes``
     - code
     - slot scheduler
     - logic
     - the slice is terminated and its payload length is final
   * - ``ctrl_mip_wr_prepare``, ``ctrl_mip_wr_valid``, ``ctrl_mip_wr_addr``, ``ctrl_mip_wr_data``
     - registers
     - MIP table copies in search, decide and reconstruct
     - 32-bit words
     - from flops: row read in the first access cycle of a MIP table write, and the write in the
       second, in which the access completes
   * - ``core_ctrl_busy``
     - sequencer
     - registers
     - logic
     - a frame is in flight in any unit
   * - ``<unit>_ctrl_events``
     - every unit
     - registers
     - ``bly_events_t``
     - one-cycle event pulses, ORed at the top

Stage schedules
---------------

Each stage's worst-case schedule is given below and asserted by the stage's checker.

.. include:: arch/input.rst
.. include:: arch/search_decide.rst
.. include:: arch/pred_xform.rst
.. include:: arch/full_tools.rst
.. include:: arch/recon.rst
.. include:: arch/ec.rst
.. include:: arch/control.rst

Area and timing
---------------

Constraints
~~~~~~~~~~~

``syn/constraints.sdc`` constrains the top, every unit that ``make synth`` times and every unit
that ``make pnr`` lays out. It has one clock of 2,083 ps with 50 ps of setup uncertainty and 10 ps
of hold uncertainty. Jitter does not act on a hold check, and the layout times the skew of its own
tree. A module that ``make synth`` keeps apart below a unit takes the clock but no port delays
(see Modules below a unit).

The port budgets compose across a unit boundary. The sender keeps a flop-to-port path within the
period less the output delay, the receiver keeps a port-to-flop path within the period less the
input delay, and the two delays add up to one period. At the minimum side the output delay is the
negated input delay, so the sender guarantees the minimum that the receiver assumes.

.. list-table::
   :header-rows: 1

   * - delay
     - maximum
     - minimum
   * - input
     - 625 ps (0.3 T)
     - 20.8 ps (0.01 T)
   * - output
     - 1,458 ps (0.7 T)
     - -20.8 ps

The receiver gets most of the period because our outputs leave from flops. The minimum is a
flop's clock-to-output at the fast corner less the hold uncertainty. A path from an input port
straight to an output port has no budget in a unit run, so it fails there and must be registered
in one of the two units. Every port delay counts from the clock at one register of the design
(``-reference_pin``), because a unit laid out alone builds a tree of its own. We measured 122 to
142 ps of insertion delay in the rate control and 329 to 405 ps in the line store at the slow
corner, and delays from the ideal edge turned that difference into hold repair at every input.

The resets are timed like data. ``rst_n`` and ``preset_n`` of the top, and ``rst_n_in`` of a
synchronizer timed alone, are asynchronous and reach only the sampling flops of
``bly_reset_sync``. Their false path is the only timing exception. Everywhere else a reset
(``core_rst_n``, ``apb_rst_n``, or the ``rst_n`` port of a unit) starts at the last flop of a
synchronizer, and its recovery and removal checks are timed at every clear pin, because the
warning cycle and the reset edges of the Interface specification need it to reach every clear pin
within one cycle.

Timing before placement
~~~~~~~~~~~~~~~~~~~~~~~

``syn/sta.tcl`` times a netlist of ``make synth`` at the slow (WC) and fast (BC) corners, setup,
hold, recovery and removal at both, and fails when a worst slack is negative or missing. Before
placement a reset is one unbuffered net, so we give each synchronized reset the buffer tree that
the layout will build as a budget, from its driver (the synchronizer flop, or the reset port in a
unit run) to every load outside the synchronizer. The driver sees one BUFx12f, the root of that
tree.

.. list-table::
   :header-rows: 1

   * - corner
     - tree delay
     - slew at the clear pins
   * - WC
     - 104 to 625 ps
     - 20 to 80 ps
   * - BC
     - 52 to 312 ps
     - 10 to 40 ps

The maximum fits a tree across the full-size die with about 1,200 ps to spare in the period. The
RAM macros ask for a flat 50 ps of hold at every input, which only the layout's hold repair can
meet, so ``syn/sta.tcl`` reports those checks and then cuts them from the hold verdict. The layout
signs them off. After placement nothing is modelled. ``make pnr`` builds each unit's own reset
tree from its port, and ``syn/signoff.tcl`` writes the worst setup, hold, recovery and removal
slack at each corner of the routed unit, with the count of clear pins and of unrouted nets, for
``dv/tools/bly_pnr_check.py``.

So the reset is timed as follows:

- The synchronizer flop, the tree budget and the recovery and removal of every clear pin are timed
  in the linked top of ``make synth``.
- The part of a tree inside a unit is built and timed for real in that unit's layout, from its
  reset port with the input delays above.
- The tree across the whole chip is never built, because the top is not laid out. Its delay is the
  budget above.

``make synth`` ends with ``make run-sta-bly_venc_top``, which links every netlist under the top and
times the paths between units. We ran that flow on a reduced top (every unit of the control,
sequencing, input, neighbour and entropy coder folders synthesized, and the search, decide and
reconstruct stages, the entropy front end and the context store as port-only stubs). It missed on
one path only, ``paddr`` to ``pready`` of ``bly_reg_file`` at -213.4 ps, a port-to-port path of the
top. That run predates the registered response of the register file, which removed the path, and
has not been repeated. Both resets met recovery by 1,297.7 ps (WC) and removal by 70.4 ps (BC) over 2,386 and 1,188
clear pins. The start-of-frame grant, from ``s_luma_tuser`` through ``bly_input`` and
``bly_frame_ctx`` into the frame number of ``bly_reg_file``, met by 367.9 ps there. It crossed two
units without a flop, and the input now registers it (see the Input chapter), so neither unit has a
path from a port to a port. That run predates the change.

Modules below a unit
~~~~~~~~~~~~~~~~~~~~

``make synth`` keeps the lane trees and transpose stores, the transforms, the trellis engines and
the other large modules of the stages apart, and reads their netlists as black boxes above them.
Such a module sits below a unit, so the port budgets do not apply to it. Its parent drives and
takes its ports, mostly from and into flops. In a transform, for example, the terms, correction,
shift and inversion of every lane tree come from the pass's stage 3 registers and sideband, and the
clipped sum goes through the narrowing into the pass's output register. The stores take a pass's
output register and feed the first stage of the next pass or the output register. Under the unit
budgets the port-to-port paths of this version's tree and store miss by 615.3 ps and 573.7 ps at
the slow corner (``make run-sta-bly_xform_tree`` and ``run-sta-bly_xform_transpose`` timed as
units), although neither is a path of the chip.

We time these modules as follows:

- The Makefile runs ``syn/sta.tcl`` with ``BLY_BELOW_UNIT=1`` for the modules of ``SYN_LEAVES``,
  ``SYN_PARTS`` and ``SYN_BLOCKS``, and the constraints then give their ports no delay. Only the
  paths between the module's own registers get a verdict. Its input-to-output, input-to-register
  and register-to-output paths are reported as delays at both corners, without a verdict, and its
  reset port is timed with the unit.
- Every timing run links the netlists below its module, so a path through a black box is timed
  whole, with its real drivers and loads, in the first parent where both ends are registers. At
  the latest it is timed in the unit, under the port budgets. Every run but the top's reports its
  worst setup and hold path through every module it links.
- ``dv/tools/bly_synth_summary.sh`` names, for each module below a unit, the first unit (or the
  top) whose timing links it, and fails when there is none. A port path therefore never goes
  untimed.

The run of a module below a unit passes with "internal paths met at both corners", or with "no
internal path" when no path of its own has a register at both ends. Both verdicts end in "port
paths left to the parent".

We ran the levels of the transforms this way on this version with ``make run-synth-<module>
run-sta-<module>``, the transforms and ``bly_decide_residual`` with ``BLY_GENERIC_ABC=0``. The
cells and area of a module include the netlists it links. The last column gives the longest port
paths of a leaf at the slow corner, which carry no verdict, and for a parent the worst setup slack
through each module it links.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area (um2)
     - WC setup
     - BC hold
     - port paths, or paths through linked modules
   * - ``bly_xform_tree``
     - 2,035
     - 269
     - +1,818.2 ps
     - +40.5 ps
     - input to output 565.3 ps, input to register 908.2 ps, register to output 602.4 ps
   * - ``bly_xform_transpose``
     - 52,584
     - 7,103
     - +1,320.5 ps
     - +40.5 ps
     - input to output 523.7 ps, input to register 635.0 ps, register to output 902.7 ps
   * - ``bly_fwd_xform``
     - 399,289
     - 51,402
     - +269.9 ps
     - +29.0 ps
     - stores +269.9 ps, lane trees +817.8 ps
   * - ``bly_inv_xform``
     - 401,778
     - 51,217
     - +732.0 ps
     - +29.0 ps
     - stores +939.1 ps, lane trees +944.0 ps
   * - ``bly_decide_residual``
     - 467,889
     - 59,649
     - +269.9 ps
     - +25.5 ps
     - ``bly_fwd_xform`` +988.0 ps, stores +269.9 ps, lane trees +817.8 ps

A leaf's own paths are short, the enable loop of the tree's sum register and the store's write
counter into its banks, and its real paths are timed in the transforms:

- In ``bly_fwd_xform`` the worst path runs from the drain counter of ``u_turn_rows`` through the
  read map, the bank read and the lane order into the first butterfly level of the column pass
  (``odd8_s1``). The worst path through a lane tree runs from the stage 3 terms through the
  carry-save levels and the carry-propagate add into ``sum_s1``.
- In ``bly_inv_xform`` the worst path is a constant product of the row pass into its terms
  register, and the paths through the stores and the trees keep more than 900 ps.
- In ``bly_decide_residual`` the worst path through the forward transform runs from the queued
  beat (``queue_beat``) through the TU size into the first butterfly level of the row pass.

No path through a tree or a store misses in its transform, so the pass schedule stays as it is.
The port paths of ``bly_decide_residual`` get their verdict in ``bly_decide_stage``, and those of
the two transforms of reconstruct, which ``bly_recon_tu`` drives and takes, in
``bly_recon_stage``. Neither stage was synthesized on this version, so those paths have not been
timed with a verdict, and ``make synth`` as a whole was not run.

Units timed with these constraints
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

We synthesized these units of this version's RTL with ``make run-synth-<unit> run-sta-<unit>``
(the last six with ``BLY_GENERIC_ABC=0``). Every failing path is a port-to-port path of the unit,
listed in the last column.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - WC setup
     - BC hold
     - failing paths
   * - ``bly_reset_sync``
     - 9
     - 1.9
     - +429.2 ps
     - +13.3 ps
     -
   * - ``bly_frame_ctx``
     - 1,581
     - 230
     - +391.8 ps
     - +7.6 ps
     -
   * - ``bly_reg_file``
     - 7,636
     - 1,087
     - +247.5 ps
     - +7.6 ps
     -
   * - ``bly_seq``
     - 3,544
     - 489
     - +296.9 ps
     - +7.6 ps
     -
   * - ``bly_rate_ctrl``
     - 4,042
     - 500
     - +405.1 ps
     - +6.0 ps
     -
   * - ``bly_slot_sched``
     - 3,663
     - 478
     - +431.0 ps
     - +6.6 ps
     -
   * - ``bly_slice_buffer``
     - 996
     - 26,946
     - +251.2 ps
     - +13.7 ps
     -
   * - ``bly_line_store``
     - 18,862
     - 8,436
     - +474.3 ps
     - +5.2 ps
     -
   * - ``bly_ec_coder``
     - 18,627
     - 3,240
     - +350.3 ps
     - +7.6 ps
     -
   * - ``bly_input``
     - 23,590
     - 103,782
     - +94.9 ps
     - +6.6 ps
     -

Units laid out
~~~~~~~~~~~~~~

We laid out the units below on this version's RTL, one unit per run of ``make pnr
PNR_UNITS=<unit>``, and every figure in a row comes from the run named in its last column. Each
unit routed every net without a router DRC violation, and all but the line store met setup,
hold, recovery and removal at both corners. The cell count is the standard cells of the routed
unit with its buffers and tap cells and without fillers. Recovery and removal are the worst of the
two corners, which was the slow corner for recovery and the fast corner for removal in every unit.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - unrouted nets
     - DRC violations
     - WC setup
     - BC hold
     - recovery
     - removal
     - run
   * - ``bly_seq``
     - 4,837
     - 0
     - 0
     - +294.7 ps
     - +17.2 ps
     - +966.1 ps
     - +17.2 ps
     - ``make pnr PNR_UNITS=bly_seq``
   * - ``bly_rate_ctrl``
     - 4,572
     - 0
     - 0
     - +128.1 ps
     - +14.5 ps
     - +962.6 ps
     - +16.1 ps
     - ``make pnr PNR_UNITS=bly_rate_ctrl``
   * - ``bly_ec_coder``
     - 21,196 and 4 macros
     - 0
     - 0
     - +62.7 ps
     - +18.7 ps
     - +983.1 ps
     - +23.3 ps
     - ``make pnr PNR_UNITS=bly_ec_coder``
   * - ``bly_line_store``
     - 25,291 and 2 macros
     - 0
     - 0
     - +269.7 ps
     - -15.6 ps
     - +1,152.2 ps
     - +27.5 ps
     - ``make pnr PNR_UNITS=bly_line_store``

The other units of ``make pnr`` (``bly_reset_sync``, ``bly_frame_ctx``, ``bly_reg_file``,
``bly_slot_sched`` and ``bly_slice_buffer``) change in this version and are not in this table.

The line store misses hold at the fast corner at 212 endpoints, the worst at the write data of
a line RAM macro. Its hold repair after global routing met these pins to a 5 ps margin, but the
routed clock reaches the macro 22 ps after the launching flop, so the margin was too small. The
unit was not laid out again with a larger margin.

``make pnr PNR_UNITS=bly_frame_ctx`` laid out this version of ``bly_frame_ctx`` with every net
routed and no router DRC violation. Its worst slacks were +291.2 ps setup and +8.9 ps hold at WC,
and +447.2 ps setup and +8.0 ps hold at BC, with recovery and removal met at its 356 clear pins.

We laid out ``bly_slot_sched`` and ``bly_slice_buffer`` of this version with
``make pnr PNR_UNITS="bly_slot_sched bly_slice_buffer"``. Both routed with no router violation and
no unrouted net, and met every check at both corners:

.. list-table::
   :header-rows: 1

   * - unit
     - WC setup
     - BC hold
     - WC recovery
     - BC removal
     - clear pins
   * - ``bly_slot_sched``
     - +339.6 ps
     - +16.1 ps
     - +957.8 ps
     - +24.2 ps
     - 469
   * - ``bly_slice_buffer``
     - +56.4 ps
     - +13.2 ps
     - +988.3 ps
     - +20.4 ps
     - 100

Earlier figures
~~~~~~~~~~~~~~~

The figures below were measured at the slow corner only, with the earlier port delays of 30% of
the period on each side, which did not compose across a boundary, and with the resets cut from
timing. A module that repeats is synthesized once and read as a black box where it is instanced,
and so are the trellis engines, the 4x4 loop and the other blocks of decide and reconstruct,
which ran past the time limit of a run when they were mapped inside their stages. The figures of
a unit that holds black boxes include them. The whole design has not been synthesized in one run,
so the table mixes versions, and the last column says which RTL each row was measured on.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - worst setup slack
     - RTL measured
   * - ``bly_reset_sync``
     - 6
     - 1.4
     - +1,269 ps
     - unchanged since
   * - ``bly_reg_file``
     - 7,500
     - 1,077
     - +391 ps
     - unchanged since
   * - ``bly_frame_ctx``
     - 1,544
     - 227
     - +572 ps
     - unchanged since
   * - ``bly_seq``
     - 3,544
     - 489
     - +709 ps
     - unchanged since
   * - ``bly_rate_ctrl``
     - 3,873
     - 480
     - +299 ps
     - with the load floor
   * - ``bly_slot_sched``
     - 3,544
     - 465
     - +579 ps
     - before the reset warning gate of ``m_slice_tvalid``
   * - ``bly_slice_buffer``
     - 996
     - 26,946
     - +1,084 ps
     - unchanged since
   * - ``bly_line_store``
     - 19,091
     - 8,411
     - +1,142 ps
     - unchanged since
   * - ``bly_input``, without the generic abc pass
     - 23,136
     - 103,747
     - +322.7 ps
     - this version, in a single-unit run. Its worst path runs from the 4:2:0 flag of a context
       through the claim of the held chroma lines into the chroma width register. The version
       before the queue of held chroma lines measured 21,430 cells, 103,550 and +232.7 ps in the
       same run
   * - ``bly_ec_ctx_store``
     - 56,372
     - 7,799
     - +47 ps
     - unchanged since
   * - ``bly_ec_coder``
     - 17,327
     - 3,121
     - +334 ps
     - unchanged since
   * - ``bly_ec_front``, without the generic abc pass
     - 144,930
     - 16,850
     - +108.9 ps
     - this version
   * - ``bly_search_stage``
     - not run
     -
     -
     - with the predictor lane. Before it, 236,282 cells, 30,255 and +420 ps
   * - ``bly_decide_stage``, without transforms and predictor
     - 258,061
     - 37,273
     - -38 ps
     - before its trellis engines, the plane RAM change and the price in the transform domain
   * - ``bly_decide_distortion``, without the generic abc pass
     - 35,882
     - 5,323
     - +486 ps
     - this version
   * - ``bly_decide_cost``, without the generic abc pass
     - 44,469
     - 6,035
     - +530 ps
     - this version
   * - ``bly_recon_trellis_tu``, without the generic abc pass
     - not finished
     -
     -
     - this version, stopped in its technology mapping
   * - ``bly_recon_stage``, without transforms
     - 479,204
     - 66,417
     - -95.5 ns
     - an earlier RTL, mapped without buffering
   * - ``bly_xform_tree``, each of 32 per transform
     - 2,035
     - 269
     - +218 ps
     - this version
   * - ``bly_xform_transpose``, each of 2 per transform, without the generic abc pass
     - 52,832
     - 7,155
     - +276.7 ps
     - this version, in a single-unit run. The version before it measured 52,141 cells, 7,075
       and -0.2 ps in the same run, and 52,367 cells, 7,071 and +21 ps with the generic abc pass
   * - ``bly_fwd_xform``, without the generic abc pass, with its 32 lane trees and 2 stores
     - 398,407
     - 51,243
     - +282 ps
     - the version before the stores' registered bank addresses. With accumulating column passes
       it measured 522,759 cells and 67,340
   * - ``bly_inv_xform``, without the generic abc pass, with its 32 lane trees and 2 stores
     - 404,587
     - 51,494
     - +230 ps
     - the version before the shared framer, whose glue measured the same. With accumulating
       column passes it measured 538,098 cells

The figures that say "unchanged since" were measured on an RTL of the unit that this version keeps.
``make synth SYN_JOBS=2 BLY_GENERIC_ABC=0`` was run in one invocation on the version before the
predictor lane and the rate control that settles the QP before search. It completed every unit but
the decide and reconstruct stages, which both reached the 7,200 s limit of a synthesis run in their
technology mapping, so the top and the whole-design total were not formed. The same run measured
the transpose store at -0.2 ps, the input unit at -78.6 ps and the entropy front end of that
version at -43.5 ps. Four attempts have not completed the whole design. The two stages need their
large modules (the TU trellis, the 4x4 loop, the trellis engines) synthesized first and read as
black boxes, as the transforms already are.

The input unit and the transpose store were then synthesized and timed alone with ``make BUILD=build
SYN_JOBS=1 BLY_GENERIC_ABC=0 run-synth-<module> run-sta-<module>``, before and after their fixes.
These are single-unit runs, not a ``make synth`` run of the whole design. Neither fix moves a port
of its unit by a cycle.

- In the input unit every failing path ran from the height of a frame context through the
  subtraction of the last-line compare, the row completion and the row count compare into the frame
  close queue. The line numbers and the row count are now compared one ahead against the height and
  the row total of the context, so the port meets no subtraction. Its worst path now runs from the
  4:2:0 flag of a context through the half claim into the close queue.
- In the transpose store the failing path ran from the last-beat flag of the input through the read
  address and the bank read to the output. The banks are now addressed from registers only, and
  the worst path runs from the TU size input through the bypass to the output.

The entropy front end was timed with ``make run-synth-bly_ec_front run-sta-bly_ec_front
BLY_GENERIC_ABC=0``. No path runs from an input port to an output port, its total negative slack is
zero, and its worst path runs from the binarizer's group start register (``group_start``) through
the group preparation into the prepared group register (``cg``) of ``bly_ec_group_bins``. Its
worst path from an input port ends in the coefficient buffer with 318 ps to spare. With the commit's
write port registered and the accumulator still cleared by the slot start, the same run measured
143,096 cells and missed by 81.6 ps (total negative slack 3.39 ns), every failing path running from
the slot's busy bit through that clear into the bypass accumulator. The decide stage
missed on the read address of its CTU copy before the plane RAM registered its bank words, and has
not been synthesized since.

Two of decide's modules were synthesized alone with ``make run-synth-<module> run-sta-<module>
BLY_GENERIC_ABC=0`` once the TU distortion left a register. In ``bly_decide_distortion`` the worst
path is the square of one lane's coefficient error, and in ``bly_decide_cost`` it is the product of
lambda and a split flag cost. Neither module has a path from an input port to an output port, and
the distortion's output comes straight from its TU sum register. The stage that holds them was not
synthesized.

``make run-synth-bly_recon_trellis_tu BLY_GENERIC_ABC=0`` was started once on this version, with
the rate table registered. Its generic optimization worked on about 1.12 million cells and reached
4.2 GB. It was stopped 12 minutes in, 3 minutes into the technology mapping, because the shared
machine was down to 2 GB of free memory and the run could not finish in the time left. No cell
count or slack is known, so the TU trellis and ``bly_recon_pred4`` remain untimed on this RTL.
