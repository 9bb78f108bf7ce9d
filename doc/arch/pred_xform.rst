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

Both transforms are built from two passes with a fixed kernel table. The table holds every entry of
the three kernels at the three sizes and is computed from the magnitudes at elaboration, so the
multipliers see constant coefficients selected by kernel, size and position.

- ``bly_xform_rows`` transforms along the lanes of each beat. Its 256 multipliers cover one 16-point
  row, two 8-point rows or four 4-point rows. The 16 products of an output lane are added in four
  registered levels, then rounded and clipped, seven stages in all.
- ``bly_xform_cols`` transforms across beats. For every beat it multiplies each lane by the kernel
  entries of all 16 output rows, adds the lanes of one column within the beat (two lanes at 8x8,
  four at 4x4) and accumulates into a 16 x 16 array. On the last beat the sums move to a hold
  array, and a readout rounds, shifts and clips one beat a cycle while the next TU accumulates.

The forward transform runs rows then columns, the inverse columns then rows, so both take and
deliver TU rows in the order the coefficient buffer stores them. No add wider than 24 bits shares
a stage with a multiply or another add.

The hold array is the only hazard. A TU may start once the readout of the previous TU ends no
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
       the 16-point DST-VII; 450 forward and 810 inverse TUs over every size, MTS pair and bit
       depth, with random and full-scale blocks, back to back and with 30% input gaps; 450 TUs
       through the forward transform straight into the inverse transform
     - pass, latency 13 cycles
   * - ``unit-quant``
     - 1,728 beats over every QP of every bit depth and size, scalar and dependent with random Q1
       flags, extreme levels and coefficients
     - pass
   * - ``unit-pred``
     - 1,500 blocks of every mode, MIP included, every size and bit depth, with random, edge and
       empty availability, at 16 and 64 lanes and with 30% request gaps, the MIP table loaded
       through ``bly_mip_table`` from a random table; 400 DC blocks with 40% request gaps
     - pass, latency 7 to 16 cycles

Known limits:

- ``bly_mip`` reads 64 weights per cycle, so a 16x16 MIP block occupies the table for 8 cycles.
  The search stage's plan of 48 weights per cycle is not supported.
- The transforms are built for 16 lanes only.
- The latencies above add up to 41 cycles from prediction to reconstruction for one 4x4
  block, which exceeds the 20-cycle 4x4 loop of the reconstruct stage. Reconstruct needs a
  shorter path for 4x4 blocks, which these modules do not offer yet.
- No synthesis or timing run has been made on these modules.
