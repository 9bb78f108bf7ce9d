Predictor, transforms and quantizer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These units have no slot of their own. Search, decide and reconstruct instance them and feed them
at the counts of their own schedules, so we describe them by throughput and latency. All of them
follow the Decoding process bit for bit, including the forward transform and the encoder's
quantization rule, which the C model repeats.

Every unit moves data in beats of 16 lanes (64 for a predictor built for search). A beat carries
``min(N, lanes / N)`` rows of an ``N x N`` block in raster order, so lane ``l`` holds column
``l mod N`` of row ``beat x rows + l / N``. At 16 lanes a 4x4 block is one beat, an 8x8 block four
beats of two rows and a 16x16 block sixteen beats of one row.

.. list-table::
   :header-rows: 1

   * - module
     - function
     - accepts
     - latency
   * - ``bly_pred``
     - reference substitution and smoothing, DC, planar, angular and MIP prediction
     - one block per beat count of the block, longer after a MIP block
     - first row 7 cycles after the request, 9, 10 and 16 for MIP at 4x4, 8x8 and 16x16
   * - ``bly_mip_table``
     - one copy of the 5,120-byte MIP table
     - one 64-byte row per cycle
     - 1 cycle
   * - ``bly_fwd_xform``
     - 2-D forward transform, any kernel pair, 4 to 16 points
     - one beat per cycle, subject to ``fwd_stage_ready``
     - first coefficient row 13 cycles after the last residual row
   * - ``bly_inv_xform``
     - 2-D inverse transform
     - one beat per cycle, subject to ``inv_stage_ready``
     - first residual row 13 cycles after the last coefficient row
   * - ``bly_quant``
     - scalar quantization
     - one beat per cycle
     - 4 cycles
   * - ``bly_dequant``
     - scalar and dependent dequantization
     - one beat per cycle
     - 4 cycles
   * - ``bly_trellis_step``
     - two trellis positions of one of two interleaved TUs
     - one pair per cycle, a slot's pairs two cycles apart
     - 14 cycles
   * - ``bly_trellis_engine``
     - step, decision RAM and traceback
     - one pair per cycle on the slot of ``trellis_stage_turn``
     - last group of a 16x16 TU 51 cycles after its last pair, at most
   * - ``bly_trellis_rates``
     - trellis rate tables from a context snapshot
     - one snapshot per slot
     - tables valid 20 cycles after the start

The package ``bly_xform_pkg`` holds the shared records (``bly_pred_req_t``, ``bly_ref_t``,
``bly_ref_avail_t``, ``bly_xform_tu_t``, ``bly_quant_tu_t``), the kernel table and the QP tables.

Predictor
^^^^^^^^^

A request carries the block size, the component class, the mode, the bit depth, the raw reference
samples and one availability flag per run of four samples. The caller fills ``bly_ref_t`` from its
own sources (original or reconstructed samples and the row above) and never substitutes itself.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``stage_pred_valid``
     - in
     - logic
     - request, taken when ``pred_stage_ready`` is high
   * - ``stage_pred_req``
     - in
     - ``bly_pred_req_t``
     - size code, chroma, mode, bit depth. A chroma request carries the resolved mode index
   * - ``stage_pred_ref``, ``stage_pred_avail``
     - in
     - ``bly_ref_t``, ``bly_ref_avail_t``
     - raw references and their availability, read in the request cycle only
   * - ``pred_stage_ready``
     - out
     - logic
     - low for beat count minus one cycles after each request
   * - ``pred_table_read``, ``pred_table_row``, ``table_pred_weights``
     - out, out, in
     - logic
     - MIP table row read, 64 weights one cycle after the row address
   * - ``pred_stage_valid``, ``pred_stage_first``, ``pred_stage_last``, ``pred_stage_samples``
     - out
     - logic
     - predicted rows, one beat per cycle from first to last

The pipeline has seven stages:

1. ``bly_ref_gather`` finds the fill value of every unavailable run with one chain over the 17
   runs in scan order and substitutes.
2. It smooths both sides and selects the smoothed or the plain set by mode and size.
3. Four group sums of the DC references.
4. The DC value, and the main reference of the angular modes, from index -16 to 33, with the
   projected side below index 0.
