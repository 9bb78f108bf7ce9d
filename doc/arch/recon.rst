Reconstruct stage
^^^^^^^^^^^^^^^^^

Reconstruct (``bly_recon_stage``) is the only stage in the CTU-to-CTU dependency loop. It repeats
the decisions of decide on reconstructed references: it predicts each TU from the samples already
reconstructed, transforms and quantizes the residual, writes the levels to the coefficient buffer,
then dequantizes, inverse transforms and adds the prediction back. The result is what a decoder
rebuilds, so every sample it produces must match the Decoding process bit for bit.

The stage has three lanes that start together and never wait on each other:

- the luma lane walks the CU tree of the decision in z-order,
- the chroma lane codes the Cb and Cr 8x8 TUs,
- the fallback lane builds the DC offsets and the flat reconstruction of the fallback coding.

At count 432 the commit chooses one of the two reconstructions. The right column of the chosen one
becomes the left column of the next CTU, and its bottom row goes to the line store. The stage holds
no array of the reconstructed CTU, so nothing else of it remains.

Inputs at slot start
""""""""""""""""""""

Everything the stage needs is stable from count 0 except the row above:

- the decision (``decide_recon_decision``) from the decision buffer,
- the original samples of the CTU buffer entry named by the token, in the stage's own copy,
- the committed right column of the previous CTU, held in the stage,
- the frame context named by the token and the QP in the token,
- the context snapshot ``S(k - 1)`` with which decide priced the CTU, held in the stage since
  decide's slot start (see Snapshot and rate tables).

The line store delivers the row above (``nbr_recon_above``) from count ``NBR_READY_COUNT`` (24), so
no prediction starts before count 24. The fallback lane reads the 24 rows of the entry at counts 0
to 23 and sums its six 8x8 blocks from them.

Storage
"""""""

The stage instances its own copy of the CTU buffer (``bly_ctu_copy``, four entries in the plane
map). Fetch writes it one row per cycle on ``fetch_recon_row``, and it wrote the entry named by the
token in the slot three slots before reconstruct receives it. The copy has one read port, which returns
one row, 4x4 block or 8x8 beat ``PLANE_READ_LATENCY`` (2) cycles after the request. Four readers
share it:

.. list-table::
   :header-rows: 1

   * - priority
     - reader
     - shape
     - counts of its requests
   * - 1
     - 4x4 loop
     - the block, at its issue
     - 24 + 20 b
   * - 2
     - fallback lane
     - rows 0 to 23
     - 0 to 23
   * - 3
     - chroma lane
     - 8x8 beats of Cb at 32 to 35 (36 to 39 with ``dq_en`` set), of Cr at 92 to 95
     - issue + 8 to issue + 11
   * - 4
     - luma TU engine
     - rows of a 16x16 TU, 8x8 beats
     - issue + 8 onwards, one per beat, in every mode (issue counts of the trellis section with
       ``dq_en`` set)

The TU engines request beat ``b`` at issue + 8 + ``b``, the cycle in which the predictor delivers
it for every mode but MIP, and hold the prediction for two cycles until the original arrives. A MIP
block comes later (see MIP table), but its original beats are still requested at these counts. The
luma TU engine writes them into its original park as they return and reads each one back with its
prediction. Requesting them with the prediction instead would put the reads of an 8x8 MIP TU in
quadrant 0 with ``dq_en`` set at counts 35 to 38, on top of the Cb reads at 36 to 39. The luma TU engine is issued four cycles into its window
(``ENGINE_ISSUE_DELAY``) so that its 16 beats follow the four beats of the Cb TU issued at count
24. With these counts no two readers ever ask in the same cycle. The port still selects by the
priority above, and the checker fails a run if two requests meet, because the losing reader's beat
would be late.

The reconstruction itself is kept in boundary registers only:

.. list-table::
   :header-rows: 1

   * - register
     - contents
     - written
     - read
   * - luma bottom row (16)
     - bottom row of the last block rebuilt in each column
     - every rebuilt beat that holds a TU's last row
     - above runs of blocks with ``y0 > 0``, the line store at the commit
   * - luma right column (16)
     - right column of the last block rebuilt in each row
     - every rebuilt beat that holds a TU's right column
     - left runs of blocks with ``x0 > 0``, the next CTU's left column at the commit
   * - luma corners (3x3)
     - sample ``(4 i + 3, 4 j + 3)`` for ``i`` and ``j`` of 0 to 2
     - every rebuilt beat that holds one
     - above-left corner of blocks with ``x0 > 0`` and ``y0 > 0``
   * - Cb and Cr bottom rows and right columns (8 each)
     - bottom row and right column of the chroma TU
     - the chroma lane's rebuilt beats
     - the commit only
   * - committed left column (16 + 8 + 8)
     - right column of the previous committed CTU
     - the commit
     - left runs and corners of blocks with ``x0 = 0``, fallback DC

In z-order the row above a block inside the CTU is the bottom row of the last block rebuilt in the
same columns, and the column to its left is the right column of the last block rebuilt in the same
rows. The above-left corner of an inner block is overwritten in both registers before that block is
predicted (block (4, 4) finds (3, 7) and (7, 3) in them instead of (3, 3)), which is why the corners
are kept apart. Blocks in the CTU's top row take their above run and corner from
``nbr_recon_above`` directly, never from a copy loaded at slot start, because the line store is
stable only from count 24.

Each lane parks its own prediction while the residual is transformed: the luma TU engine in 16 beats
and the chroma TU engine in 4 beats (``bly_sram_1r1w``, 192 bits a word, built as flops), and the
4x4 loop in one block register. The luma TU engine also has the original park of 16 beats of the
same shape, addressed by beat. Beat ``b`` of a MIP TU is written at issue + 10 + ``b`` and read at
issue + 9 + ``d`` + ``b``, where ``d`` is the MIP delay of 3 or 9 cycles, so every beat is written
at least two cycles before its read. The chroma engine has no original park.

MIP table
"""""""""

The stage holds its own copy of the MIP table (``bly_mip_table``, 80 rows of 64 weights, described
in Prediction and transform units, section MIP table copies). Its port returns one row in the
cycle after the address, which is exactly what ``bly_mip`` reads per cycle, so the predictor of the
luma TU engine drives the port without a buffer. An 8x8 MIP TU reads two consecutive rows from row
16 and a 16x16 TU eight from row 32, starting in the predictor's gather cycle, issue + 3.

.. list-table::
   :header-rows: 1

   * - TU
     - table rows
     - reads at
     - MIP delay ``d``
   * - 8x8 luma
     - ``16 + 2 m``, ``17 + 2 m``
     - issue + 3, issue + 4
     - 3
   * - 16x16 luma
     - ``32 + 8 m`` to ``39 + 8 m``
     - issue + 3 to issue + 10
     - 9

A MIP block leaves the predictor one cycle per table row plus one later than a block of any other
mode. The residual, the level beats and the rebuilt beats of the TU move by the same ``d``, and the
TU still closes inside its window (see First release and Trellis in the TU engine). The copy reads
do not move. A TU of any other mode takes its original beat straight from the copy, two cycles
after the request, and the residual selects between the copy and the original park by the mode of
the TU. A read of the park in the cycle of its write would return the old word, which is why the
other modes never pass through it.

The table's read data is not registered again before ``bly_mip`` multiplies it, as in decide's
predictor. This path (macro access and an 8 by 13-bit product) has not been timed. A register on
it would make ``d`` 4 at 8x8 and leave the 8x8 MIP TU with ``dq_en`` set no spare cycle in its
window.

The 4x4 loop is the table's second reader and shares the port, with priority. The engine's reads
of an 8x8 TU end at most 8 cycles into its quadrant window, and the loop reads 17 cycles into a
window at the earliest (see 4x4 loop). A 16x16 TU reads up to count 42, but its CTU has no 4x4
CU, so the two never read in the same cycle. A CTU reads at most 16 rows, one per 4x4 CU, two per 8x8 CU and eight for
a 16x16 CU. The chroma lane never reads the table, because DM of a MIP CU resolves to
planar. Software may write the table only while the encoder is disabled, and the registers refuse
any other write, so a read never meets a write.

Snapshot and rate tables
""""""""""""""""""""""""

Decide prices CTU ``k`` with the context states ``S(k - 1)`` that it takes from the context store at
count 0 of its slot (``ec_decide_ctx_states``, which gives the initial states when the token has
``first_col``). Reconstruct runs CTU ``k`` in the next slot, and at its count 0 decide already takes
``S(k)`` for CTU ``k + 1``. The stage therefore takes the snapshot itself, from the same net and in
the same cycle as decide, and holds it for one slot. It never goes through decide's ports.

- At ``seq_decide_slot.start`` the stage registers ``ec_recon_ctx_states`` (``bly_ctx_states_t``,
  896 flops, of which the 117 context states are read). The top level connects this port to the net
  that feeds decide.
- At ``seq_recon_slot.start`` the held snapshot, the lambda of the token's QP and the bit depth of
  its frame context start the stage's own ``bly_trellis_rates``. The builder registers its inputs
  at the start pulse, so the held register can take the next snapshot in the same cycle.
- The set is valid 20 cycles after the start pulse (Prediction and transform units, section Rate
  tables), so by count 20, and stays valid until the next start. The first reader is the loop's
  cycle 8 of block 0, at count 32.

A token leaves decide at count 447 and enters reconstruct in the next cycle, so decide's slot start
for CTU ``k`` comes exactly one slot before reconstruct's. Decide holds the token in between and
cannot start again, so the held snapshot is always the one of the CTU that reconstruct receives.
Rows do not start on a 448-cycle grid, so the first CTU of a row can start decide in the middle of
a reconstruct slot. The builder has taken its inputs at reconstruct's start by then, so the
overwrite is harmless. A slot in which decide has no token has no start pulse and leaves the
register as it is. The register has no reset. After a core reset the tokens restart at fetch, so
reconstruct receives no token before decide has taken a new snapshot.

``bly_recon_rates`` holds the register and the builder. The set (``bly_trellis_rate_set_t``) stays
in the builder's flops, because both readers take a whole table at once: the loop reads
the 4x4 luma table, and the TU trellis reads the 8x8 luma, 16x16 luma or chroma table named by its
TU for all 16 positions of a group. The builder also runs with ``dq_en`` clear, and nothing reads
it then.

Schedule
""""""""

Every TU is issued at a fixed count that depends only on the partition. A TU must have its levels
and its reconstruction written by the end of its window, which the checker asserts. The counts hold
for DC prediction, DCT-II and either quantizer in every lane, and in the 4x4 loop for every luma
mode and MTS pair.

.. list-table::
   :header-rows: 1

   * - count
     - luma lane
     - chroma lane
     - fallback lane and commit
   * - 0 to 26
     - idle
     - idle
     - rows of the entry read and summed per block
   * - 20
     - rate tables valid
     -
     -
   * - 24
     - first 4x4 block issued, first 8x8 TU issued with ``dq_en`` set
     - Cb TU issued with ``dq_en`` clear
     - DC predictions from the row above and the left column
   * - 28
     - first 16x16 or 8x8 TU issued with ``dq_en`` clear
     - Cb TU issued with ``dq_en`` set
     -
   * - 32
     - 16x16 TU issued with ``dq_en`` set
     -
     -
   * - 32
     -
     -
     - fallback offsets to the binarizer
   * - 84
     -
     - Cr TU issued, Cb final with ``dq_en`` clear
     -
   * - 104
     -
     - Cb final with ``dq_en`` set
     -
   * - 144
     -
     - Cr final and chroma lane done with ``dq_en`` clear
     -
   * - 164
     -
     - Cr final at 160 and chroma lane done with ``dq_en`` set
     -
   * - 344
     - last TU final, luma lane done
     -
     -
   * - 432
     -
     -
     - commit decision from the entropy front end
   * - 433
     -
     -
     - left column kept, bottom row to the line store

Luma lane
"""""""""

