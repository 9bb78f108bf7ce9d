Entropy coder
^^^^^^^^^^^^^

The entropy coder is split across two slots. In the reconstruct slot the front end
(``bly_ec_front``) binarizes CTU ``k`` as its levels arrive, forms the coder's group records,
sums the bound ``U(k)`` and decides the commit at count 432. In the next slot the code stage
(``bly_ec_coder``) arithmetic-codes those records and packs the bits into the slice buffer. The
context store (``bly_ec_ctx_store``) sits between them and holds the frozen states of both CTUs.
Everything the two slots exchange is named by the CTU, so neither stage ever waits on the other.

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``bly_ec_coef_buf``
     - levels of the CTU in reconstruct in a plane RAM, with a nonzero flag and last position per
       4x4 group and the template registers
   * - ``bly_ec_binarizer``
     - the slot window, the copy of the decision record and coding flags, and the modules below
   * - ``bly_ec_sequencer``
     - syntax sequencing: the state machine over the prediction syntax, TUs and groups, the
       768-bin switch and the exact context-bin count
   * - ``bly_ec_tu_setup``
     - TU geometry and reserve, group flags and last group, TU readiness and group reads
   * - ``bly_ec_cu_syntax``
     - partition, QP delta and luma mode codes, the reserve of the TUs still to come, and the QP
       and mode predictors carried from CTU to CTU
   * - ``bly_ec_tu_head``
     - the TU head list (cbf, MTS index, last position prefixes) and the last position suffix
   * - ``bly_ec_group_bins``
     - the prepared group register, its bin list eight bins at a time and its codes two at a time
   * - ``bly_ec_group_prep``
     - one 4x4 group in one cycle: templates, quantizer states, context selection and bypass codes
   * - ``bly_ec_bin_output``
     - the 128-bit bypass accumulator and the unit of bins handed to the grouper
   * - ``bly_ec_grouper``
     - group records, bound sums and bin counts; writes four records per bin buffer word
   * - ``bly_ec_commit``
     - budget margin, commit, fallback records, E and the handoff to the code slot
   * - ``bly_ec_ctx_store``
     - states of the CTUs in reconstruct and in code, the lagged update and the decide snapshot
   * - ``bly_ec_coder``
     - bin buffer (``bly_sram_1r1w``, 256 words of four records), arithmetic coder, exact bit count
   * - ``bly_ec_packer``
     - carry resolution and 64-bit payload words to the slice buffer

