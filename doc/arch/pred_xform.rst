Predictor, transforms and quantizer
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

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
   * - ``bly_search_mip``
     - reduced blocks of every MIP matrix for the 21 blocks of a CTU, 128 multipliers
     - one pass of 368 cycles after the 21 boundaries
     - reduced samples 5 cycles after each cycle of the pass
   * - ``bly_fwd_xform``
     - 2-D forward transform, any kernel pair, 4 to 16 points
     - one beat per cycle, subject to ``fwd_stage_ready``
     - first coefficient row ``10 + B`` cycles after the last residual row, ``B`` being the beats
       of the TU
   * - ``bly_inv_xform``
     - 2-D inverse transform
     - one beat per cycle, subject to ``inv_stage_ready``
     - first residual row ``7 + B`` cycles after the last coefficient row
   * - ``bly_quant``
     - scalar quantization
     - one beat per cycle
     - 4 cycles
   * - ``bly_dequant``
     - scalar and dependent dequantization
     - one beat per cycle
     - 4 cycles
   * - ``bly_trellis_branch``
     - trellis branch costs of two or four positions, by state group and parity
     - one set of positions per cycle
     - 11 cycles
   * - ``bly_trellis_step``
     - two trellis positions of one of two interleaved TUs
     - one pair per cycle, a slot's pairs two cycles apart
     - 14 cycles
   * - ``bly_trellis_quad_step``
     - four trellis positions of one of two interleaved TUs
     - one quad per cycle, a slot's quads two cycles apart
     - 16 cycles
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
"""""""""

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

A MIP block reaches the output one cycle per table row plus one later than the other modes, so
the request after a MIP request waits that many cycles longer. Two MIP descriptors can be in flight, which a
two-entry queue covers.


MIP table copies
""""""""""""""""

Search, decide and reconstruct each hold their own copy of the 5,120-byte table, a ``bly_mip_table``
of 80 rows of 64 bytes in one ``bly_sram_sp`` (two fakeram7_256x256 macros). Row ``r`` holds table
bytes ``64 r`` to ``64 r + 63`` in the order of the Decoding process (4x4 matrices from byte 0,
8x8 from 1,024, 16x16 from 2,048), so a 4x4 matrix is one read, an 8x8 matrix two and a 16x16
matrix eight. All three copies take the same APB word writes. Software must load the whole table
before it enables MIP, because the copies have no reset value and a word that was never written
may differ between them.

.. list-table::
   :header-rows: 1

   * - copy
     - instanced in
     - reader
     - reads per CTU
   * - search
     - ``bly_search_stage``
     - the MIP lane (``bly_search_mip``), one row held for up to 16 cycles
     - 80
   * - decide
     - ``bly_decide_predict``
     - ``bly_mip`` inside decide's predictor, one row a cycle
     - at most 96
   * - reconstruct
     - ``bly_recon_stage``
     - the 4x4 loop and the luma TU engine
     - at most 16

Reconstruct has two readers on one port. The 4x4 loop reads only at counts ``21 + 20 b``, when
the luma TU engine has finished the reads of its window, so their reads never meet. A quadrant takes one row per 4x4 CU or two for an 8x8
CU, and a 16x16 CU takes eight, so a CTU reads at most 16 rows. Chroma never reads the table,
because the Bitstream specification resolves DM of a MIP CU to planar.