The luma lane owns a 320-cycle window from count 24 to 344, cut into four quadrant windows of 80
cycles in z-order. The decision fixes how each window is used:

.. list-table::
   :header-rows: 1

   * - partition
     - TUs issued at
     - window per TU
   * - one 16x16 CU
     - 28
     - 316 cycles
   * - 8x8 CU in quadrant ``q``
     - 28 + 80 q
     - 76 cycles
   * - 4x4 CU ``j`` of quadrant ``q``
     - 24 + 80 q + 20 j
     - 20 cycles

The 4x4 loop is the tight case. Each block predicts from the reconstruction of the blocks before it,
so the whole chain from reference gathering to the written reconstruction has to close before the
next window opens. The lane therefore sends 4x4 CUs to a dedicated loop (``bly_recon_loop4``) and
only 8x8 and 16x16 TUs to the TU engine. The loop is described in its own section below.

The lane takes the TU of each window from the decision record and registers it in the cycle
before the window opens. The decision record therefore drives only these registers, and the
reference selection of the loop and the engine starts from them.

The 8x8 and 16x16 paths stream 16 samples per cycle through the TU engine. Their timing with the
trellis is given in its own section below.

In the TU engine a TU moves through the predictor, the transforms and the quantizer in beats of 16
samples in raster order. A beat holds two rows of an 8x8 TU or one row of a 16x16 TU. The prediction
waits in the engine's park and is read back beat by beat as the inverse transform returns the
residual. Each rebuilt beat updates the boundary registers.

4x4 loop
""""""""

The loop takes one 4x4 block from its issue to its rebuilt samples in exactly 20 cycles, the whole
window, so only one block is ever in flight. All 16 samples move together, and every 1-D pass of
the transforms works on the four rows or the four columns at once. Its TU record and the values
derived from the mode, the MTS pair, the QP and the bit depth are held once, from the issue to the
write of the reconstruction. The schedule is the same for every luma mode (DC, planar, the 33
angles and the 16 MIP matrices, transposed or not), every MTS pair and either quantizer, so the
checker has one count.

With dependent quantization enabled the levels come from a trellis of the loop's own
(``bly_recon_trellis4``), described below. With it disabled the scalar quantizer and dequantizer
finish by cycle 11 and their result waits until cycle 15.

The loop instances these units:

.. list-table::
   :header-rows: 1

   * - unit
     - instance
     - cycles
   * - ``bly_recon_prep4``
     - ``u_prep``
     - ``-3`` to ``-1``, the last three of the window before
   * - ``bly_recon_pred4``
     - ``u_pred``
     - 0 to 2
   * - ``bly_recon_frow4``
     - ``u_forward_rows``
     - 3
   * - ``bly_recon_xform4``, forward
     - ``u_forward_columns``
     - 4 and 5
   * - ``bly_recon_trellis4``
     - ``u_trellis``
     - 6 to 14, with ``dq_en`` set
   * - ``bly_recon_xform4``, inverse
     - ``u_inverse_columns``
     - 15 and 16
   * - ``bly_recon_xform4``, inverse
     - ``u_inverse_rows``
     - 17 and 18

The scalar quantizer, the scalar dequantizer, the residual of cycle 2 and the reconstruction of
cycle 19 are written in the loop itself. The predictor takes the prepared values straight from the
output flops of ``bly_recon_prep4``, which hold them from the issue until the next preparation
writes them at the end of cycle 19, and the residual takes the predictor's cycle 2 output.

Preparation
'''''''''''

Nothing in the mode of a block depends on the reconstruction, so the loop decodes it in the last
three cycles of the window before, at counts ``21 + 20 b`` to ``23 + 20 b`` for the 4x4 block of
z-order index ``b``. These cycles are taken whether or not a 4x4 block runs in that window, and
block 0 of the CTU is prepared at counts 21 to 23, when the decision record is already stable. The
lane presents the record of the following 4x4 CU on ``luma_loop_following`` at count ``21 + 20 b``.

.. list-table::
   :header-rows: 1

   * - count
     - work
   * - ``21 + 20 b``
     - following record registered, MIP table row requested for a MIP mode, angle ``A`` and
       inverse angle ``B`` of an angular mode looked up
   * - ``22 + 20 b``
     - table row registered, ``t = (y + 1) A`` of the four lines, projections ``(i B + 128) >> 8``
       for ``i = -1`` to ``-4``
   * - ``23 + 20 b``
     - MIP weights folded, operand indices of the 16 samples, prepared values registered
   * - ``24 + 20 b``
     - issue, the prepared values become part of the block record

The operand indices point into the line of 17 references that cycle 0 builds, which holds
``p(-1, 7)`` up to ``p(-1, 0)`` at 0 to 7, the corner at 8 and ``p(0, -1)`` to ``p(7, -1)`` at 9
to 16. For a vertical mode ``ref[i]`` is entry ``8 + i`` for ``i >= 0`` and, on the extension, entry
``7 - j`` with ``j = -1 + ((i B + 128) >> 8)``. A horizontal mode mirrors this. Every sample takes
``ref[r]`` and ``ref[r + 1]`` and the fraction ``f`` of its line, and each of the two indices goes
through this rule on its own. Two neighbours on the extension can therefore be two entries apart
(at ``A = -26`` sample (0, 3) reads entries 4 and 6). At 4x4 the extension reaches ``i = -4`` and
the main reference ``i = 8``. Where ``ref[r]`` is ``ref[8]`` (``A = 32``) the weight ``f`` is 0, and
the second index is set to the first, so no index leaves the line.

The MIP weights are folded so that the product needs the averaged boundary ``u`` only. With the
table bytes ``w[o][i]`` of the block's matrix,

- ``W[o][0] = 64 + w[o][0] - w[o][1] - w[o][2] - w[o][3]``, 11 bits signed,
- ``W[o][i] = w[o][i]`` for ``i = 1`` to 3,
- ``K[o] = 32 - w[o][0] 2^(bd - 1)``, 21 bits signed,

and ``red[o] = clip(0, 2^bd - 1, (K[o] + sum over i of W[o][i] u[i]) >> 6)``. This equals the MIP
formula of the Decoding process exactly, because ``u[0] + (s >> 6) = (64 u[0] + s) >> 6`` for any
integer ``s``. The sum stays within 24 bits signed at 12 bits.

Schedule
''''''''

The table gives the work of each cycle, counted from the issue at count ``24 + 20 b``. The work of
every cycle ends in a register.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - 0
     - issue, full runs of eight from the boundary registers with one availability flag per run of
       four, substitution into the line of 17, DC sum, MIP boundary averages, edge differences of
       modes 10 and 26, read of the original block from the copy
   * - 1
     - prediction: DC value and its filter, planar sums, angular operand selection and
       interpolation with the edge filter, MIP products and their sum per output
   * - 2
     - MIP shift by 6, clip and transposed placement, prediction parked, original block arrives,
       residual
   * - 3
     - forward row pass with the horizontal kernel in one cycle, shift by ``bd - 7``
   * - 4
     - forward column pass with the vertical kernel, butterflies or constant products
   * - 5
     - forward column sums, shift by 8 and clip, giving the coefficients ``C``
   * - 6 to 14
     - trellis or scalar quantizer, as before
   * - 15
     - level beat into the row queue, inverse column pass, constant products of the vertical kernel
   * - 16
     - inverse column sums, shift by 7 and clip
   * - 17
     - inverse row pass, constant products of the horizontal kernel
   * - 18
     - inverse row sums and shift by ``20 - bd``
   * - 19
     - parked prediction plus the 16-bit residual in an 18-bit add, clipped to the bit depth and
       written
   * - 20
     - next block issued, gathering its references from the boundary registers

The level rows of the block reach the coefficient buffer on cycles 16 to 19, before the next issue,
and its TU notice follows at cycle 20. These counts are unchanged from the DC release, so the
trellis, the row queue, the TU notices and the luma done count of 344 stay as they are.

Prediction
''''''''''