5. The output registers hold the block while it streams one beat a cycle.
6. Every lane selects four weights and four samples. DC, planar and angular all reduce to
   ``(sum of weight x sample + rounding) >> shift``, and the angular taps come from the main
   reference at ``x + k + 1`` and ``x + k + 2``.
7. The weighted sum, or the clipped edge value of modes 10 and 26.

Requests may follow each other at the beat count of the previous block, so a stream of 4x4 blocks
runs at one block per cycle. A MIP request leaves the gather stage for ``bly_mip`` instead:

- The boundary averages and the input vector are formed in the cycle the gathered references
  arrive, and the first table row is read in the same cycle.
- A 4x4 matrix is one row of the table, an 8x8 matrix two and a 16x16 matrix eight. Each row
  gives 16 or 8 reduced samples, multiplied and summed over two stages.
- The upsampled block is written to a 16 x 16 array one cycle after the last reduced sample, and
  the output stage streams it like any other block.

A MIP block reaches the output one cycle per table row later than the other modes, so the request
after a MIP request waits that many cycles longer. Two MIP descriptors can be in flight, which a
two-entry queue covers.

``bly_mip_table`` holds one copy of the table in 80 rows of 64 bytes behind ``bly_sram_sp``. The
macros have no write mask, so an APB word write reads its row and writes the merged row in the
next cycle. Its checker asserts that a read never meets a write, which holds because software
writes the table only while the encoder is idle.

Transforms
^^^^^^^^^^

Both transforms are built from a row pass, ``bly_xform_rows``, which transforms along the lanes of
each beat, and a column pass, ``bly_xform_cols``, which transforms across the beats of a TU. The
forward transform runs rows then columns, the inverse columns then rows, so both take and deliver TU
rows in the order the coefficient buffer stores them. Every product is an 8-bit kernel entry times a
sample, a coefficient or a butterfly sum at its natural width, and no general multiplier is wider
than 16 x 8 bits.

Row pass
""""""""

The row pass takes one beat per cycle, which is one 16-point row, two 8-point rows or four 4-point
rows, in eight stages.

- Stage 1 is the input register. The forward pass also forms the first butterfly level for all
  three sizes and mirrors the lanes of each row for DCT-VIII.
- In stage 2 the forward pass forms the second and third butterfly levels of the even halves. Both
  directions route every butterfly output or coefficient to the product unit of its frequency class.
- Stage 3 holds the constant products and the choice of 16 terms for every output lane by kernel
  and size.
- Stages 4 to 7 are a four-level adder tree, one level per stage.
- Stage 8 shifts and clips, and reverses the lanes of the inverse DCT-VIII.

DCT-II runs in even-odd (partial butterfly) form. Its products fall into four classes, and the units
of the smaller classes are shared between sizes:

.. list-table::
   :header-rows: 1

   * - class
     - magnitudes
     - units x inputs
     - forward input (16, 8, 4 points)
     - forward width
   * - odd of 16 points
     - 90, 87, 80, 70, 57, 43, 25, 9
     - 1 x 8
     - level 1
     - 14 bits
   * - odd of 8 points
     - 89, 75, 50, 18
     - 2 x 4
     - level 2, level 1
     - 15 bits
   * - odd of 4 points
     - 83, 36
     - 4 x 2
     - level 3, level 2, level 1
     - 16 bits
   * - even pair
     - 64 (shift only)
     - 4 x 2
     - level 3, level 2, level 1
     - 16 bits

The widths are those of a 13-bit residual. Each butterfly level adds one bit, so a 16-point row
multiplies 14-, 15- and 16-bit sums. The inverse pass multiplies the 16-bit coefficients of each
class directly, and the output butterflies become signed terms of the adder tree.

DST-VII multiplies every input lane by each magnitude that its column of the 4-, 8- and 16-point
kernels holds. A product that two sizes need (17 and 85 at 8 and 16 points, 55 at 4 and 16) is
built once, which leaves 327 constant multipliers per pass. DCT-VIII uses the same multipliers,
because on the integer tables of the Decoding process entry ``(k, n)`` of DCT-VIII equals
``(-1)^k`` times entry ``(k, N - 1 - n)`` of DST-VII at all three sizes. The row pass checks this
identity at elaboration. It is applied differently in the two directions:

- Forward, DCT-VIII is DST-VII of the mirrored row with the odd outputs negated.
- Inverse, DCT-VIII is the inverse DST-VII of the input with alternating signs, and the output row
  is mirrored.