Search MIP lane
'''''''''''''''

``bly_search_mip`` computes the reduced block of every matrix in both transposes for all 21 blocks
of a CTU with 128 multipliers, grouped in 16 units of eight (two halves of four at 4x4). Search
loads the averaged boundary of each block before the pass, and the lane forms both input vectors.
The pass reads the byte-order copy in this order:

.. list-table::
   :header-rows: 1

   * - size
     - one row
     - cycles per row
     - units at work
     - cycles
   * - 16x16
     - eight outputs of one matrix
     - 1
     - unit ``k``: output ``k / 2``, transpose ``k mod 2``
     - 48
   * - 8x8
     - eight outputs of one matrix
     - 4
     - two outputs a cycle, unit ``k``: block ``(k mod 8) / 2``, transpose ``k mod 2``
     - 64
   * - 4x4
     - all 16 outputs of one matrix
     - 16
     - one output a cycle, half ``h`` of unit ``k``: block ``k``, transpose ``h``
     - 256

The 368 cycles keep all 128 multipliers busy (47,104 products). A row is read in the cycle before
its first use and held in a register, so the copy sees 80 reads. The 16x16 matrices go first, so
that their predictions, which are the most samples to upsample and measure, are not the last to
finish. Every read group ends whole predictions: two every 8 cycles at 16x16, eight every 8 cycles
at 8x8 and 32 every 16 cycles at 4x4, which is 512 samples after upsampling each time, or 64
samples a cycle for the lane's Hadamard unit. The pipeline has five register stages after the read
(row select, products, half sums, sums with the rounding offset, and the clipped sample), so the
last reduced sample of a pass leaves 373 cycles after the start.

Table writes
''''''''''''

The macros have no write mask, so a copy merges an APB word into its row by a read and a write.
The registers give every MIP table write one wait state and drive the copies from flops:

.. list-table::
   :header-rows: 1

   * - cycle
     - registers
     - copies
   * - setup
     - decode, with the refusal rules of the Interface specification
     - idle
   * - first access cycle
     - ``ctrl_mip_wr_prepare`` if the setup cycle was not refused, decode again
     - read the row
   * - second access cycle, ``pready`` high
     - ``ctrl_mip_wr_valid`` if neither cycle was refused, ``pslverr`` otherwise
     - write the merged row

``ctrl_mip_wr_addr`` (word address) and ``ctrl_mip_wr_data`` are registered in the setup cycle.
A write is accepted only if its row was read in the cycle before, so a frame context entry
released between the two decodes cannot let a write through without its read. The write lands in
the cycle the access completes, so a write answered without an error in the cycle before a core
reset warning still reaches every copy, and a refused write writes no copy. An access held by the
register reset starts the sequence again after release.

Prepare and write happen only while ``ENABLE`` is clear, no frame context entry is in use and the
core is out of reset. An entry is released only after the last slot of its frame has ended, so no
stage reads a copy in those cycles. Each copy's checker asserts that a stage read never meets a
prepare or a write and that every write follows a prepare of the same word.

Transforms
""""""""""

Each transform is a pass along the lanes of every beat, a transpose store, a second pass of the
same kind and a second transpose store. Both passes are ``bly_xform_rows``, a network of constant
products: every product is an 8-bit kernel entry times a sample, a coefficient or a butterfly sum
at its natural width, and no product of two signals is formed anywhere in a transform. The forward
transform runs the horizontal kernel first and the inverse the vertical kernel, and both take and
deliver TU rows in the order the coefficient buffer stores them.

.. list-table::
   :header-rows: 1

   * - transform
     - order of the units
     - stages of the passes
   * - ``bly_fwd_xform``
     - row pass, ``u_turn_rows``, column pass, ``u_turn_cols``, output register
     - 5 and 5
   * - ``bly_inv_xform``
     - ``u_turn_in``, column pass, ``u_turn_cols``, row pass
     - 4 and 4

A column pass is the same network as a row pass. It sees the TU transposed, so lane ``l`` of its
beat ``j`` holds row ``l mod N`` of column ``j x (16 / N) + l / N``, and it transforms each column
along the lanes with the vertical kernel.

Lane pass
'''''''''

A pass takes one beat per cycle, which is one 16-point row, two 8-point rows or four 4-point rows.
The forward pass has five stages:

- Stage 1 forms the first butterfly level for all three sizes and mirrors the lanes of each row for
  DCT-VIII.
- Stage 2 forms the second and third butterfly levels of the even halves and routes every
  butterfly output to the product unit of its frequency class.
- Stage 3 holds the constant products and the choice of 16 terms for every output lane by kernel
  and size.