The loop takes the full runs of eight on each side from the lane's gather, with the five flags of
the below-left, left, corner, above and above-right runs. Substitution follows the Decoding process
on these runs. An unavailable run takes the last sample visited before it, or the first sample of
the first available run when none precedes it, and with no run available every entry is
``2^(bd - 1)``. The flags depend only on the block position and the token, so the selects settle
while the samples pass the lane's gather.

Smoothing never applies, because the Decoding process smooths only blocks of 8 and 16. Every mode
of the loop therefore works on the substituted line directly.

- DC is predicted as before, from the near runs.
- Planar weights every sample with constants of its position from 0 to 4, so each output is a sum
  of eight shifted terms and the rounding, reduced in one carry-save tree.
- An angular sample is ``((32 - f) a + f b + 16) >> 5`` with ``a`` and ``b`` taken from the line by
  the prepared indices. ``f`` is 5 bits, so each product has three partial products after Booth
  recoding, and one tree adds both. ``f = 0`` gives ``a`` without a special case. Modes 10 and 26
  replace their first line with ``p + ((q - p(-1, -1)) >> 1)``, clipped, from the difference that
  cycle 0 forms.
- MIP averages the pairs of the near runs in cycle 0 and orders them by the transpose flag. Cycle 1
  forms the 64 products ``W[o][i] u[i]`` and adds each output's four products and ``K[o]`` in one
  carry-save tree and one carry add. Cycle 2 shifts, clips by comparing the sum with its bounds and
  places the reduced block at ``(x, y)`` or ``(y, x)``, so its only carry add is the residual's. At
  4x4 there is no upsampling.

The prediction is parked in one block register at the end of cycle 2. The residual is formed in
the same cycle and registered, so the row butterflies of the prediction are no longer taken off
those of the original.

Transforms
''''''''''

The horizontal and vertical kernels come from the TU's MTS pair as in the Decoding process. The
4-point DST-VII uses the magnitudes 29, 55, 74 and 84, and the 4-point DCT-VIII equals DST-VII with
the inputs reversed and the sign of every odd output inverted. Both kernels therefore share one set
of constant products per input, and DCT-VIII takes its signs in the sums, never by negating a
result, because the rounding shift does not commute with a negation.

- The forward row pass runs in cycle 3 alone. Each output of each kernel is reduced from its
  shifted terms in its own carry-save tree of at most 13 terms (12 shifted inputs and the
  rounding). A multiplexer on the kernel picks one carry-save pair, and one carry add and the shift
  follow. The clip is left out, because the Decoding process shows that the row
  pass of a valid residual never leaves 16 bits. The checker asserts this.
- The forward column pass and both inverse passes keep two cycles. The first forms the butterflies
  of DCT-II or the pre-adds of the other two kernels, which differ between the directions as the
  table below gives. The second forms each output as a signed sum of the products by 83 and 36, or
  by 29, 55, 74 and 84, and the rounding, then shifts and clips.

.. list-table::
   :header-rows: 1

   * - pass
     - kernel
     - first cycle
     - passed through
   * - forward
     - DCT-II
     - ``x0 + x3``, ``x1 + x2``, ``x0 - x3``, ``x1 - x2``
     -
   * - forward
     - DST-VII
     - ``x0 + x3``, ``x1 + x3``, ``x0 - x1``, ``x0 + x1 - x3``
     - ``x2``
   * - forward
     - DCT-VIII
     - ``x0 + x3``, ``x0 + x2``, ``x3 - x2``, ``x0 - x2 - x3``
     - ``x1``
   * - inverse
     - DCT-II
     - ``x0 + x2``, ``x0 - x2``
     - ``x1``, ``x3``
   * - inverse
     - DST-VII
     - ``x0 + x2``, ``x2 + x3``, ``x0 - x3``, ``x0 - x2 + x3``
     - ``x1``
   * - inverse
     - DCT-VIII
     - ``x0 + x2``, ``x2 - x3``, ``x0 + x3``, ``x0 - x2 - x3``
     - ``x1``

Every constant product is a shift-add at the operand's own width. No add in the transforms is
wider than 25 bits. The inverse row pass has no clip, as the Decoding process defines it. Its
output still fits 16 bits, because the magnitudes of no kernel column add up to more than 247, and
247 x 32768 is shifted right by at least 8. At 12 bits the residual can therefore reach about
+-31,615, far outside the sample range. Cycle 19 adds it to the parked prediction in 18 bits and
clips the sum to the bit depth, which gives ``clip(0, 2^bd - 1, pred + r)`` for every residual. A
narrower add would wrap (a flat prediction of 3072 and ``r = 5643`` give 4095, and a 14-bit sum 0).
The TU engine saturates its residual to 13 bits first, which changes no reconstructed sample.

The scalar dequantizer skips the wide rounding add. When ``QP' div 6`` is at least the shift
``bd - 7``, the rounding offset cannot carry into the result, and the scaled level is shifted left
by the difference. Otherwise both are shifted right by the difference after a rounding add of 24
bits. Both give exactly the value of the Scalar dequantization formula.

Timing
''''''

We estimate each cycle at the ASAP7 slow corner with the team's figures (a 32-bit add 1.1 ns, a
16x16 multiply 1.5 ns). Adders are scaled with the log of their width (about 1.0 ns at 24 bits and
0.8 ns at 13), a carry-save level is taken as 0.07 ns, a 2-input multiplexer level as 0.05 ns and
clock-to-output and setup as 0.12 ns.

.. list-table::
   :header-rows: 1

   * - cycle
     - longest path
     - estimate (ns)
   * - 0
     - lane gather, substitution select, three carry-save levels and a 16-bit add of the DC sum
     - 1.8
   * - 1
     - angular operand multiplexer (17 inputs), Booth select, four carry-save levels, 19-bit add,
       edge-filter select
     - 1.9
   * - 1
     - MIP Booth select, six carry-save levels, 24-bit add
     - 1.7
   * - 2
     - MIP clip by bound compare, placement, 13-bit residual subtract
     - 1.2
   * - 3
     - kernel terms, five carry-save levels, carry-save multiplexer, 22-bit add, three-way shift
     - 1.7
   * - 4, 15, 17
     - butterflies or pre-adds of 17 bits
     - 1.0
   * - 5, 16, 18
     - shifted product terms in four or five carry-save levels with the rounding, 25-bit add, shift
       and clip
     - 1.8
   * - 19
     - 18-bit add, clip, lane write multiplexer
     - 1.3

The constant products are therefore not finished in the first cycle of a pass. The first cycle
forms the butterflies or pre-adds only, and the second takes the shifted copies of them that make
up each product straight into its carry-save tree. This moves the carry add of every product out of
the pass, which the earlier DCT-II passes of the loop did not do. Those passes measured -1.11 ns
and -0.78 ns of slack in an older, unbuffered flow and are no longer in the design. The estimates
above hold only once the loop is synthesized whole, and the measured figures of its modules stand
in the Unit test section.

Cycles 6 to 14 are those of the trellis section. Cycles 0 and 1 carry the least margin, and the
loop has no spare cycle, so a failing path must be cut inside its cycle, for example by registering
the angular operands at the end of cycle 0.

MIP table reads
'''''''''''''''

The loop reads reconstruct's copy of the MIP table (``bly_mip_table``) through its existing port.
A row holds 64 bytes, which is exactly one 4x4 matrix at table offset 0, so matrix ``m`` is row
``m`` and one read per MIP block delivers all its weights in the next cycle. The port needs no
change in shape.

The loop requests at count ``21 + 20 b`` only, for a MIP 4x4 block ``b``, which is 1, 21, 41 or 61
modulo 80. The luma TU engine reads the same port for its 8x8 and 16x16 MIP TUs, at counts that its
own section states, and none of them may be one of these while the CTU has 4x4 CUs. An 8x8 TU
reads 7 and 8 cycles into its quadrant window, or 3 and 4 with ``dq_en`` set, and the loop 17, 37,
57 and 77 cycles into a window. A 16x16 CU has no 4x4 CUs, which is why its reads at 31 to 38, or
35 to 42 with ``dq_en`` set, never meet a loop read. Note that the
windows of the two do overlap here: block ``4 (q + 1)`` is prepared at ``101 + 80 q``, inside the
window of quadrant ``q``, which may hold an 8x8 TU of the engine. The port takes the loop's request
first, and the checker fails a run in which both requesters meet, because either would otherwise
read a wrong row.

When the next window holds no 4x4 CU, ``luma_loop_following`` is not valid at ``21 + 20 b``,
nothing is read and the prepared values stay as they are. No block reads them before the next
valid preparation.

