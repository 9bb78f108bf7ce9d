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
   * - ``bly_search_mip``
     - reduced blocks of every MIP matrix for the 21 blocks of a CTU, 128 multipliers
     - one pass of 368 cycles after the 21 boundaries
     - reduced samples 5 cycles after each cycle of the pass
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


MIP table copies
^^^^^^^^^^^^^^^^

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
     - at most 16 + 64

Reconstruct has two readers on one port. The 4x4 loop and the luma TU engine never work in the same
quadrant window, so their reads never meet, and the copy's checker asserts one reader per cycle.
Chroma never reads the table, because the Bitstream specification resolves DM of a MIP CU to a
regular mode.

Search MIP lane
"""""""""""""""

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
""""""""""""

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

Each transform and the MIP table copy were synthesized alone with the flow of ``make synth`` (``syn/synth.tcl`` with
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
   * - ``bly_mip_table``
     - 1,323, two of them macros
     - 5,627 um2, 5,586 um2 in the macros
     - +1.14 ns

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

- ``bly_mip`` reads 64 weights per cycle, so a 16x16 MIP block occupies the table for 8 cycles.
  It serves decide and reconstruct. Search has its own lane, ``bly_search_mip``.
- The transforms are built for 16 lanes only.
- The slack figures above come from netlists without buffering. They do not show whether the
  logic of every stage fits 2.083 ns, which needs a run with fanout repair (``make pnr``) or
  duplicated enable flops in the RTL.