- Stage 4 is the sum of the 16 terms and the correction of each lane.
- Stage 5 shifts and clips, and reverses the lanes of the inverse DCT-VIII.

The inverse pass has no butterflies in front of its products, so it routes its input to the
product units in its first stage and has four stages.

The sum, shift and clip of each output lane is one ``bly_xform_tree``. It reduces the 17 operands
with six levels of carry-save adders to two vectors and adds them with one carry-propagate adder,
all in one stage, and shifts and clips in the cycle after. The module has no parameters and works
at the widest widths of any pass (26-bit terms, 28-bit sums, clip to 16 bits), so every pass
instances the same netlist 16 times. The widest terms are the forward column pass's, whose 16-bit
input grows to 19 bits in three butterfly levels. A sum of 16 products of a 16-bit input and a
kernel entry is below 2^25.5, so 28 bits hold every sum with the rounding, and the carry-save
vectors may wrap at that width without changing the result. The inverse output is clipped a second
time to the residual range, which equals one clip to that range. The forward DCT-VIII inversion of
the odd lanes is an input of the tree.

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

The widths are those of a 13-bit residual in the row pass. Each butterfly level adds one bit, so a
16-point row multiplies 14-, 15- and 16-bit sums, and the forward column pass multiplies 17- to
19-bit sums of its 16-bit input. The inverse pass multiplies the 16-bit coefficients of each
class directly, and the output butterflies become signed terms of the adder tree.

DST-VII multiplies every input lane by each magnitude that its column of the 4-, 8- and 16-point
kernels holds. A product that two sizes need (17 and 85 at 8 and 16 points, 55 at 4 and 16) is
built once, which leaves 327 constant multipliers per pass. DCT-VIII uses the same multipliers,
because on the integer tables of the Decoding process entry ``(k, n)`` of DCT-VIII equals
``(-1)^k`` times entry ``(k, N - 1 - n)`` of DST-VII at all three sizes. The pass checks this
identity at elaboration. It is applied differently in the two directions:

- Forward, DCT-VIII is DST-VII of the mirrored row with the odd outputs negated.
- Inverse, DCT-VIII is the inverse DST-VII of the input with alternating signs, and the output row
  is mirrored.

A negative kernel entry enters the tree as the inverted product. The count of inverted terms of a
lane is a constant of kernel and size, and it enters the tree with the rounding offset as the
seventeenth operand, which gives the exact sum. An odd forward DCT-VIII output adds ``-(rounding + 1)`` instead and
is inverted after the tree, which yields the rounding offset minus the sum without another adder.
The same signs carry the alternating input signs of the inverse DCT-VIII.

Transpose stores
''''''''''''''''

A transpose store (``bly_xform_transpose``) holds two TUs of 16-bit values in 16 banks of one
``bly_sram_1r1w`` each, 32 words deep and read directly, so that one TU is written while the
previous one drains. A TU takes the half that the previous TU did not use. Every row beat and every
transposed beat of a TU touches each bank exactly once:

.. list-table::
   :header-rows: 1

   * - size
     - bank of element (row ``r``, column ``c``)
     - word in the half
   * - 16x16
     - ``(r + c) mod 16``
     - ``r``
   * - 8x8
     - ``8 (r mod 2) + (r + c) mod 8``
     - ``r / 2``
   * - 4x4
     - not stored
     -

A TU drains from the cycle in which its last beat is written, one transposed beat per cycle. That
beat is not in the banks yet, so the lanes that hold its elements are taken from the store's input
in that cycle. A 4x4 TU is one beat and leaves the store entirely through this bypass, in the
cycle it arrives. The transposed beat goes straight into the next pass, whose first stage takes the
bank select, the lane order and the bypass in front of its own logic.

The bank read addresses and the lane order come from registers only. Outside a drain the banks are
set up for the first transposed beat of the TU being written, whose size is registered with its
first beat. This is exact because a TU never completes while another drains, which the checker
asserts. The first beat of a 4x4 TU has no size register behind it, but none of its lanes reads a
bank. The input thus reaches the output only through the bypass and the beat fields.

Latency and ready
'''''''''''''''''