Lane signals
''''''''''''

.. list-table::
   :header-rows: 1

   * - signal
     - direction at the loop
     - meaning
   * - ``luma_loop_above``, ``luma_loop_left``
     - in
     - eight samples of each side from the lane's gather, in cycle 0
   * - ``luma_loop_corner``
     - in
     - the above-left sample, in cycle 0
   * - ``luma_loop_runs``
     - in
     - availability of the below-left, left, corner, above and above-right runs, in cycle 0
   * - ``luma_loop_following_valid``, ``luma_loop_following``
     - in
     - TU record of the 4x4 CU of the next window, at count ``21 + 20 b``
   * - ``loop_table_read``, ``loop_table_row``
     - out
     - MIP table request at count ``21 + 20 b``
   * - ``table_loop_weights``
     - in
     - the 64 bytes of the row, one cycle after the request

DC and planar never read the above-left corner. It enters the substitution, the angular modes with
``A <= 0`` and the edge filters of modes 10 and 26, so the corner registers now feed prediction
directly.

The lane derives the run flags from the availability it computes for the TU engine, one flag per
run of four (``next_avail``). Above the CTU they follow ``above_available`` of the token, so a
slice that may not predict from the row above substitutes every above run, and in the last CTU
column the above-right run past the CTU is unavailable. At ``x0 = 0`` the left runs follow
``left_available``, and below the CTU no run is available. The corner flag follows the same
sides:

- block 0 takes the line store's word ``c - 1`` only when the token has both ``above_available``
  and ``left_available``,
- the other blocks of the top row follow ``above_available``, and those of the left column
  ``left_available``,
- an inner block always has its corner.

At the left picture edge block 0 therefore substitutes its corner even with the row above enabled.
The left runs are unavailable too, so the corner and both left runs take ``p(0, -1)``, the first
sample of the above run. The following record is formed in the lane from the decision
record, at count 21 for block 0 and at tick 17 of block ``b - 1`` for block ``b``. It is valid only
when the quadrant of that block is split into 4x4 CUs.