A negative kernel entry enters the tree as the inverted product. The count of inverted terms of a
lane is a constant of kernel and size, and it is added with the rounding offset at the first tree
level, which gives the exact sum. An odd forward DCT-VIII output adds ``-(rounding + 1)`` instead and
is inverted after the tree, which yields the rounding offset minus the sum without another adder.
The same signs carry the alternating input signs of the inverse DCT-VIII.

Column pass
"""""""""""

For every beat, 256 multipliers each take a 16-bit coefficient and an 8-bit kernel entry that kernel,
size, beat and position select. Multiplier ``(s, l)`` serves output row ``s`` of column ``l`` at
16 points. At 8 points multipliers ``s`` and ``s + 4`` (``s < 4``) weight the two rows of the beat
for output row ``2s + l / 8``, and at 4 points multipliers 0, 4, 8 and 12 weight the four rows for
output row ``l / 4``. The pass has five stages: operands and entries, products, the sums of the rows
of one beat, accumulation and, after the TU, shift and clip.

The accumulator holds the TU in output beat order and starts from the rounding offset. On the last
beat it is copied to the hold registers, which shift one beat per cycle into the shift and clip
stage while the next TU accumulates. Neither array is read by index, so both stay in flops.

The hold registers are the only hazard. A TU may start once the readout of the previous TU ends no
later than the cycle the new TU's last beat reaches the accumulator. ``inv_stage_ready`` applies
this rule for the size offered on the input, so same-size TUs run back to back and a 4x4 after a
16x16 waits 15 cycles. ``fwd_stage_ready`` applies it at twice the distance, so a 4x4 after a
16x16 waits 30 cycles. In exchange, the coefficient rows of the forward transform always meet the
inverse transform's rule, and a chain of forward transform, quantizer, dequantizer and inverse
transform with fixed latencies between them never has to look at ``inv_stage_ready``. A TU's beats
may have gaps but must not interleave with another TU.

.. list-table::
   :header-rows: 1

   * - stage
     - forward
     - inverse
   * - first pass, shift
     - rows, ``n + bd - 9``
     - columns, 7
   * - second pass, shift
     - columns, ``n + 6``
     - rows, ``20 - bd``
   * - output
     - 16-bit coefficients
     - residual saturated to 13 bits

The inverse output is saturated to ``-4096 .. 4095``. Reconstruction clips ``pred + r`` to the
sample range afterwards, so the narrowing never changes a reconstructed sample.

Multipliers
"""""""""""

Constant multipliers are shift-add networks that synthesis builds from a fixed operand. The column
pass multipliers take their kernel entry from a small table, so they are general 16 x 8 bit
multipliers.

.. list-table::
   :header-rows: 1

   * - instance
     - constant multipliers
     - 16 x 8 bit multipliers
   * - ``bly_fwd_xform``
     - 439 (327 sine, 112 DCT-II), 13 to 16 bits wide
     - 256
   * - ``bly_inv_xform``
     - 439 (327 sine, 112 DCT-II), 16 bits wide
     - 256
   * - ``bly_recon_fdct4``, each of 2
     - 16 (83 and 36 on four odd pairs), 14 and 17 bits wide
     - none
   * - ``bly_recon_idct4``, each of 2
     - 16 (83 and 36 on four odd pairs), 16 bits wide
     - none