A pass can start a TU only once the whole TU is in the store in front of it, so a transpose costs
the beats of the TU and nothing more. ``bly_xform_pkg`` gives the latency from the last input beat
of a TU to its first output beat as ``fwd_xform_latency`` and ``inv_xform_latency``, and the unit
test holds every TU to them:

.. list-table::
   :header-rows: 1

   * - TU
     - beats ``B``
     - forward, ``10 + B``
     - inverse, ``7 + B``
     - forward straight into inverse, last input to first output
   * - 4x4
     - 1
     - 11
     - 8
     - 19
   * - 8x8
     - 4
     - 14
     - 11
     - 28
   * - 16x16
     - 16
     - 26
     - 23
     - 64

The column pass of a forward 4x4 TU delivers 10 cycles after its last residual beat,
so the output register adds the 11th. The inverse takes its transposed beats in the cycle of the
last coefficient beat, and its row pass delivers 4 cycles after the last transposed beat of the
second store.

Each store drains one TU at a time. The next TU's last beat may therefore reach a store only after
the previous TU has drained, which at the second store is ``2 B - B'`` cycles after the previous
TU's last input beat, ``B`` and ``B'`` being the beats of the two TUs. The inverse transform's
``inv_stage_ready`` applies this rule for the size offered on the input, so TUs of one size run
back to back and a 4x4 TU after a 16x16 TU waits 30 cycles. ``fwd_stage_ready`` applies the rule
with ``4 B - 3 B'``, so that the coefficient rows of the forward transform always meet the inverse
transform's rule, whose latency grows by two cycles per beat of the TU. A chain of forward
transform, quantizer, dequantizer and inverse transform with fixed latencies between them therefore
never has to look at ``inv_stage_ready``. A 4x4 TU after a 16x16 TU waits 60 cycles at the forward
input and an 8x8 TU 48. A forward transform whose coefficients never reach an inverse transform is
built with the parameter ``FEEDS_INVERSE`` clear and applies ``2 B - B'``, as decide's does. A TU's beats may have gaps but must not interleave with another TU.

Both transforms take their input through one ``bly_xform_framer``. It marks the first and last beat
of each TU from ``first`` and the TU size, and it holds the spacing counter behind the ready
output. The counter is loaded with ``2 B`` at a TU's last beat, or ``4 B`` with ``FEEDS_INVERSE``,
and counts down by one per cycle. The input is ready while the counter is at most ``2 B'``, or
``4 B'``, for the TU offered.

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

Both passes carry their valid bit and the sideband of each beat (first, last, TU, shift and
kernel) through one ``bly_xform_delay``. A sideband stage loads only behind a valid beat, and only
the valid bits are reset. The checker of each store asserts the framing of its input and that no TU
completes while the previous one still drains. The quantizer, the dequantizer, the trellis branch
stages and the copy reads of reconstruct's fallback lane carry their own valid bits and sidebands
through the same module.

Multipliers
'''''''''''

Constant multipliers are shift-add networks that synthesis builds from a fixed operand. No
transform has a general multiplier, and neither do the five-pair units of decide. Each pass of the two large transforms has 439 constant
multipliers (327 sine, 112 DCT-II) and 16 lane trees of 15 carry-save adders and one
carry-propagate adder, and a forward pass adds 68 butterfly adders. The transpose bits are the
flops of the two stores, 2 x 2 x 256 words of 16 bits.

.. list-table::
   :header-rows: 1

   * - instance
     - constant multipliers
     - adders
     - transpose bits
   * - ``bly_fwd_xform`` in decide (``bly_decide_residual``) and in both lanes of reconstruct
       (``bly_recon_tu``)
     - 878, 13 to 16 bits wide in the row pass and 16 to 19 bits in the column pass
     - 136 butterfly, 480 carry-save, 32 carry-propagate
     - 16,384
   * - ``bly_inv_xform`` in both lanes of reconstruct
     - 878, 16 bits wide
     - 480 carry-save, 32 carry-propagate
     - 16,384
   * - ``bly_mts_former`` for decide, not instanced yet
     - 1,622: 766 in the three row passes, 112 in the DCT-II column pass and 372 in each sine
       network
     - 136 butterfly, 1,920 carry-save, 128 carry-propagate
     - 24,576, and 40,960 in the group store

Synthesis
'''''''''