Trellis of the 4x4 loop
"""""""""""""""""""""""

A trellis that steps two positions per cycle needs 8 cycles for the 16 positions of a 4x4 TU, and
its branch costs need at least 4 cycles more, which leaves no room in the 20-cycle window. In the
loop, however, every coefficient of the TU is known at once and no other TU shares the trellis.

Every branch cost of the Encoder algorithm (section Trellis) depends on the position, the state
group and the level only. Its rate terms take the neighbour template as zero, it charges nothing
for the cbf, the last position or the group flags, and the search starts in state 0 at scan index
15. The search is then a min-plus product of one 4x4 cost matrix per position, which we evaluate
as a tree of depth four instead of a chain of sixteen steps. It chooses the same path as the search
of the Encoder algorithm, ties included.

The positions are taken in coding order, from scan index 15 down to 0, with the up-right diagonal
scan of the Bitstream specification. Cycles 6 to 9 compute, for every position and every state
group ({0, 1}, 2 and 3, which have the same contexts within a group), the branch cost of each
candidate level:

- ``m = (|C| x Q[q mod 6]) >> (26 + q div 6 - bd)``, with ``k0 = m >> 1`` and ``k1 = (m + 1) >> 1``.
  At 4x4 ``m`` stays below 52429, so neither the cap on whole steps nor the level cap is ever
  reached. The checker asserts this.
- The candidates of Q0 are 0, ``k0`` and ``k0 + 1`` with ``w = 2 l``, those of Q1 are 0, ``k1`` and
  ``k1 + 1`` with ``w = 2 l - 1``. Each quantizer has one even and one odd nonzero candidate. A
  candidate of value 0 (``k0`` or ``k1`` when ``m`` is below 2) is the zero level, with ``w = 0``,
  and takes no multiple.
- We write ``v(w)`` for the dequantized magnitude of a multiple, clipped to 32767. With ``k = q div
  6`` and ``r = bd - 6 - k``, the error is ``|C| - v(w) = ((|C| << r) + 2^(r - 1) - 1 - w L) >> r``
  for ``r > 0`` and ``|C| - (w << -r) L`` otherwise. Cycle 7 forms the left operand and ``w << -r``,
  so cycle 8 holds one multiply of at most 23 by 7 bits with one addend, and a shift of at most 6.
- A multiple whose ``v(w)`` would pass 32767 takes ``v = 32767``, as the clip of the Dependent
  dequantization formula gives. The flag compares ``w`` with a constant table of the first clipped
  multiple per ``q`` and bit depth.
- At 4x4 ``K`` is negative at every bit depth, so the distortion is the plain square. The branch
  cost is that square plus ``rho_T`` of the state group, position class and level kind, plus the
  remainder term for levels of 4 or more.
- The distortion uses ``v(w)`` of the positive level, as the Encoder algorithm's ``t(l)`` does. Only
  the dequantized value that goes to the inverse transform carries the sign, and a negative
  coefficient rounds with ``2^(r - 1) - 1``. That value differs from ``-v(w)`` by one when the low
  ``r`` bits of the error sum are all set, and it may reach -32768.

The rate terms are those of the 4x4 luma table (``bly_trellis_rates_t``) built from the snapshot
``S(k - 1)`` that decide used for the same CTU.

The work per cycle is as follows:

.. list-table::
   :header-rows: 1

   * - cycle
     - nodes
     - operation per entry
   * - 6
     - 16 positions
     - ``|C| x Q``, with the one's complement of a negative ``C`` multiplied and ``Q`` added as one
       more partial product, so the magnitude costs no carry chain
   * - 7
     - 16 positions
     - ``m`` selected from the product, candidates and their multiples, clip flags, ``|C|^2``
   * - 8
     - 16 positions, 4 multiples
     - error sum and shift, remainder bins times the remainder unit plus ``rho_T``
   * - 9
     - 16 positions, 3 groups, 2 parities
     - square plus rate term. For the even parity a second sum on the same square less the cost
       of level 0 gives the sign that picks between them.
   * - 10
     - 8 pairs, 16 entries each
     - the picked branch costs of both positions selected and added
   * - 11
     - a vector from state 0 over positions 15 to 12, matrices over 11 to 8, 7 to 4 and 3 to 0
     - add and four-way minimum over the middle state
   * - 12
     - a vector from state 0 over positions 15 to 8, a matrix over 7 to 0
     - add and four-way minimum
   * - 13
     - path cost of each end state
     - add and four-way minimum
   * - 14
     - the path
     - four-way minimum over the end states, levels and dequantized values selected

Within a pair the middle state is fixed by the two end states, so a pair needs no minimum. The first
pair and the first quad start in state 0 only. Every state is reachable from state 0 in two
positions, so no entry of the tree is ever empty.

An entry carries no levels. It keeps the states at its inner pair boundaries, 2 bits each. The
picked level and dequantized value of every position, state group and parity are held from cycle 10,
because only one block is in flight. In cycle 14 the states of each end state's path select its
levels while the end-state costs are compared, and the cheapest end state picks one of the four.
There is no traceback and no separate dequantizer.

The tie rule of the one-position search is to take the lower predecessor state and then the lower
level. Followed back from the end, it prefers, among paths of equal cost, the one whose states are
lower at the latest position where they differ. A node compares its candidates on the cost, then on
the states inside its right operand from the latest, then on the middle state. The levels only
break ties inside one state and parity, where the candidates are picked in cycle 9. We keep as a
tie key only what a later node can still compare:

- a pair carries none, because its middle state rises with its start state,
- a quad carries its middle state,
- the matrix over positions 7 to 0 carries its middle state and those of its two quads.

A branch cost fits 34 bits and the cost of 16 positions 38 bits. Each node of cycles 11 to 13 is an
add of two such costs and a four-way minimum, with the tie key appended below the cost so that one
subtraction decides each compare.

Trellis in the TU engine
""""""""""""""""""""""""

With ``dq_en`` set the TU engine quantizes its 8x8 and 16x16 TUs with a trellis of its own
(``bly_recon_trellis_tu``) in place of ``bly_quant``, and ``bly_dequant`` runs with
``stage_dequant_dq_en`` set and the Q1 flag of every position from the trellis. With ``dq_en``
clear the engine and every issue count work as before and the trellis is idle.

The engine of the trellis package advances one TU by two positions per two cycles, or by four with
the four-position step (design review T1). That is 32 cycles for an 8x8 TU before any latency,
which its window cannot hold. The TU trellis therefore reuses the tree of the loop, one coefficient
group of 16 positions at a time, and chains the groups:

- The forward transform's beats go into a coefficient store, a ``bly_plane_ram`` of one plane with
  16-bit words. An 8x8 beat or a 16x16 row is one write, and a 4x4 coefficient group one read.
- After the last beat the groups are read in coding order, which is the reverse of the up-right
  diagonal scan over the groups of the Bitstream specification. Group 1 is read at ``L + 1`` and
  group ``j`` from 2 on at ``L + 2j - 2``, so that every matrix is ready in the cycle of its chain
  step and only one is in flight.
- Each group passes four branch stages for its 16 positions (the loop's cycles 6 to 9 with the
  changes below) and four node stages: eight pairs, four quads, two octs and the group. Unlike the
  loop every node is a full matrix. An entry ``M(s, e)`` holds the cheapest cost over the group from
  start state ``s`` to end state ``e``, its tie key and the states at its seven inner pair
  boundaries.
- A chain carries the four path costs (42 bits) from group to group. It starts from the row ``s = 0``
  of the first group's matrix, adds the vector to the next matrix in one cycle and takes the four
  minimums in the next, with the add and select stages of the metric loop of
  ``bly_trellis_quad_step``. Each group adds a choice of 16 bits to every end state's path, the
  chosen start state and the inner states of the chosen entry.
- Every end state holds the choices of its whole path, newest group first, in a register of 16
  choices (256 bits, 1,024 for the four). A select copies the register of the chosen start state
  and shifts the new choice in, so no traceback is needed. After the last group the cheapest end
  state picks its register, and entry ``g`` of it then belongs to the group of scan index ``g`` at
  both sizes.
- The branch stages' picks of every position wait in a pick store, a ``bly_plane_ram`` of one plane
  with 21-bit words: the whole steps ``m`` (17 bits), the pick between level 0 and the even
  candidate of each state group (3 bits) and the sign. A group is one write, and a raster beat one
  read. Beat 0 is read in the cycle of the last select, so it returns with the chosen path. Each
  beat with the states of its positions gives the levels and Q1 flags of its 16 positions, which
  go to the level rows and to ``bly_dequant``. Lane ``l`` of beat ``b`` holds raster position ``16
  b + l`` at both sizes.

The branch and node stages of one group are a module of their own (``bly_recon_trellis_group``).
``bly_recon_trellis_tu`` holds the two stores, the group reads, the chain, the path registers and
the level beats.

The branch stages follow the loop's with ``n = log2 N`` in the shifts. The whole steps are ``m =
(|C| x Q[q mod 6]) >> (28 + q div 6 - bd - n)`` and the dequantizer's net shift is ``r = bd + n - 8
- q div 6``. Over the QP range of every bit depth ``r`` lies between -6 and 8, so ``|C|`` is shifted
left by at most 8 (a 25-bit addend with the rounding) and a multiple by at most 6. The levels are
capped at 32,767, so a multiple has at most 16 bits and cycle 8 holds one multiply of at most 22 by
7 bits with one addend, the loop's structure at one bit less than its 23 by 7. The constant table of
the first clipped multiple gets the TU size as a third index. The larger TUs change three more things
against the loop:

- ``K`` reaches 2 for a 16x16 TU at 12 bits, so the square is shifted left by ``K+`` (0 or 2, a
  wiring select).
- The whole steps are capped at 65,536, and the level cap and the duplicate rule of the Encoder
  algorithm leave at most one nonzero candidate above 32,766. An even candidate of 32,768 is
  dropped, and an odd candidate of 32,769 becomes 32,767.
- The dequantized value is not carried along the path but formed by ``bly_dequant`` from the level,
  because a 16x16 TU would need 47 kbit of held values.

The tie rules are those of the loop's tree inside a group. The chain compares tied sums by the tie
key of the group entry, then by the start state, as the four-position step does with its middle
state. The rate terms come from the table named by the TU (``TABLE_LUMA8``, ``TABLE_LUMA16`` or
``TABLE_CHROMA8``), with the position classes of the Encoder algorithm for the component.

Let ``L`` be the cycle in which the forward transform delivers the last coefficient beat of a TU of
``G`` groups (4 for 8x8, 16 for 16x16). The trellis then runs as follows:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - ``L``
     - last beat written into the coefficient store
   * - ``L + 1``, then ``L + 2j - 2`` for ``j`` from 2 to ``G``
     - read of group ``j``
   * - ``L + 3`` to ``L + 6``
     - branch stages of group 1
   * - ``L + 7`` to ``L + 10``
     - node stages of group 1, whose row ``s = 0`` is the chain's vector for ``L + 11``
   * - ``L + 8 + 2j``, ``L + 9 + 2j``
     - chain add and select of group ``j`` from 2 to ``G``, with its matrix ready at ``L + 8 + 2j``
   * - ``L + 9 + 2G``
     - pick store read of beat 0, one beat per cycle after it
   * - ``L + 10 + 2G``
     - cheapest end state and its path register
   * - ``L + 11 + 2G``
     - pick store beat returns, states of its positions and levels
   * - ``L + 12 + 2G``
     - first level beat with its Q1 flags, one beat per cycle after it
   * - ``L + 16 + 2G``
     - first dequantized beat into the inverse transform

The scalar path gives its first dequantized beat 8 cycles after the first coefficient beat, which
is ``L - B + 9`` for a TU of ``B`` beats. The trellis therefore adds ``2G + B + 7`` cycles to the
TU.

With ``dq_en`` set the luma lane issues an 8x8 TU at the start of its window, ``24 + 80 q``,
instead of four cycles into it, and the 16x16 TU at count 32. The Cb TU is issued at count 28. Its
copy reads (36 to 39) then fall between those of an 8x8 TU in quadrant 0 (32 to 35) and those of
the 16x16 TU (40 to 55), and the 4x4 loop reads only at 24 and 44 around them. A MIP TU reads at
the same counts (see Storage). With ``dq_en`` clear the counts of the Schedule section hold
unchanged.

The times run from the issue to the last rebuilt beat, both counted, and include the predictor's
7 cycles for DC. The transforms take ``10 + B`` and ``7 + B`` cycles (Predictor, transforms and
quantizer, section Latency and ready), which is one cycle less for an 8x8 TU and 23 more for a
16x16 TU than with the column pass of the first release. ``make unit-recon_dq`` measures the
figures with ``dq_en`` set on its three seeds, and puts ``L`` at 31 cycles after the issue of an
8x8 TU and 67 after that of a 16x16 TU. The figures with ``dq_en`` clear are those that ``make
unit-recon`` measured with the first release's transforms, moved by the same difference, and have
not been run on the new transforms. A MIP TU adds its delay ``d`` (3 at 8x8 and 9 at 16x16, see
MIP table) to every figure. The MIP column is derived from the DC figures, because ``make
unit-recon_modes`` measured it with the first release's transforms and has not been run on the
new ones:

.. list-table::
   :header-rows: 1

   * - TU
     - ``G``
     - ``B``
     - cycles with ``dq_en`` clear
     - cycles with ``dq_en`` set, DC
     - with MIP
     - window with ``dq_en`` set
     - last level beat after ``L``
   * - 8x8 luma
     - 4
     - 4
     - 56
     - 75
     - 78
     - 80 (``24 + 80 q`` to ``103 + 80 q``)
     - 23
   * - 16x16 luma
     - 16
     - 16
     - 116
     - 171
     - 180
     - 312 (32 to 343)
     - 59
   * - 8x8 Cb
     - 4
     - 4
     - 56
     - 75
     -
     - 28 to 104
     - 23
   * - 8x8 Cr
     - 4
     - 4
     - 56
     - 75
     -
     - 84 to 160
     - 23

An 8x8 MIP TU leaves two cycles of its 80-cycle window free, and a TU of any other mode five. Any
further cycle in the 8x8 path needs a new issue count. In quadrant 3 the MIP TU rebuilds its last
beat at count 341, inside the luma lane's end at 344.

The chroma TUs do not fit a 60-cycle window, and we keep the Cr issue at count 84 (reads of the
copy at 92 to 95). Cb and Cr do not depend on each other, so the chroma engine takes the Cr TU while
the Cb TU is still in its inverse transform. Only the prediction park and the TU record are needed
twice, and the trellis never holds both: Cb's last level beat comes at count 82 and Cr's first
coefficient beat at 112. The chroma park therefore holds two TUs (8 beats) addressed by the TU's
parity. Every unit of the engine keeps the TUs in order, so each point that needs the parity
(the park write, the park read, the level beats and the rebuilt beats) flips its own copy after
the last beat of a TU passes it, and the TU records are kept per parity. The chroma lane is done
by count 164, and a luma TU that completes before the Cr notice still finds room in the
eight-entry queue, because only seven 4x4 TUs (blocks 0 to 6) complete by count 164.

Luma TUs never overlap: the next TU predicts from the previous one's reconstruction, so the luma
lane still issues only after the engine's last rebuilt beat.

The stage still ends at count 447. The luma lane is done by 344, the 4x4 loop keeps its 20-cycle
schedule, because its rate table is ready by count 20 and it reads the table only from cycle 8 of a
block, and every reader of the copy keeps a request count of its own.

The binarizer is the one consumer whose finish moves. It codes Cb, then Cr, then the luma TUs, and
with ``dq_en`` set Cb's last level row leaves at count 82 instead of 59 and Cr's at 138 instead of
119. The 16x16 TU's last level row leaves at count 158 (``L`` at 99), or 167 (``L`` at 108) for a
MIP TU, which is earlier than the count of 232 at which the entropy coder's worst case in its own test receives a
16x16 CU. We therefore expect a CTU that waits on the chroma notices to finish about 20 cycles
later than with the scalar quantizer, near 413 against the latest 393 seen so far and the deadline
of 431. This is an estimate and has not been run. The front end checker's assertion at count 431
decides it in the top-level run with dependent quantization on.

Chroma lane
"""""""""""