Synthesis
"""""""""

Each transform was synthesized alone with the flow of ``make synth`` (``syn/synth.tcl`` with
``BLY_TOP`` set to the module) and timed with ``syn/sta.tcl`` at 480 MHz and the slow corner.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area
     - worst setup slack
   * - ``bly_fwd_xform``
     - 387,019
     - 53,763 um2, 26% in flops
     - -187.9 ns
   * - ``bly_inv_xform``
     - 398,159
     - 55,113 um2, 26% in flops
     - -185.9 ns
   * - ``bly_recon_fdct4``
     - 8,370
     - 1,104 um2
     - -1.11 ns
   * - ``bly_recon_idct4``
     - 9,233
     - 1,177 um2
     - -0.78 ns

The flow inserts no buffers, so the slack is set by fanout, not by logic depth. The worst paths of
the transforms start at the valid and readout flops that enable whole register banks, with up to
10,723 loads on one net and more than 100 ns on the first gate. In the 4-point kernels a shift
amount drives every lane, and the 1.27 ns of its unbuffered inverter is most of the violation.

Quantizer and dequantizer
^^^^^^^^^^^^^^^^^^^^^^^^^

Both work lane by lane in four stages: the QP split and the operands, the multiply by the scale,
the rounding add, then shift, clip and sign. QP is split into ``QP div 6`` and ``QP mod 6`` by
comparison against constants, so no divider is built. The dequantizer takes
``stage_dequant_dq_en`` and one Q1 flag per lane (state 2 or 3), which the trellis or the parser's
state machine supplies in coding order. In the dependent case it multiplies ``2 l - sign(l)`` and
works on ``QP + 1`` with one more bit of shift. A net left shift skips the rounding add, because
the result is exact.

Trellis
^^^^^^^

The dependent quantizer's trellis of the Encoder algorithm is built from three modules and the
package ``bly_trellis_pkg``. ``bly_trellis_rates`` turns the context snapshot into rate tables at
the start of a slot. ``bly_trellis_step`` advances the four path metrics by two positions per cycle
and reports the best branch into every state. ``bly_trellis_engine`` wraps the step with a decision
RAM and the traceback, and returns the levels in scan order. Reconstruct can use the step on its own.

We step two positions at once because every end state of a pair is reached from every start state
through exactly one middle state: states 0 and 1 lead to states 0 and 2, and states 2 and 3 lead
to states 1 and 3. The step therefore precomputes a two-step branch cost ``B(s, s'')`` for the 16
pairs of states, adds it to the metric of ``s`` and keeps the smallest sum for every ``s''``, ties
to the lower ``s``. This returns the path of the one-position search with its tie-breaks:

- The level of a branch depends only on its state and parity, so the cheaper level of each parity
  is chosen before the metrics, ties to the lower level. Level 0 is always an even candidate.
- The one-position search breaks a tie at ``s''`` by the middle state and then by ``s``. The lower
  middle state always has the lower start states, so that order is the order of ``s``.
- Only state 0 is valid at the start of a TU, and every state is valid after the first pair.

Pairs run from (last, last - 1) down to (1, 0). The position coded first is called high (scan
index ``2j + 1``) and the other low (``2j``).

Step pipeline
"""""""""""""

The metric loop has an add stage and a select stage, so the step keeps the metrics of two slots
and interleaves two TUs. A pair of a slot may enter two cycles after the previous pair of the same
slot, never one.

.. list-table::
   :header-rows: 1

   * - stage
     - work, for both positions of the pair
   * - 1
     - operands, ``q = QP + 1`` split by comparison
   * - 2
     - ``a x Q[q mod 6]``
   * - 3
     - shift to the whole steps ``m``, capped at 65,536
   * - 4
     - candidate levels ``k0``, ``k0 + 1``, ``k1``, ``k1 + 1``, capped at 32,767, and their multiples
   * - 5
     - multiple times the dequantizer scale, remainder bins of every candidate
   * - 6
     - rounding add, remainder bins times the remainder unit
   * - 7
     - shift and clip to the dequantized magnitude ``t``
   * - 8
     - errors ``a - t`` and the rate sums from the table
   * - 9
     - squares
   * - 10
     - branch costs for the three state groups and three candidates
   * - 11
     - best level of each state group and parity
   * - 12
     - the 16 two-step branch costs
   * - 13
     - metric plus two-step cost
   * - 14
     - selection, metrics written back, decision out

States 0 and 1 share their quantizer and contexts, so the branch costs are computed for three state
groups (states 0 and 1, state 2, state 3). Every multiply and every add wider than 24 bits has a
stage of its own, except that the 42-bit metric add of stage 13 is the only logic of its stage.

.. list-table::
   :header-rows: 1

   * - quantity
     - bits
     - bound
   * - coefficient magnitude ``a``
     - 16
     - 32,768
   * - whole steps ``m``
     - 17
     - 65,536
   * - level
     - 15
     - 32,767
   * - table rate term
     - 29
     - below 2^28.2
   * - branch cost of one position
     - 34
     - below 2^32.2
   * - two-step branch cost
     - 35
     - below 2^33.2
   * - path metric
     - 42
     - below 2^40.2 after 256 positions

The bounds hold for the QP range of the Decoding process at each bit depth, because ``lambda <<
K-`` stays below 2^31 there.

Rate tables
"""""""""""