``make synth`` synthesizes ``bly_xform_tree`` and ``bly_xform_transpose`` once each and reads
their netlists as black boxes in both transforms, and the transform netlists are black boxes in the
stages. The timing of a transform links these netlists, so every path through a lane or a store is
timed whole. The figures below come from ``make run-synth-<module>`` and ``make run-sta-<module>``
at 480 MHz and the slow corner, before placement, the transforms with ``BLY_GENERIC_ABC=0``. A
transform's cells and area include its 32 lane trees and two stores, and the slack of a lane tree
or a store is that of the worst path through it in the forward transform. The MIP table copy and
the input framer of the transforms were synthesized alone with the same scripts, the framer with
``BLY_GENERIC_ABC=0``.

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area
     - worst setup slack
     - run time, peak memory
   * - ``bly_xform_tree``
     - 2,035
     - 269 um2
     - +817.8 ps
     - 12 s, 169 MB
   * - ``bly_xform_transpose``
     - 52,584, of which 8,192 flops of the banks
     - 7,103 um2
     - +269.9 ps
     - 107 s, 215 MB
   * - ``bly_fwd_xform``
     - 399,289
     - 51,402 um2
     - +269.9 ps
     - 746 s, 2,642 MB
   * - ``bly_inv_xform``
     - 401,778
     - 51,217 um2
     - +732.0 ps
     - 894 s, 2,240 MB
   * - ``bly_mts_former``
     - not finished in this version
     -
     -
     -
   * - ``bly_xform_framer``
     - 92, of which 11 flops
     - 12 um2
     - +558 ps
     - 8 s, 162 MB
   * - ``bly_mip_table``
     - 1,323, two of them macros
     - 5,627 um2, 5,586 um2 in the macros
     - +1.14 ns
     - not recorded

A lane tree or a store alone is timed between its own registers only, and its port paths are
timed in the transform that links it (Area and timing, Modules below a unit). Inside a transform
the store's input is a pass's output register, and its output feeds the first stage of the next
pass, so the stage behind a store is the path to watch. In the forward transform it is the worst
path, from the drain counter of ``u_turn_rows`` through the read map, the bank read and the lane
order into the first butterfly level of the column pass. A lane tree's worst path runs from the
stage 3 terms through the carry-save levels and the carry-propagate add into its sum register.
Before the bank addresses were taken from registers, the path from the last-beat flag through the
read address and the bank read missed by 0.2 ps in a run of the store alone under the unit port
budgets (52,141 cells, 7,075 um2). The stores are a large share of each transform, about 14,200
um2 for the two of them.

The transforms of the first release, with their general multipliers, measured 522,759 cells
(``bly_fwd_xform``) and 538,098 cells (``bly_inv_xform``).

The 4x4 loop of reconstruct has passes of its own for every kernel (``bly_recon_frow4`` and
``bly_recon_xform4``), which the Reconstruct stage chapter describes in its 4x4 loop section.

Quantizer and dequantizer
"""""""""""""""""""""""""

Both work lane by lane in four stages: the QP split and the operands, the multiply by the scale,
the rounding add, then shift, clip and sign. QP is split into ``QP div 6`` and ``QP mod 6`` by
comparison against constants, so no divider is built. The dequantizer takes
``stage_dequant_dq_en`` and one Q1 flag per lane (state 2 or 3), which the trellis or the parser's
state machine supplies in coding order. In the dependent case it multiplies ``2 l - sign(l)`` and
works on ``QP + 1`` with one more bit of shift. A net left shift skips the rounding add, because
the result is exact.

Trellis
"""""""

The dependent quantizer's trellis of the Encoder algorithm is built from the package
``bly_trellis_pkg`` and these modules:

- ``bly_trellis_rates`` turns the context snapshot into rate tables at the start of a slot.
- ``bly_trellis_branch`` computes the branch costs of two or four positions.
- ``bly_trellis_step`` advances the four path metrics of a TU by two positions and reports the
  best branch into every state. ``bly_trellis_quad_step`` does the same for four positions.
- ``bly_trellis_engine`` wraps either step with a decision RAM and the traceback, and returns the
  levels in scan order. Its parameter ``STEP_POSITIONS`` is 2 by default and 4 for the quad step.

Reconstruct can use either step on its own.

We step two positions at once because every end state of a pair is reached from every start state
through exactly one middle state: states 0 and 1 lead to states 0 and 2, and states 2 and 3 lead
to states 1 and 3. The step therefore precomputes a two-step branch cost ``B(s, s'')`` for the 16
pairs of states, adds it to the metric of ``s`` and keeps the smallest sum for every ``s''``, ties
to the lower ``s``. This returns the path of the one-position search with its tie-breaks:

- The level of a branch depends only on its state and parity, so the cheaper level of each parity
  is chosen before the metrics, ties to the lower level. Level 0 is always an even candidate.
- The one-position search breaks a tie at ``s''`` by the middle state and then by ``s``. The lower
  middle state always has the lower start states, so that order is the order of ``s``.
- Only state 0 is valid at the start of a TU, and every state is valid after the first pair. The
  first pair therefore takes the sums from state 0 alone, and no metric stands for an invalid
  state.

The trellis visits every position of the TU, so its pairs run from scan indices ``N x N - 1`` and
``N x N - 2`` down to 1 and 0, whatever the last nonzero level turns out to be. The position coded
first is called high (scan index ``2j + 1``) and the other low (``2j``). As the Encoder algorithm
defines, the trellis adds nothing for the cbf, the last position or the group flags. The caller
prices those from the levels, as it does for the scalar quantizer, and an all-zero result is an
ordinary path through state 0.

Step pipeline
'''''''''''''

The metric loop has an add stage and a select stage, so the step keeps the metrics of two slots
and interleaves two TUs. A pair of a slot may enter two cycles after the previous pair of the same
slot, never one. The select stage compares the four sums of every end state in six parallel
comparisons and takes the start state that is below every lower state and not above any higher
one, then selects its sum with an AND-OR mux. The engine picks the end state of a TU the same way.
A two-level tournament would not fit the cycle.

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
     - errors ``a - t``, the table terms of every candidate
   * - 9
     - squares, table terms plus remainder terms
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

Four-position step
''''''''''''''''''

``bly_trellis_quad_step`` advances a TU by four positions per turn, so a slot covers a 16x16 TU in
128 cycles. The branch costs of the four positions come from ``bly_trellis_branch`` as in the
two-position step, and the two pairs of a quad (positions ``4q + 3`` and ``4q + 2``, then ``4q +
1`` and ``4q``) are combined into pair costs. Unlike a pair, a quad reaches every end state ``e``
from every start state ``s`` through each of the four middle states ``m`` after its first pair.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 12
     - the 16 pair costs of each of the two pairs
   * - 13
     - the 64 sums of a first-pair cost and a second-pair cost
   * - 14
     - for every ``s`` and ``e`` the cheapest ``m``, ties to the lower ``m``
   * - 15
     - metric plus four-position cost
   * - 16
     - selection, metrics written back, decision out

The choice of ``m`` for a given ``s`` and ``e`` does not depend on the metrics, so it is made ahead
of the loop. The one-position search breaks a tie at ``e`` by the middle state first and then by
the start state, because the tie at ``e`` is settled by the second pair and the tie at ``m`` by
the first. The select stage therefore orders tied sums by the precomputed ``m`` of each ``s`` and
then by ``s``. Ordering by ``s`` alone gives a different path, which the unit test shows on
snapshots where every context costs the same. A quad decision holds the whole steps of its four
positions and, for every end state, ``s``, ``m`` and four candidate indices (116 bits), so four
quads fill the same 464-bit group word as eight pairs.