In 4:2:0 each component has one 8x8 TU with DCT-II. The Cb TU is issued at count 24 and the Cr TU
at 84. With ``dq_en`` clear each must be final 60 cycles after its issue. With ``dq_en`` set the Cb
TU is issued at count 28 and final by 104, and the Cr TU is final by 160, as the TU engine section
above shows. The chroma lane has its own TU engine, the
same module as the luma lane, so the two lanes never share a transform. Both lanes instance
``bly_recon_engine``, which holds the TU engine (``bly_recon_tu``) with its records of the TUs in
flight and forms the engine's reads of the CTU copy. The park depth and the number of TUs in flight
are its parameters (one for luma, two for chroma). Each lane also instances its own queue of level
rows (``bly_recon_level_rows``), four rows deep for luma and eight for chroma. The luma lane merges
the levels and rebuilt beats of the 4x4 loop with those of its engine in front of the queue and the
boundary registers, so the two lanes share these modules but not the wiring between them. The
chroma mode comes from the decision. DM takes the luma mode of the CU that covers luma sample
(8, 8), as the Bitstream specification defines it.

In 4:0:0 the chroma lane issues nothing and announces no TU.

Levels and TU notices
"""""""""""""""""""""

Levels go to the coefficient buffer one TU row per cycle on ``recon_ec_level_row``, with lane ``u``
holding column ``x0 + u``. Each lane has a small queue that splits its level beats into rows. Luma
rows take the port whenever both lanes have one, so the 4x4 loop never waits, and chroma rows wait
in their queue. Rows of different TUs can interleave on the port.

After the last row of a TU is written, ``recon_ec_tu`` names the TU. Notices follow the coding order
of the Bitstream specification: Cb, then Cr, then the luma TUs in z-order. A luma TU that completes
before the Cr notice waits in an eight-entry queue. In the worst case six 4x4 TUs complete before
count 144, so the queue never fills.

Fallback lane
"""""""""""""

The fallback coding replaces the whole CTU by DC prediction of each component and one quantized DC
offset per 8x8 block. The lane computes, for each of the four luma 8x8 blocks and the two chroma
blocks, the mean of the original samples minus the DC prediction of its component, and quantizes
it as the Bitstream specification defines. The DC predictions use the same references as the normal
coding: the row above from the line store and the committed left column. The six offsets go to the
binarizer at count 32 on ``recon_ec_fallback``, long before any luma TU completes. In 4:0:0 the two
chroma offsets are zero.

.. list-table::
   :header-rows: 1

   * - count
     - fallback lane
   * - 0 to 23
     - one row of the entry read per count
   * - 3 to 26
     - each row's two halves summed, then added to the sums of their blocks
   * - 24
     - sums of the row above and of the left column
   * - 25
     - DC of each component
   * - 27
     - mean minus DC
   * - 28
     - offsets quantized
   * - 29
     - flat samples clipped to the bit depth
   * - 32
     - ``recon_ec_fallback_valid``

The lane computes the DC itself from the sums rather than through the predictor, because it needs
the 16x16 and both 8x8 values in one cycle.

The flat fallback reconstruction of each 8x8 block is the DC prediction plus the dequantized offset,
clipped to the bit depth. It needs no buffer of its own. Only the six sample values are kept, and
the commit reads them in place of the normal reconstruction.

Commit
""""""

At count ``COMMIT_COUNT`` (432) the entropy front end reports ``ec_recon_commit``. Its ``fallback``
bit selects the reconstruction for the rest of the pipeline:

- the right column of the chosen reconstruction is kept as the left column of the next CTU,
- its bottom row is sent to the line store at count 433 with the CTU column.

The normal reconstruction gives both from the luma and chroma boundary registers. The fallback
gives them from the six flat values.

The line store holds the bottom row for one slot before writing it, because the next CTU of the
row still has to read the old above-left sample under it. The stage itself keeps nothing past
count 433 except the left column, so a slot without a token leaves the state unchanged.

Testbench observation
"""""""""""""""""""""

The stage has no observation port. The testbench monitor ``bly_tb_recon_monitor`` follows the
rebuilt beats of both lanes, the six flat values and the commit decision through hierarchical
references, and rebuilds each committed CTU at count 433 in raster order, index ``y x 16 + x`` for
luma and ``y x 8 + x`` for chroma. Samples past the right or bottom picture edge are rebuilt like
any other, and the scoreboard compares only those inside the picture. Chroma is meaningful in 4:2:0
only.

Ports
"""""

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - meaning
   * - ``clk``
     - in
     - logic
     - 480 MHz clock
   * - ``rst_n``
     - in
     - logic
     - video core reset, asynchronous assertion
   * - ``rst_warn``
     - in
     - logic
     - the cycle before the core reset, blocks the RAM ports
   * - ``seq_recon_slot``
     - in
     - ``bly_slot_t``
     - token, start, busy and count of the reconstruct slot
   * - ``ctrl_all_frame_ctx``
     - in
     - ``bly_frame_ctx_t [2]``
     - both frame contexts, the token picks one
   * - ``fetch_recon_row_valid``, ``fetch_recon_row``
     - in
     - ``bly_ctu_row_t``
     - one row of a CTU buffer entry from fetch, for the stage's copy
   * - ``nbr_recon_above``
     - in
     - ``bly_above_t``
     - reconstructed row above, valid from count 24
   * - ``decide_recon_decision``
     - in
     - ``bly_decision_t``
     - partition and modes of the CTU
   * - ``ctrl_mip_wr_prepare``, ``ctrl_mip_wr_valid``
     - in
     - logic
     - MIP table write with one wait state, row read in the prepare cycle and merged word written
       in the valid cycle (Control, sequencer and slot scheduler, section Registers)
   * - ``ctrl_mip_wr_addr``, ``ctrl_mip_wr_data``
     - in
     - ``logic [10:0]``, ``logic [31:0]``
     - word address and data of the MIP table write, held through both cycles
   * - ``seq_decide_slot``
     - in
     - ``bly_slot_t``
     - decide's slot, whose start pulse takes the snapshot
   * - ``ec_recon_ctx_states``
     - in
     - ``bly_ctx_states_t``
     - the context store's snapshot for decide, the same net as ``ec_decide_ctx_states``
   * - ``ec_recon_commit_valid``, ``ec_recon_commit``
     - in
     - ``bly_commit_t``
     - commit decision at count 432
   * - ``recon_ec_level_valid``, ``recon_ec_level_row``
     - out
     - ``bly_level_row_t``
     - one TU row of quantized levels
   * - ``recon_ec_tu_valid``, ``recon_ec_tu``
     - out
     - ``bly_tu_desc_t``
     - every row of the TU is written
   * - ``recon_ec_fallback_valid``, ``recon_ec_fallback``
     - out
     - ``bly_fallback_t``
     - fallback offsets at count 32
   * - ``recon_nbr_bottom_valid``, ``recon_nbr_bottom_col``, ``recon_nbr_bottom``
     - out
     - ``bly_bottom_t``
     - committed bottom row at count 433

Checker
"""""""

``bly_recon_checker`` is bound to ``bly_recon_stage`` and asserts:

- a luma TU is issued only when the previous TU of the lane has written its reconstruction and its
  level rows, so every TU closes inside its window,
- the Cr TU is issued only when the Cb TU has left the trellis, and the chroma lane never holds more
  than two TUs,
- the luma lane is done by count 344 and the chroma lane by count 144 with ``dq_en`` clear or 164
  with it set, with its rows written,
- the rate tables are valid from count 24 of every slot with a token, and the TU trellis never
  holds two TUs,
- the fallback offsets are sent exactly once per slot, at count 32,
- ``ec_recon_commit_valid`` arrives exactly at count 432 of a slot with a token,
- the bottom row is valid exactly once per slot, at count 433,
- at most one reader requests the copy's read port in a cycle, and only in a slot with a token,
- no level row or TU is sent outside a slot with a token,
- no transform unit stalls and no queue overflows,
- the 4x4 loop writes each block exactly ``LOOP4_CYCLES`` (20) cycles after its issue, counting
  both, and this fits the 20-cycle window (checked at elaboration),
- the loop's level rows leave exactly in cycle 15 of a block,
- a 4x4 block is issued only at count ``24 + 20 b`` and prepared only at ``21 + 20 b``, and every
  issued block was prepared three cycles before with its own luma mode,
- the loop's MIP table request comes only with a preparation and never in the cycle of a request
  of the TU engine,
- the whole steps of every 4x4 coefficient stay below the cap of the Encoder algorithm,
- every original read of the luma TU engine comes at issue + 8 + ``b`` for beat ``b``, whatever
  the mode.

``bly_recon_tu_checker`` is bound to the TU engine and asserts that every read of the original
park finds its beat written for the same TU, and that no beat is written twice in a TU.

``bly_recon_frow4_checker`` is bound to the loop's forward row pass and asserts that no row output
leaves 16 bits, which is why the pass has no clip.

``bly_recon_trellis_tu_checker`` is bound to the TU trellis and asserts that a TU starts only when
the trellis is empty, that no group matrix arrives in the cycle of a chain select (it would have no
path costs to add to) and that the last coefficient beat of a TU is flagged on its last beat.

First release
"""""""""""""

With dependent quantization enabled the TU engine quantizes with its trellis and the 4x4 loop with
its own, both on the rate tables that the stage builds from its own snapshot, and the issue counts
of the trellis section apply. The TU engine passes the luma mode, the chroma mode and the MTS pair
to the predictor and the transforms, and its predictor reads the stage's MIP table copy. Planar,
the angular modes and the five MTS pairs therefore take no lane logic of their own in 8x8 and
16x16 TUs, and chroma takes every chroma mode. MIP adds the original park and the delay ``d`` of
the MIP table section. The first release decides DC and DCT-II only, so
the other modes reach the stage in its unit tests only.

The 4x4 loop builds every luma mode and MTS pair on the schedule of its own section. The TU
engine serves the larger TUs and takes the following cycles from its issue to its last
reconstructed beat, both counted, for DC. They are the figures that ``make unit-recon`` measured
with 13-cycle transforms, moved by the latency difference given in the trellis section. The MIP
figures add ``d``. The draws of ``make unit-recon_modes`` run MIP TUs with both quantizers but
report only the longest time over both, which is that of dependent quantization, so the scalar
MIP figures below are derived. The latencies of its units are 7 cycles for the predictor,
``10 + B`` and ``7 + B`` for the forward and inverse transforms of a TU of ``B`` beats and 4 each for the
quantizer and the dequantizer. The lane adds 6, of which 2 wait for the original beat and 1 reads
the park.

.. list-table::
   :header-rows: 1

   * - TU
     - cycles
     - window
   * - 16x16 luma
     - 116, 125 for MIP
     - 316
   * - 8x8 luma
     - 56, 59 for MIP
     - 76
   * - 8x8 chroma
     - 56
     - 60
   * - 4x4 luma, in the loop
     - 20
     - 20

Edges and availability
""""""""""""""""""""""