Front end in the reconstruct slot
"""""""""""""""""""""""""""""""""

The binarizer emits, every cycle, up to eight context-coded bins followed by up to 16 bypass bins,
in bin order. Bypass codes (QP delta, mode codes, last position suffixes, remainders, levels and
signs) are pushed into a 128-bit accumulator, two codes per cycle, and leave it 16 bits per cycle.
Bits in the accumulator always follow every context-coded bin already sent, so a context-coded bin
waits until the accumulator is empty. The one exception is a list of context-coded bins (a TU head
or a coded group): its own bypass codes are pushed while the list is sent, and the last unit of the
list carries the first 16 of them.

Prediction information is binarized first, from the decision record, which is stable from count 0.
Chroma and luma TUs follow in syntax order, each as soon as reconstruct announces it on
``recon_ec_tu``. A TU costs two cycles of setup (group flags, then the last position from the
window of its last group) and one cycle per eight bins of its cbf, MTS index and last prefixes.
Each group then takes:

- one cycle of preparation, in which every position gets its partial and full template sums,
  quantizer state, context ids and bypass code value, and the group gets its flag or bypass mode
  from the running context-bin count and the reserve of the TUs still to come,
- one cycle per eight context-coded bins of its list (the group flag and the flag-mode bins),
- the rest of its bypass codes at two per cycle. The preparation of the next group overlaps their
  drain.

The grouper splits each unit into six parts of at most two context-coded or eight bypass bins and
closes at most one record per part. Closed records wait in a 16-entry queue and leave four per bin
buffer word, one word per cycle; the last word of the CTU may hold fewer. The bound sums (eight
table lookups per cycle) and the bin counts for the store are taken from the same units. The
states of a unit's bins are looked up in one stage and their bounds summed in the next, so the
bound sum is complete one cycle before the done flag that the commit reads with it.

Four registers keep the binarizer's long decisions out of its step cycle, and none of them moves a
count:

- the decision record and the frame's coding flags (chroma format, MIP, MTS and dependent
  quantization) are copied at the slot start. The record is stable from count 0, and its first
  reader is the split step at count 2. Only the slot start itself takes the chroma format from the
  port.
- the partition (CU starts, sizes and the mode each 4x4 block shows its neighbours) is decoded
  from that copy every cycle, so it holds from count 2. The first CU is coded at count 3 at the
  earliest.
- the reserve of the TUs after the current one is registered. A TU starts at least two cycles
  before its first group is prepared.
- the group to prepare carries its own flags (last group of the TU, group 0) and the scan position
  of its first level, set when the group is entered instead of compared in the preparation.

The codes of all 16 positions and the signs of the prepared group are formed from its register in
parallel, so the code walk only selects two of them each cycle.

We run the binarizer at four times the coder's context-coded rate rather than the twice named in
the architecture. At twice the rate a single 16x16 CU with about 420 records, whose levels reach
the binarizer at count 232, was still binarizing at the commit in the unit test. At four times the
rate the worst CTUs of the unit test are done by count 393.

.. list-table::
   :header-rows: 1

   * - count
     - front end
   * - 0
     - slot start: half toggles, E takes the report of CTU ``k - 2``, binarizer starts
   * - 1 to 3
     - margin ``B - T_BITS - (W - 1 - k) F - U(k - 1) - E``, one multiply per cycle
   * - 32
     - fallback offsets latched
   * - until 430
     - binarization; the binarizer stops at count 431 whatever its state
   * - 431
     - commit check against the registered bound, record count and context-bin count
   * - 432
     - ``ec_recon_commit`` valid for one cycle
   * - 433 and 434
     - fallback records, when the CTU falls back, overwrite the first two words of its half
   * - 447
     - handoff of the half and the record count; the store moves its banks

No path runs in one cycle from an input port of the front end to its bin buffer write port.
The grouper's writes leave its own registers, and the commit registers the fallback words, whose
address and contents follow the slot count and the chroma format. That register costs the
fallback writes one count, which the 12 idle counts before the handoff absorb, and the binarizer's
counts do not move.

The binarizer's window flag is a register, loaded in each cycle with the window test of the
following count, which the slot counter reaches by one step. At count 0 the slot start stands in
for it. The bypass accumulator sees the register alone and is cleared in every cycle in which it
is low, count 0 included, so no slot input reaches the accumulator. As a slot-start clear, the
port's busy bit had been mapped deep into the accumulator's shift network and missed by 82 ps.
The front end checker asserts that the flag equals the count window.

A CTU whose binarization is not finished at count 431 falls back, and so does one whose record
count reaches 432. The fallback is the specification's, so the slice stays decodable, but the
encoder model does not predict a fallback caused by time. The unit test counts every such CTU
among those the model keeps as an error.

Coefficient buffer
""""""""""""""""""

The levels of the CTU sit in a ``bly_plane_ram`` of one plane with 16-bit words, under the plane
map of the Storage section: luma in rows 0 to 15, and chroma in rows 16 to 23 with Cb at ``x`` 0 to
7 and Cr at ``x`` 8 to 15. Its 16 banks of 24 words are flops. Reconstruct writes one TU row per
cycle as a row access, with the lanes past the TU width masked. The binarizer reads one aligned 4x4
block, a whole group, per access and gets it two cycles later. A TU is read only after its notice on
``recon_ec_tu``, and the rows of the next CTU start after the binarizer has stopped, so a read never
meets a write on the same word.

Two records per 4x4 group are kept in flops and filled as the rows are written: the nonzero flag
and the largest scan position of a nonzero level. Both are cleared at slot start. The binarizer
finds the TU's last group from the flags and the last position inside it from the second record,
so the TU setup needs no read.

The reads run ahead of the binarizer:

- the TU's last group is read in the cycle the binarizer leaves its wait for the TU,
- every other group is read in the preparation cycle of the group before it in reverse scan.

A TU takes at least three cycles before its first preparation (wait, last position, head), and a
group at least two (preparation and one emission cycle). Every read therefore lands by the
preparation that uses it, and the binarizer keeps the cycle counts it had with the levels in
flops. Its finish count in the unit test is unchanged (by count 393 at the worst).

The template of a position reaches one level right, one below and one diagonal, so a group needs
the left column of the group to its right, the top row of the group below and the top-left level
of the group below right. Groups are visited in reverse diagonal scan, so the group to the right is
the last one read in the same group row, the group below is the last one read in the same group
column, and the diagonal group is the one read before the last in the group row below. Three sets
of registers (576 bits) hold these at each preparation:

.. list-table::
   :header-rows: 1

   * - register
     - contents
   * - ``column_top_q``
     - top row of the last group read, per group column (4 x 4 levels)
   * - ``row_left_q``
     - left column of the last group read, per group row (4 x 4 levels)
   * - ``row_corner_q``
     - top-left level of the group read before it, per group row (4 levels)

They are cleared when a TU starts, so groups past the TU's last group, whose levels are all zero,
read as zero. Positions past the TU edge are masked by the group preparation.

Context store
"""""""""""""

The store holds three banks of 128 seven-bit states and two sets of bin counts:

- ``current`` is ``S(k)`` of the CTU in reconstruct. The grouper reads it for the bound, and
  decide reads it as its snapshot (the initial states when decide holds the first CTU of a row).
- ``coding`` is ``S(k - 1)`` of the CTU in code, read by the coder.
- ``next`` receives ``update(S(k), counts of CTU k - 1)`` one context per cycle from count 0, with
  the 10-by-7-bit product in its own stage, and is complete by count 130.

At count 447 ``coding`` takes ``current``, ``current`` takes ``next`` (or the initial states after
the last CTU of a row) and the counts of the CTU just committed are frozen for the next update, as
zero when it fell back.

Code stage
""""""""""