The record ``bly_trellis_rates_t`` holds, for one component at one TU size, the term
``((lambda x rho0) << K-) >> 12`` for every position class, state group and level kind (0, 1, 2, 3,
and 4 or more by parity), and the remainder unit ``(lambda << K-) >> 8``. A set of four records
(``bly_trellis_rate_set_t``) covers luma 4x4, 8x8 and 16x16 and chroma 8x8, and the TU record
names its table. The builder registers the snapshot, lambda and bit depth at its start pulse,
forms ``rho0`` for the 15 rows of component, class and state group, and multiplies one row of six
entries per cycle. The set is valid 20 cycles after the start pulse and stays valid until the next
one. The caller must not present pairs before that.

Engine
""""""

The engine keeps the decisions in one ``bly_sram_1r1w`` of 64 words of 464 bits (a macro). A word
holds the eight pairs of one coefficient group of 16 positions, and every pair holds the whole
steps of both positions and, for every end state, the start state and the two candidate indices.
The seven upper pairs of a group wait in a staging register of their slot until pair ``8g``
completes the word. The address is the slot, a bank and the group, so a slot writes one bank while
the other is traced back. A bank is busy from the first pair of its TU until its traceback ends,
and ``trellis_stage_ready`` of a slot is low while the bank it would write next is busy.

After the last pair the engine picks the end state of lowest metric, ties to the lower state. The
traceback of a slot reads one group in the cycles of that slot's turn, from group 0 up, so the
tracebacks of both slots share the read port. The eight links of a group are walked in one cycle,
because each link is a four-way select of a 2-bit state. A TU that finishes while the previous TU
of its slot is still traced back waits in its bank. A group leaves with the level magnitudes of its
16 positions and the state of each, whose bit 1 is the Q1 flag that ``bly_dequant`` takes and
which the residual rate needs.

A 16x16 TU spends 256 cycles in the forward pass and 32 in the traceback, which overlaps the next
TU of its slot. An engine therefore finishes two TUs of ``P`` pairs every ``2P`` cycles. The unit
test measures at most 51 cycles from the last pair of a 16x16 TU to its last group, 27 for 8x8 and
37 for a 4x4 TU that waits behind the traceback of its slot's previous TU.