Each lane hands the predictor the raw references of a TU with one availability flag per four
samples. Substitution and smoothing are done by the predictor, which search and decide share, so
the three stages follow one rule. The 4x4 loop has no time for the predictor's latency and
substitutes its own references in cycle 0, by the same rule. The flags are set as follows:

- A sample inside the CTU is available when its 4x4 block precedes the TU in z-order.
- A sample of the row above the CTU is available when the token has ``above_available``. Columns of
  the next CTU are available unless the token has ``last_col``.
- A sample of the left column is available when the token has ``left_available``. Samples below the
  CTU never are.
- Samples to the right of the CTU below its first row never are.

A CTU at the left picture edge therefore ignores the held left column, and a CTU in the first row
of a slice ignores the row above when inter-row prediction is off. The fallback lane applies the
substitution of the Decoding process to its two DC sums directly: a missing side takes the first
sample of the other side, and with neither side the DC is half the sample range.

Unit test
"""""""""

``make unit-recon`` runs ``bly_recon_stage`` with its checker bound, against a Python reference
written from the Decoding process and the Bitstream specification (``dv/unit/recon``). The reference
draws rows of CTUs on fixed seeds and writes their inputs with the expected levels, TU notices,
fallback offsets and committed reconstruction. The testbench drives slots back to back and checks:

- every level row and every TU notice, in coding order,
- the fallback offsets at count 32,
- the CTU rebuilt by the testbench monitor and the bottom row at count 433,
- the left column carried from each committed CTU to the next,
- the raw references of every luma TU at its issue (corner, above and left runs and their
  availability flags) against the reference's own gather, wherever the reference marks a sample
  available. This covers the corner of every inner block, which DC prediction never uses.

The testbench writes the entry of CTU ``k`` into the stage's copy once the slot of CTU ``k - 4`` is
over, one row per cycle as fetch does.

The draws cover the three bit depths, 4:2:0 and 4:0:0, every QP of the bit depth, all partitions
including a fully split CTU at the left picture edge with no neighbours, rows with and without the
row above, committed fallbacks, gaps between rows, and a core reset in mid-slot followed by a slot
in the first cycle after the reset ends. The row above is random until count 24, so a read before
``NBR_READY_COUNT`` shows up as a mismatch.

The testbench also measures every 4x4 block from its issue to the write of its reconstruction and
fails the run if a block takes more than 20 cycles, and it reports the longest time of every TU
engine TU from its issue to its last coefficient beat and to its last rebuilt beat.

With dependent quantization enabled the reference runs the trellis of the Encoder algorithm one
position at a time, with the rate terms built from the CTU's snapshot, and dequantizes as the
Dependent dequantization section defines. Before the draws the make target checks this trellis and
dequantizer against ``bly_model_trellis`` and the model's dequantizer on TUs of every size and
component, every bit depth and the QP edges, so the reference stays independent of the RTL and
equal to the model. Every CTU carries its own snapshot (random, every context at one state for ties,
or all at 0 or 127). The testbench sends it on ``ec_recon_ctx_states`` with ``seq_decide_slot.start``
448 cycles before the CTU's slot, with noise on the net in every other cycle. The first CTU of a
row starts a random number of cycles after the previous slot ends, so decide's start falls inside a
reconstruct slot, and the CTU after the core reset took its snapshot before the reset.

The make target runs, with the checker bound and ``+verilator+rand+reset+2``:

- three seeds with 16x16 and 8x8 CUs only and three seeds with every partition, with dependent
  quantization disabled,
- three seeds of 4:0:0 rows with every CTU split into 4x4 CUs, with it enabled, which the 4x4 loop
  serves alone,
- three seeds with every partition and 4:2:0, with it enabled, which ``make unit-recon_dq`` runs on
  a build of its own.

``make unit-recon_rates`` runs ``bly_recon_rates`` against a generator linked with the C model
(``dv/unit/recon_rates``), which builds the four tables of 600 CTUs from random, equal-state and
initial snapshots at every bit depth and QP edges. The testbench drives decide's and reconstruct's
slots with gaps, noise on the snapshot net outside the start pulse and core resets in mid-slot,
checks that the tables are valid by count 20 and compares them with the model's in every cycle
from there to count 447.

.. list-table::
   :header-rows: 1

   * - run
     - CTUs
     - 4x4 blocks
     - longest 4x4 loop
     - luma TUs with checked references (inner blocks)
     - result
   * - seeds 1 to 3, 16x16 and 8x8 CUs, scalar
     - 72
     - 0
     - none
     - 250 (59)
     - pass
   * - seeds 1 to 3, every partition, scalar
     - 72
     - 760
     - 20 cycles
     - 820 (440)
     - pass
   * - seeds 1 to 3, 4:0:0 and 4x4 CUs, dependent quantization
     - 72
     - 1,113
     - 20 cycles
     - 1,116 (625)
     - pass
   * - seeds 1 to 3, every partition, 4:2:0, dependent quantization (``make unit-recon_dq``)
     - 72
     - 760
     - 20 cycles
     - 821 (440)
     - pass

The same runs measure the TU engine at 30 cycles from the issue to the last coefficient beat and 57
to the last rebuilt beat for an 8x8 TU, and 54 and 93 for a 16x16 TU. With dependent quantization
the last rebuilt beat comes at 76 cycles for an 8x8 TU and 148 for a 16x16 TU. The reference's trellis
equals the model's on 600 TUs. With the expected values of the first dependent-quantization seed
kept and every snapshot replaced by a constant one, 21 of its 24 CTUs fail, so the rate tables that
the stage builds decide the levels.

Reference for every mode
""""""""""""""""""""""""

The C model has an entry, ``bly_model_reconstruct_ctu``, that rebuilds one CTU under a given
decision record and makes no decision of its own. It takes the partition, the luma mode and MTS
pair of every CU (MIP with its matrix and transpose flag included), the chroma mode, QP', the
snapshot, the tool switches, the originals, the row above (one CTU to the left, the CTU's own
columns and one CTU to the right) and the committed left column. It returns the levels of every TU,
the reconstruction, the six fallback offsets and the fallback reconstruction. The entry places the
CTU in a picture two CTUs high, in its first column when the CTU has no left neighbour, and calls
the model's own reconstruction and fallback, so the availability of every reference at picture and
slice edges follows the model. A record with a mode or pair outside the Decoding process is refused.

``dv/unit/recon_modes/bly_recon_modes_gen.c`` draws legal records and writes them for
``bly_recon_tb``. The vector file then carries the 1,280 words of the test MIP table after the CTU
count, and a line after each CTU header with ``mip_en``, ``mts_en``, the 16 luma mode codes and
the 16 MTS pairs. With ``+modes`` the testbench reads this format and loads the table through
``ctrl_mip_wr_prepare`` and ``ctrl_mip_wr_valid``, one prepare cycle and one write cycle per word,
before the first slot. The TU notice of a luma TU carries the record's pair when MTS is enabled,
whether the TU has a nonzero level or not, and 0 otherwise. The draws are:

- bit depths 8, 10 and 12 in turn by row, 4:0:0 in one row in four, the row above in 70% of the
  rows after the first,
- MIP and MTS each enabled in three rows of four, dependent quantization in half of the rows,
- luma modes of MIP in 30% of the CUs where it is enabled (any matrix of the size, either
  transpose flag), planar, DC, the pure directions and their neighbours, and any other angle,
- any of the five chroma modes, any of the five pairs where MTS is enabled, and a committed
  fallback in 20% of the CTUs,
- partitions selected by ``--sizes``: ``split4`` (every CU 4x4), ``large`` (8x8 and 16x16 only)
  or ``all``. Unless the draw is ``large``, its first CTU is split to 4x4 everywhere at the left
  picture edge with no neighbours.

Before the draws, the generator holds the entry to the C decoder. Eight pictures of 128 x 32 or
128 x 48 (every bit depth, 4:2:0 and 4:0:0, with and without MTS, dependent quantization and the
row above) are coded by the model with random records in place of decide's decisions, and decoded.
Every CTU is then rebuilt by the entry from the decoded neighbours, with the QP' and snapshot the
model used, and must equal the decoded picture. 160 CTUs are compared this way, 39 of them
fallbacks, whose offsets must also equal the model's.

``make unit-recon`` runs three seeds of the same generator with ``--modes dc``, which draws DC luma
and DC or DM chroma, DCT-II and both quantizers, and three seeds with ``--sizes large --mip off``,
which draw every other luma and chroma mode and every MTS pair on 8x8 and 16x16 CUs. They hold the
vector format and the C reference to the stage on what it builds, and keep the TU engine's modes
from regressing. ``make unit-recon_modes`` runs three seeds of each of ``split4``, ``large`` and
``all`` with every mode, so every 4x4 CU goes through the loop with its own mode and pair. The
``split4`` and ``all`` draws start with a fully split CTU at the left picture edge with no
neighbours.

The same target then runs one directed draw (``--directed``), nine rows of four CTUs with no
fallback:

- four rows of CTUs split into 4x4 CUs in modes 10 to 26, mostly 17 to 19, at 12, 12, 10 and 8
  bits, with the row above off, on, off and on. Columns 0 and 3 sit at the picture edges, so every
  4x4 position takes its corner at the left edge, the last column and the first row.
- the CTU of case K2-1 of the design review at the start of row 1 (see Transforms). Its block 0
  is DC with pair 0 on a flat prediction of 3072, and the generator prints the model's ``r(3, 0)``
  of 5643 and its sample of 4095.
- three rows of 12-bit CTUs split into 4x4 CUs at QP' 75, with samples at 0 or 4095, every pair
  in every CTU and both quantizers,
- two rows in which quadrant 0 is an 8x8 MIP CU and quadrant 1 holds 4x4 MIP CUs, with dependent
  quantization off and on. The testbench prints every quadrant window in which both the TU engine
  and the loop read the table.

.. list-table::
   :header-rows: 1

   * - run
     - CTUs
     - 4x4 blocks
     - longest 4x4 loop
     - result
   * - decoder check of the entry, 8 pictures
     - 160
     -
     -
     - pass
   * - ``unit-recon``, seeds 1 to 3, ``--modes dc``, every partition
     - 72
     -
     -
     - pass
   * - ``unit-recon``, seeds 1 to 3, ``--sizes large --mip off``
     - 72
     - 0
     -
     - pass
   * - ``unit-recon_modes``, seeds 1 to 3, ``split4``
     - 72
     - 1,152
     - 20 cycles
     - pass
   * - ``unit-recon_modes``, seeds 1 to 3, ``large``
     - 72
     - 0
     -
     - pass
   * - ``unit-recon_modes``, seeds 1 to 3, ``all``
     - 72
     - 728
     - 20 cycles
     - pass
   * - ``unit-recon_modes``, directed draw
     - 36
     - 512
     - 20 cycles
     - pass

The same ``large`` and ``all`` draws measure the TU engine with every mode at 33 cycles from the
issue to the last coefficient beat of an 8x8 TU and 79 to its last rebuilt beat, and at 63 and
157 for a 16x16 TU, which are the MIP figures of the trellis section. No fault was planted in the
loop to show that the draws detect it.

In the directed draw ten quadrant windows are read by both. The 8x8 TU reads at counts 31 and 32
(27 and 28 with dependent quantization), or 80 later in quadrant 2, and the loop at 101 or 261, so
the nearest reads are 69 cycles apart.

``make unit-trellis_tu`` runs ``bly_recon_trellis_tu`` with its checker bound against
``bly_model_trellis`` through DPI (``dv/unit/trellis_tu``). The stage's rate builder makes the
tables from each snapshot. For every QP of every bit depth the testbench loads a snapshot (random,
every context at 64, the initial states, or every context at 0 or 127, in turn) and runs luma 8x8,
luma 16x16 and chroma 8x8 TUs of random range and density, of one repeated magnitude and of large
low-frequency values over noise, with all-zero TUs every eighth QP and full-scale TUs at 12 bits.
Then follow 60 snapshots with every context at 64 and TUs of one repeated magnitude, which give
many equal-cost paths, full-scale and all-zero TUs at the QP edges, and two core resets in the
middle of a TU followed by a TU at once. Every level and Q1 flag is compared with the model's, and
every level beat must leave at ``L + 12 + 2G + b``.

.. list-table::
   :header-rows: 1

   * - seed
     - TUs (luma 8x8, luma 16x16, chroma 8x8)
     - nonzero levels
     - of them in Q1
     - levels at the cap of 32,767
     - result
   * - 1
     - 1,597 (557, 558, 482)
     - 101,754
     - 44,054
     - 2,526
     - pass
   * - 2
     - 1,597 (557, 558, 482)
     - 99,472
     - 46,135
     - 2,582
     - pass

Planted on a copy, a chain select that breaks ties to the higher start state fails seed 1 with
3,126 mismatched positions.

The TU trellis has not been measured in synthesis. ``make run-synth-bly_recon_trellis_group`` was
started twice on the current RTL. The first run was still in its technology mapping after 40
minutes. The second, with ``BLY_GENERIC_ABC=0``, was stopped after 23 minutes in the generic
optimization at 3.9 GB, because free memory on the shared machine had fallen below 3 GB. Neither
its cell count nor its worst path is known. ``bly_recon_trellis_tu`` was started once, with its
rate table registered, and stopped in its technology mapping after 12 minutes at 4.2 GB
(Architecture, Area and timing). The
group stage repeats the loop's cycles 6 to 9 with one more bit in the error multiply, so its branch
stages carry the same timing risk as the loop's. The values that every lane shares carry a large
fan-out in the group: the scale fields of the TU and the rate table, which ``bly_recon_trellis_tu``
selects from the set by the TU's table index. The selected table is held in a register, because
the set arrives on a port. The group stage reads it only after the TU's last beat, and the
register moves no count.

``make unit-trellis4`` runs ``bly_recon_trellis4`` alone against vectors of the C model
(``dv/unit/trellis4``). A generator linked with the model draws 20,000 TUs over the three bit depths,
every QP (with QP 0 and the highest QP drawn more often), random or initial snapshots and six
coefficient mixes (full range, small, the edges -32768, -1, 0, 1 and 32767, mostly zero, and a
large DC corner). It builds the rate table from the snapshot as the Encoder algorithm defines it and
writes the model's levels (``bly_model_trellis``) and dependent dequantization. The testbench issues
one TU per 20 cycles as the loop does and checks every level and dequantized value and the result
cycle. It passes. Planted on a copy, a reversed final tie rule and a missing right-operand tie key
each fail it.

``make unit-loop4_pred`` runs the loop's preparation (``bly_recon_prep4``) and predictor
(``bly_recon_pred4``) together against vectors of the C model (``dv/unit/loop4_pred``). A generator
linked with the model draws 20,000 blocks with the fitted test weights of ``dv/tests/cases`` and
20,000 with a random table. Each block has a random bit depth, a random 4x4 position in a CTU with
random neighbours (smooth, noisy, full-scale or flat), the left picture edge, the last column and
the row above on or off, and a mode from planar, DC, the 33 angles and the 16 MIP matrices with and
without transpose, about 300 blocks per angle and 400 per matrix in each run. It hands over the raw runs of
eight with the lane's availability flags, garbage in every unavailable sample, and writes the
prediction of ``bly_predict``. The testbench prepares each block three cycles before its issue,
answers the table request one cycle later as the wrapper does, and compares the 16 samples in cycle
2. Both runs pass. A changed expected sample in the vector file is reported as a mismatch.

``make unit-loop4_xform`` runs the one-cycle forward row pass (``bly_recon_frow4``) and the
two-cycle passes (``bly_recon_xform4``) chained as the loop is to use them, forward and inverse,
against ``bly_forward`` and ``bly_inverse`` of the C model on 20,000 blocks, 4,000 per MTS pair,
over the three bit depths. The residuals are random, full-scale sign patterns, small or a single
corner, and the coefficients are random over 16 bits, at the two extremes or sparse. It passes, with
the bound checker of the row pass asserting that no row output leaves 16 bits.

The new modules were synthesized on their own with ``syn/synth.tcl`` and timed with
``syn/sta.tcl`` at the slow corner (``make run-synth-<module>`` and ``make run-sta-<module>`` with
a file list of the packages and the module).

.. list-table::
   :header-rows: 1

   * - module
     - cells
     - area
     - worst setup slack
   * - ``bly_recon_prep4``
     - 9,528
     - 1,360 um2
     - +713 ps
   * - ``bly_recon_pred4``
     - 84,434
     - 9,715 um2
     - -239 ps

Every one of the ten worst paths of ``bly_recon_pred4`` starts at a prepared MIP weight, an input
port that the flow delays by 625 ps (30% of the period), and ends at a MIP sum of cycle 1. Its logic
takes 1,638 ps. In the loop the weights come from the flops of ``bly_recon_prep4`` instead. Timed
again with the input delay cut to 50 ps in a copy of the constraints, the netlist has no negative
slack, and its worst path runs from a MIP boundary average of cycle 0 to a MIP sum of cycle 1 with
294 ps to spare. In the loop the predictor takes every prepared value from the output flops of
``bly_recon_prep4``, with no logic between them.

The loop as a whole has not been synthesized. ``make run-synth-bly_recon_loop4`` with
``BLY_GENERIC_ABC=0`` was started on this version and killed by the kernel for lack of memory after
32 minutes, at 4.6 GB and still in the technology mapping, while the shared machine had no memory
left. So the lane gather of cycle 0, the residual of cycle 2 behind the MIP clip and the passes of
cycles 3 to 5 and 15 to 19 still have no measured figure.

Every top-level test runs this loop. Their frames give 4x4 CUs the regular modes and DCT-II only,
so MIP and the other MTS pairs in the loop are run by ``make unit-recon_modes`` alone.