Rate tables
'''''''''''

The record ``bly_trellis_rates_t`` holds, for one component at one TU size, the term
``((lambda x rho0) << K-) >> 12`` for every position class, state group and level kind (0, 1, 2, 3,
and 4 or more by parity), and the remainder unit ``(lambda << K-) >> 8``. A set of four records
(``bly_trellis_rate_set_t``) covers luma 4x4, 8x8 and 16x16 and chroma 8x8, and the TU record
names its table. The builder registers the snapshot, lambda and bit depth at its start pulse and
forms ``rho0`` (10 bits, at most 568 sixteenths) for 15 rows: rows 0 to 5 are chroma and rows 6 to
14 luma, each row one position class and state group in the order class then group. One row of
six entries is multiplied per cycle by the 29-bit lambda, in a stage of its own, and the product
is shifted into the luma 4x4, 8x8 and 16x16 records or the chroma record. The set is valid 20
cycles after the start pulse and stays valid until the next one. The caller must not present
pairs before that.

The set is a register file of 6,264 bits that the step reads by table, class, state group and
level kind, 18 times per cycle. It changes only at the start pulse, so every read is a mux tree on
stable flops, and the read has a stage of its own (stage 8).

Engine
''''''

The engine keeps the decisions in one ``bly_sram_1r1w`` of 96 words of 464 bits (a macro). A word
holds the eight pairs of one coefficient group of 16 positions, and every pair holds the whole
steps of both positions and, for every end state, the start state and the two candidate indices.
The seven upper pairs of a group wait in a staging register of their slot until pair ``8g``
completes the word. Every slot has three banks of 16 words, used in turn, so a slot writes one bank
while the others are traced back. A bank is busy from the first pair of its TU until its traceback
ends, about 36 cycles for a 4x4 TU, and ``trellis_stage_ready`` of a slot is low while the bank it
would write next is busy. With two banks a slot could start a 4x4 TU only every 32 cycles or so,
and with three it starts one every 16.

After the last pair the engine picks the end state of lowest metric, ties to the lower state. The
traceback of a slot reads one group in the cycles of that slot's turn, from group 0 up, so the
tracebacks of both slots share the read port. The eight links of a group are walked in one cycle,
because each link is a four-way select of a 2-bit state. A TU that finishes while the previous TU
of its slot is still traced back waits in its bank, and the banks are traced in the order they
were filled. A group leaves with the level magnitudes of its
16 positions and the state of each, whose bit 1 is the Q1 flag that ``bly_dequant`` takes and
which the residual rate needs.

With two positions per step a 16x16 TU spends 256 cycles in the forward pass and 32 in the
traceback, which overlaps the next TU of its slot. The turn alternates every cycle and is set to slot 0 in the cycle after
``stage_trellis_align``, so a caller with a constant schedule aligns it once per slot, between
TUs. The unit test measures:

.. list-table::
   :header-rows: 1

   * - TU
     - two positions per step, cycles between TU starts of a slot back to back
     - cycles from the last step to the last group, at most
     - four positions per step, cycles between TU starts
     - cycles from the last step to the last group, at most
   * - 4x4
     - 16
     - 37
     - 12
     - 47
   * - 8x8
     - 64
     - 27
     - 32
     - 29
   * - 16x16
     - 256
     - 51
     - 128
     - 53

The largest drain of a 4x4 TU comes from waiting behind the traceback of a 16x16 TU that started
before it on the same slot. Without such a wait a 4x4 TU drains in 23 cycles. With four positions per step a 4x4 TU takes 8 cycles, and the three banks limit a slot to a
4x4 TU every 12 cycles.

A slot that follows a 16x16 TU with three short TUs waits for the 16x16 bank, so the fourth TU
starts about 50 cycles after the third.

Synthesis
'''''''''

We synthesized ``bly_trellis_engine`` alone with two positions per step through ``syn/synth.tcl``
and timed it with ``syn/sta.tcl`` at the slow corner.