The coder reads one record per cycle from count 1, each word in four successive cycles, and runs a
five-stage pipeline: bin buffer read,
state lookup with the ``rLPS`` row of each bin, the range recurrence for both context-coded bins,
the bypass product ``range x value``, and the low recurrence. Only the nine bits of ``low`` below the
output point are kept; each cycle hands the packer up to 24 new bits and a carry into bits already
handed over. The exact bits of the CTU are the sum of the cycle's shifts and are reported on
``code_rc_bits`` five cycles after the last read, by count 437 at the latest.

After the last CTU of a row the coder adds 255 to ``low`` and hands over the carry, one bit and the
end mark. The packer pads to a byte boundary and writes its last one or two words. Slices alternate
between the two halves of the slice buffer from half 0 after reset, as the slice buffer does.

The packer holds the pending bits in a 96-bit register. A word leaves as soon as a zero bit follows
it, because no later carry can reach it. A word followed only by ones is held back; further all-ones
words are counted rather than stored, and a later carry turns them into zero words. Every write goes
through an eight-entry queue of (word, repeat count) entries, one word per cycle. The queue is not
cleared when a slice starts, so the last words of one slice may still be written while the next
slice codes its first CTU. The writer keeps its own address and half and moves on after the entry
marked as the slice's last, and ``code_slot_done`` follows that entry.

.. list-table::
   :header-rows: 1

   * - count
     - code stage
   * - 0
     - handoff latched, first read
   * - 1 to 432
     - one record per cycle, at most 432
   * - 436
     - last record leaves the low recurrence
   * - 437
     - ``code_rc_bits`` of the CTU
   * - 437 to about 445
     - last CTU of a row: termination, padding and the final words, then ``code_slot_done``

Known limits
""""""""""""

- The front end checker asserts at count 431 that the binarizer is done, unless the CTU falls back
  whatever its remaining bins would add: its record count has already overflowed or its partial
  bound already exceeds the margin. Both only grow, so such a CTU falls back in the model too. The
  assertion runs in every unit and top-level test, so the deadline is shown for the CTUs of those
  tests and not in general. A kept CTU that missed it would fall back in the RTL and not in the
  model.
- The grouper has no backpressure on the binarizer. Its queue is sized for the worst unit, and the
  front end checker asserts that it never overflows.
- Before placement the front end meets 480 MHz with 108.9 ps to spare (``make
  run-synth-bly_ec_front`` and ``make run-sta-bly_ec_front`` with ``BLY_GENERIC_ABC=0``). Its worst
  path runs from the sequencer's ``group_start`` into the prepared group register of
  ``bly_ec_group_bins``. The figure holds for the constraints' port budgets only, and the front end
  has not been laid out.
- The packer queue absorbs a burst of at most eight entries. In the unit test every slice was
  done within 7 cycles of the end of its last code slot, against a ``T_FLUSH`` of 64, with runs of
  up to 939 ones in the payload, and the packer checker asserts that the queue never overflows.