Ports
"""""

``bly_trellis_step``:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``stage_step_rates``
     - in
     - ``bly_trellis_rate_set_t``
     - rate tables, stable while pairs are in flight
   * - ``stage_step_valid``, ``stage_step_slot``
     - in
     - logic
     - a pair of slot 0 or 1, at least two cycles after the slot's previous pair
   * - ``stage_step_first``, ``stage_step_last``
     - in
     - logic
     - pair (last, last - 1) and pair (1, 0) of the TU
   * - ``stage_step_tu``
     - in
     - ``bly_trellis_tu_t``
     - size, QP, bit depth and rate table of the TU
   * - ``stage_step_magnitude``
     - in
     - ``logic [1:0][15:0]``
     - ``|C|`` of the low position (index 0) and the high position (index 1)
   * - ``stage_step_class``
     - in
     - ``logic [1:0][1:0]``
     - position classes, in the same order
   * - ``step_stage_valid``, ``step_stage_slot``, ``step_stage_first``, ``step_stage_last``,
       ``step_stage_tu``
     - out
     - as the inputs
     - the pair, 14 cycles after it entered
   * - ``step_stage_decision``
     - out
     - ``bly_trellis_decision_t``
     - whole steps of both positions, and the start state and two candidate indices of the best
       branch into every end state
   * - ``step_stage_metric``
     - out
     - ``bly_trellis_metrics_t``
     - the four path metrics after the pair

``bly_trellis_engine`` adds ``rst_warn`` for its RAM wrapper:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``stage_trellis_rates``
     - in
     - ``bly_trellis_rate_set_t``
     - rate tables, stable while any TU is in the engine
   * - ``trellis_stage_turn``
     - out
     - logic
     - the slot whose pair may be presented in this cycle, alternating from 0 after reset
   * - ``trellis_stage_ready``
     - out
     - ``logic [1:0]``
     - the slot may present the first pair of a TU
   * - ``stage_trellis_valid``, ``stage_trellis_slot``, ``stage_trellis_first``,
       ``stage_trellis_last``, ``stage_trellis_tu``, ``stage_trellis_magnitude``,
       ``stage_trellis_class``
     - in
     - as the step
     - one pair, with ``stage_trellis_slot`` equal to ``trellis_stage_turn``
   * - ``trellis_stage_valid``, ``trellis_stage_slot``, ``trellis_stage_first``,
       ``trellis_stage_last``
     - out
     - logic
     - one coefficient group of a slot, group 0 first, a slot's groups two cycles apart
   * - ``trellis_stage_group``
     - out
     - ``logic [3:0]``
     - group index ``g``
   * - ``trellis_stage_level``
     - out
     - ``logic [15:0][14:0]``
     - level magnitudes of scan positions ``16g`` (index 0) to ``16g + 15``, without sign
   * - ``trellis_stage_state``
     - out
     - ``logic [15:0][1:0]``
     - quantizer state of each position, in the same order. Bit 1 is the Q1 flag of
       ``bly_dequant``

``bly_trellis_rates``:

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``stage_rates_start``
     - in
     - logic
     - one cycle, samples the three inputs below
   * - ``stage_rates_states``
     - in
     - ``bly_ctx_states_t``
     - context snapshot
   * - ``stage_rates_lambda``
     - in
     - ``logic [28:0]``
     - lambda of the CTU's QP, 8 fractional bits
   * - ``stage_rates_depth``
     - in
     - ``bly_depth_e``
     - bit depth
   * - ``rates_stage_valid``, ``rates_stage_set``
     - out
     - ``bly_trellis_rate_set_t``
     - the four tables, valid from 20 cycles after the start until the next start

The signs stay with the caller, which applies each coefficient's sign to its nonzero level.

Verification
^^^^^^^^^^^^

Each unit has a self-checking Verilator testbench. The expected values come from a Python
reference written from the Decoding process (``dv/unit/xform/xform_model.py`` and
``dv/unit/pred/pred_model.py``), which builds its kernels from the real basis functions and
substitutes sample by sample, not run by run.

.. list-table::
   :header-rows: 1

   * - target
     - content
     - result
   * - ``unit-xform``
     - kernel bounds against SciPy and the defining formulas, including 12-bit full scale through
       the 16-point DST-VII; 630 forward and 1,170 inverse TUs over every size, MTS pair and bit
       depth, with random blocks, full-scale blocks and full-scale sign patterns of the basis
       functions with the largest magnitude sums, back to back and with 30% input gaps; 630 TUs
       through the forward transform straight into the inverse transform. The latency of every TU
       is checked.
     - pass, latency 13 cycles
   * - ``unit-quant``
     - 1,728 beats over every QP of every bit depth and size, scalar and dependent with random Q1
       flags, extreme levels and coefficients
     - pass
   * - ``unit-trellis``
     - ``bly_trellis_engine`` and ``bly_trellis_rates`` against the C model's trellis
       (``bly_model_trellis``) with a random snapshot per group: all-zero TUs at every bit depth,
       one full-scale coefficient at the lowest and highest QP, the last position at every scan
       position of luma 4x4, 8x8 and 16x16 and chroma 8x8, 12-bit full-scale coefficients, every
       QP of every bit depth with 20% pair gaps, and 60 random groups. Three seeds of 2,052 TUs,
       levels and states checked at every position.
     - pass
   * - ``unit-pred``
     - 1,500 blocks of every mode, MIP included, every size and bit depth, with random, edge and
       empty availability, at 16 and 64 lanes and with 30% request gaps, the MIP table loaded
       through ``bly_mip_table`` from a random table; 400 DC blocks with 40% request gaps
     - pass, latency 7 to 16 cycles

Known limits:

- Every TU starts the trellis in state 0, as the Encoder algorithm defines, so no other start
  state is tested. Chroma is tested at 8x8 only, the one chroma TU size of a 4:2:0 CTU.
- ``bly_mip`` reads 64 weights per cycle, so a 16x16 MIP block occupies the table for 8 cycles.
  The search stage's plan of 48 weights per cycle is not supported.
- The transforms are built for 16 lanes only.
- The slack figures above come from netlists without buffering. They do not show whether the
  logic of every stage fits 2.083 ns, which needs a run with fanout repair (``make pnr``) or
  duplicated enable flops in the RTL.