.. list-table::
   :header-rows: 1

   * - measure
     - result
   * - cells
     - 98,809, of which 8,698 flops and 8 register-file macros of 128 x 64 bits
   * - area
     - 14,616 um2
   * - worst slack, every path
     - -0.128 ns, from the rate set input through the remainder-unit select into its multiply
   * - worst slack, register to register
     - +0.339 ns, the same multiply, then +0.349 ns on the metric add

The failing path started at an input port with the SDC's input delay of 30% of the period. The
remainder unit is now selected one stage ahead of the multiply, and this change has not been
synthesized again. The four-position engine has not been synthesized.

Ports
'''''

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

``bly_trellis_quad_step`` has the same ports with four positions in ``stage_step_magnitude`` and
``stage_step_class`` (index 3 is ``4q + 3``) and a ``bly_trellis_quad_decision_t`` decision.

``bly_trellis_engine`` adds ``rst_warn`` for its RAM wrapper and the turn. Its magnitude and class
inputs carry ``STEP_POSITIONS`` positions:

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
   * - ``stage_trellis_align``
     - in
     - logic
     - sets the turn of the next cycle to slot 0, never in a cycle with a pair, and only while no
       TU is in the engine
   * - ``trellis_stage_turn``
     - out
     - logic
     - the slot whose pair may be presented in this cycle, alternating, 0 after reset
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
""""""""""""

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
     - pass, latency 11, 14 and 26 cycles forward, 8, 11 and 23 inverse and 19, 28 and 64 through
       both at 4x4, 8x8 and 16x16
   * - ``unit-quant``
     - 1,728 beats over every QP of every bit depth and size, scalar and dependent with random Q1
       flags, extreme levels and coefficients
     - pass
   * - ``unit-trellis``
     - ``bly_trellis_engine`` and ``bly_trellis_rates`` against the C model's trellis
       (``bly_model_trellis``) with a random snapshot per group unless stated: all-zero TUs at
       every bit depth, one full-scale coefficient at the lowest and highest QP, the last position
       at every scan position of luma 4x4, 8x8 and 16x16 and chroma 8x8, 12-bit full-scale
       coefficients, 12-bit full-scale residuals (constant, checkerboard, row and column stripes
       and random signs) through the model's forward transform of every MTS pair at every QP, the
       initial context states of a slice start at every QP of every bit depth, every QP of every
       bit depth with 20% pair gaps, 100 groups whose contexts all cost the same (so ties are
       common), six resets in traffic each followed by a clean group, and 700 random groups. The
       engine is built with each step, and each build runs three seeds of about 12,350 TUs,
       with levels and states checked at every position and the checkers of the engine and the
       step bound.
     - pass
   * - ``unit-pred``
     - 1,500 blocks of every mode, MIP included, every size and bit depth, with random, edge and
       empty availability, at 16 and 64 lanes and with 30% request gaps, the MIP table loaded
       through ``bly_mip_table`` from a random table; 400 DC blocks with 40% request gaps. A
       ``bly_mip_table`` loaded with stray words and then every word in random order with random
       wait cycles, a reset warning after one write in 16 and a core reset, every row read back
       against a plain array after the load, the reset and a rewrite of one word in ten. Six
       passes of ``bly_search_mip`` at 8, 10 and 12 bits with random tables, saturated weights
       and full-scale boundaries against ``gen_search_mip.py``, written from the Decoding process
     - pass, latency 7 to 16 cycles. The search lane gives every one of 9,984 reduced samples
       exactly once a pass, in 368 output cycles from 80 table reads

Known limits:

- Every TU starts the trellis in state 0, as the Encoder algorithm defines, so no other start
  state is tested. Chroma is tested at 8x8 only, the one chroma TU size of a 4:2:0 CTU.
- ``bly_mip`` reads 64 weights per cycle, so a 16x16 MIP block occupies the table for 8 cycles.
  It serves decide and reconstruct. Search has its own lane, ``bly_search_mip``.
- The transforms are built for 16 lanes only.
