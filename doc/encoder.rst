Encoder algorithm
=================

The encoder takes its decisions in two stages that see only original samples inside the picture
row and the reconstructed row above. Search ranks the intra modes of every block at every
partition level by a Hadamard cost and keeps three candidates per block. Decide rebuilds each
candidate, transforms and quantizes it, prices it with D + lambda R and chooses the partition, the
modes, the transforms and the chroma mode of the CTU. Reconstruct then codes that choice on
reconstructed references.

Every quantity below is an integer and every rule is named by CTU index, so a model that follows
this document reproduces the decision record of every CTU bit for bit. Nothing depends on input
timing. Prediction, transforms, quantization, dequantization and lambda are those of the Decoding
process, and contexts, scan and binarization are those of the Bitstream specification. This
document adds only the encoder's own choices.

Conventions
-----------

We number the blocks of a CTU as the decision and candidate records do.

.. list-table::
   :header-rows: 1

   * - level
     - block size
     - block numbers
     - order
   * - 4x4
     - 4
     - 0 to 15
     - z-order, block ``b`` in quadrant ``b >> 2``
   * - 8x8
     - 8
     - 16 to 19
     - z-order, block ``16 + q`` is quadrant ``q``
   * - 16x16
     - 16
     - 20
     -

A luma mode is the 8-bit code ``mip x 128 + transpose x 64 + index``. For ``mip = 0`` the index is
planar (0), DC (1) or an angular mode (2 to 34, with 10 horizontal and 26 vertical) in the
numbering of the Decoding process. For ``mip = 1`` the index is the MIP matrix and ``transpose``
selects the transposed use of it. Wherever two modes tie on a cost, the lower code wins. Chroma
modes are numbered as in the decision record: planar 0, DC 1, horizontal 2, vertical 3 and DM 4.

``bd`` is the bit depth and ``QP`` is the QP' at which the CTU is coded (the bit-depth offset
included). Rate control sets it before search ranks any mode of the CTU (Rate control, section
Timing), and decide receives it in its token. ``>>`` is an arithmetic shift that rounds towards
minus infinity. ``N`` is a block width and ``n = log2 N``.

Reference samples
-----------------

Search and decide build the reference samples of a block exactly as the Decoding process does
(section Reference samples), with the same availability, substitution and smoothing rules, but from
a different source:

- samples above the CTU, including the above-left corner and the above-right run, come from the
  reconstructed row above that the line store delivers,
- samples left of the CTU come from the original left column held in the CTU buffer,
- samples inside the CTU come from the original samples of the CTU.

A block inside the CTU is predicted as if every block before it in z-order had been reconstructed
without error. Availability inside the CTU follows z-order as in the Decoding process, so for
example the below-left samples of block 3 are unavailable. Prediction from these references is the
prediction of the Decoding process for the given mode, size and component, boundary filters
included.

Rough search
------------

Hadamard cost
~~~~~~~~~~~~~

For a block of size ``N`` with original ``O`` and prediction ``P`` the residual is ``r = O - P``. Let
``H4`` and ``H8`` be the Hadamard matrices of order 4 and 8 with entries of plus or minus one. The
order of their rows does not matter, because only absolute values are summed.

.. list-table::
   :header-rows: 1

   * - block
     - SATD
   * - 4x4
     - ``S4 = (sum |H4 r H4^T| + 1) >> 1``
   * - 8x8
     - ``S8 = (sum |H8 r H8^T| + 2) >> 2``
   * - 16x16
     - the sum of ``S8`` over its four 8x8 quadrants

A chroma block of a 4:2:0 CTU is 8x8 and uses ``S8``.

Mode bits and search lambda
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The search adds an estimate of the mode's bits that depends on no coding state. The estimates are
whole bits.

.. list-table::
   :header-rows: 1

   * - mode
     - bits ``b`` at 4x4
     - at 8x8
     - at 16x16
   * - planar
     - 2
     - 2
     - 2
   * - DC
     - 3
     - 3
     - 3
   * - angular
     - 6
     - 6
     - 6
   * - MIP
     - 6
     - 5
     - 5
   * - chroma planar or DC
     - 2
     -
     -
   * - chroma horizontal or vertical
     - 3
     -
     -

The weight of one bit is the search lambda ``LS``, an approximation of the square root of the
Decoding process's lambda at the CTU's own ``QP``. Search and decide use the same ``LS`` for a CTU,
so search ranks its modes and decide its MTS pairs with the lambda at which the CTU is priced and
coded.

``LS = SQ[QP mod 6] << (QP div 6)``, with ``SQ = {193, 217, 244, 273, 307, 344}``

``SQ[i]`` is ``sqrt(0.57) x 2^(i/6) x 256`` rounded to the nearest integer, so ``LS / 1024``
approximates ``sqrt(0.57 x 2^((QP - 12) / 3))``. ``LS`` lies between 193 at ``QP`` 0 and
``273 << 12`` at 75, so it needs 21 bits. The cost of a luma mode ``m`` for a block is

``JS = SATD + ((LS x b(m)) >> 10)``

and the cost of a chroma mode is the sum of the Cb and Cr ``S8`` plus ``(LS x b(m)) >> 10``.

Luma mode sets
~~~~~~~~~~~~~~

Every block of every level is searched on its own, with the same steps.

1. Planar, DC and the coarse angles 2, 6, 10, 14, 18, 22, 26, 30 and 34 are evaluated. ``a1`` is
   the coarse angle of lowest ``JS``.
2. The angles ``a1 - 2`` and ``a1 + 2`` are evaluated where they lie in 2 to 34. ``a2`` is the angle
   of lowest ``JS`` among ``a1`` and these two.
3. The angles ``a2 - 1`` and ``a2 + 1`` are evaluated where they lie in 2 to 34.
4. With MIP enabled in the frame context, every MIP matrix of the block size is evaluated, each
   plain and transposed: 32 modes at 4x4, 16 at 8x8 and 12 at 16x16.

The steps never evaluate a mode twice, because the coarse angles are 2 mod 4, the first refinement
0 mod 4 and the second odd. At most 15 regular modes are evaluated per block.

Candidate lists
~~~~~~~~~~~~~~~

The evaluated modes of a block are sorted by ``JS`` and then by mode code, and the first three
become candidates 0, 1 and 2 of the block with their costs. A block keeps at most three entries,
and a list that has fewer evaluated modes than three is filled with empty entries, marked by a
cost of all ones (``2^32 - 1``). Decide skips empty entries.

Chroma candidates
~~~~~~~~~~~~~~~~~

In 4:2:0 the chroma modes planar, DC, horizontal and vertical are evaluated on the CTU's 8x8 Cb and
Cr blocks. The three of lowest cost, ties to the lower chroma mode number, become chroma candidates
0, 1 and 2. DM is never a search candidate, so decide never chooses it, and the chosen mode is
signalled explicitly (Bitstream specification, section Chroma mode). In 4:0:0 the chroma
candidates are written as DC and are not used.

CTU complexity
~~~~~~~~~~~~~~

Rate control receives the complexity ``X`` of CTU ``k`` from search. It is the energy of the
original luma after each 4x4 block's own mean is removed, measured with the 4x4 Hadamard transform,
so it depends on neither the reference samples nor the tools:

``X = sum over the sixteen 4x4 blocks of ((sum over (u, v) != (0, 0) of |H4 O H4^T|(u, v)) + 1) >> 1``

Here ``(0, 0)`` is the coefficient of the all-ones row and column. ``X`` is below ``2^24``.

Decide
------

Decide works on CTU ``k`` with the QP of its token. It prices every luma candidate of every block at
every level, then chooses bottom up.

Candidate price
~~~~~~~~~~~~~~~

For each non-empty candidate ``i`` of block ``b`` the steps are:

1. Predict ``P`` from the reference samples defined above.
2. Form ``r = O - P`` and apply the forward transform of every enabled MTS pair. With MTS disabled
   only pair 0 (DCT-II in both directions) is used. With MTS enabled all five pairs of the Decoding
   process are used at every block size.
3. With MTS enabled, choose the pair ``p`` of lowest ``M(p)``, ties to the lower pair index:

   ``M(p) = sum |C_p| + ((LS x mb(p)) >> (bd + n - 5))``

   ``C_p`` are the coefficients of pair ``p``. ``mb(0) = 1`` and ``mb(p) = 3`` for ``p`` from 1 to 4.
   The shift converts ``LS``, which is weighted for sample units, to the scale of the forward
   transform's output.
4. Quantize the coefficients of the chosen pair. With dependent quantization disabled in the frame
   context, the Decoding process's encoder quantization rule (section Encoder quantization) is used
   at ``QP``. With it enabled, the trellis below chooses the levels.
5. Dequantize the levels as the Decoding process does, which gives the coefficients ``C'`` with
   their clip to the coefficient range.
6. Compute the distortion in the transform domain, ``Dt = sum (C - C')^2`` over the positions of
   the TU, and the rate ``Rt`` below.
7. Form the cost ``J = (Dt << (12 + K)) + lambda x Rt`` with ``K = 2 (bd + n - 15)``.

``K`` is the scale of section Branch cost. The forward transform of every pair carries the gain
``2^(15 - bd - n)`` over the orthonormal transform, so ``Dt << K`` is the distortion in squared
sample units and no inverse transform is needed. ``12 + K`` lies between 2 and 14 for every bit
depth and size, so the shift is exact. ``lambda`` is the integer of the Decoding process's lambda
table (section Lambda) at ``QP``, which has 8 fractional bits, and ``Rt`` is in sixteenths of a
bit. ``J`` is therefore 4096 times the cost in squared sample units and needs no rounding. The
candidate of lowest ``J`` is the block's choice, ties to the lower candidate number. Its cost is
``Jb``.

``Dt`` differs from the squared error of the reconstruction by the rounding of the integer
transforms and by the clips, so it is an estimate, and every implementation must follow the rule
as written. ``J`` needs at most 56 bits: ``Dt`` of a 16x16 TU is below ``2^39`` and the largest
shift is 14.

Rate estimate
~~~~~~~~~~~~~

Rates are in sixteenths of a bit. A context-coded bin costs the entry of the Bitstream
specification's cost bound ``bound[q][m]`` for the LPS index ``q`` of its context's state in the
snapshot, with ``m`` 0 when the bin equals the state's MPS and 1 otherwise. A bypass bin costs 16.
We write ``c(x, v)`` for the cost of bin value ``v`` in context ``x``.

The snapshot is the set of context states ``S(k - 1)`` with which CTU ``k - 1`` of the same slice is
coded, or the initial states for ``k = 0``. It is taken once at the start of decide's slot, so every
rate of CTU ``k`` uses the same states.

The rate of a luma candidate is ``Rt = 16 x b(m) + Rr``, plus ``16 x mb(p)`` when MTS is enabled and
a level of the TU is nonzero. ``b(m)`` is the search's mode bit estimate for the block size. MTS
counts as enabled whenever ``mts_en`` is set in the frame context, so an encoder that evaluates
pair 0 only (see Tools and releases) still adds ``16 x mb(0)`` for a TU with a nonzero level.

``Rr`` is the residual rate of the TU's levels:

- with every level zero it is ``c(cbf, 0)``,
- otherwise it is ``c(cbf, 1) + 32n - c(sig, 1)`` plus the sum of the rate terms ``rho(s_j, pc_j,
  |l_j|)`` of the positions ``j`` from the last nonzero level down to scan index 0.

``32n`` stands for the last position and the coded group flags. The significance cost of the last
position is taken off because that flag is not coded. ``s_j`` is the quantizer state in which
position ``j`` is coded by the Bitstream specification's state rule (always 0 with dependent
quantization disabled), and ``pc_j`` is its position class. The cbf context is ``9 + size class``
for luma (4x4 0, 8x8 1, 16x16 2), 12 for Cb and 13 for Cr. The ``c(sig, 1)`` taken off is that of
the last position's own state and class.

``Rr`` is only an estimate of the coded bits, but the rule above is exact, and every
implementation must follow it as written.

Rate terms
~~~~~~~~~~

The rate term ``rho(s, pc, l)`` of a level ``l`` in state ``s`` and position class ``pc`` prices the
flags of pass 1, the remainder and the sign as the Bitstream specification codes them, with the
neighbour template taken as zero (``u = g = 0`` and Rice parameter 0):

.. list-table::
   :header-rows: 1

   * - level
     - ``rho(s, pc, l)``
   * - 0
     - ``c(sig, 0)``
   * - 1
     - ``c(sig, 1) + c(gt1, 0) + 16``
   * - 2 or 3
     - ``c(sig, 1) + c(gt1, 1) + c(par, l & 1) + c(gt3, 0) + 16``
   * - 4 or more
     - ``c(sig, 1) + c(gt1, 1) + c(par, l & 1) + c(gt3, 1) + 16 + 16 x g((l - 4) >> 1)``

The final 16 of a nonzero level is its sign. ``g(v)`` is the number of bins of the remainder ``v``
at Rice parameter 0, which is ``v + 1`` for ``v < 4`` and otherwise 4 plus the length of the
order-1 Exp-Golomb code of ``v - 4``. We write ``rho0(s, pc, l)`` for ``rho`` without the remainder
term ``16 x g``. It depends on ``l`` only through ``min(l, 4)`` and ``l & 1``, so it has six values per
state and class.

The contexts are those of the Bitstream specification's context selection with ``u = g = 0``:

.. list-table::
   :header-rows: 1

   * - flag
     - luma context
     - chroma context
   * - sig
     - ``48 + 9d + 3pc``
     - ``75 + 6d + 3pc``
   * - gt1
     - ``93 + 4e``
     - ``101 + 2e``
   * - par
     - 105
     - 109
   * - gt3
     - 111
     - 115

``d = max(0, s - 1)`` and ``e = s >> 1``. The position class ``pc`` of a coefficient at ``(x, y)`` in
its TU is the Bitstream specification's ``p``: 0 for ``x + y < 2``, 1 for ``x + y < 5`` and 2
otherwise in luma, and 0 for ``x + y < 2`` and 1 otherwise in chroma.

Decide computes the table of ``rho0`` for every state and class once per CTU, at the start of its
slot, from the snapshot.

Partition choice
~~~~~~~~~~~~~~~~

Split flags are priced with their contexts, 2 for the 16-to-8 flag and 3 for the 8-to-4 flag.

1. For each quadrant ``q`` the cost of keeping one 8x8 CU is ``J8(q) = Jb(16 + q) + lambda x
   c(3, 0)`` and the cost of four 4x4 CUs is ``J4(q) = Jb(4q) + Jb(4q + 1) + Jb(4q + 2) + Jb(4q +
   3) + lambda x c(3, 1)``. The quadrant is split only if ``J4(q) < J8(q)``, and ``Jq(q)`` is the
   smaller.
2. The CTU is split into quadrants only if ``Jq(0) + Jq(1) + Jq(2) + Jq(3) + lambda x c(2, 1)
   < Jb(20) + lambda x c(2, 0)``.

The mode and MTS pair of each chosen CU are those of its block's choice. A CU's entries sit in the
decision record at the z-order index of its first 4x4 block (0 for the 16x16 CU, ``4q`` for the 8x8
CU of quadrant ``q``). Entries of positions that start no CU are written as zero.

Chroma choice
~~~~~~~~~~~~~

In 4:2:0 each of the three chroma candidates is priced on both components. Cb and Cr are predicted
in that mode, transformed with the 8-point DCT-II, quantized as luma is (scalar or trellis) at the
CTU's QP, which chroma shares with luma, and dequantized. Its cost is ``J = ((DtCb + DtCr) << (12 +
K)) + lambda x (16 x b(m) + RrCb + RrCr)``, with ``Dt`` of each component and ``K`` as in section
Candidate price at ``n = 3`` and ``b(m)`` from the chroma rows of the mode bit table. The
candidate of lowest ``J`` is chosen, ties to the lower candidate number. In 4:0:0 the chroma mode
is written as DC.

Trellis
-------

With dependent quantization enabled the levels of a TU are the minimum-cost path of a Viterbi
search over the four quantizer states of the Decoding process (next state ``T[s][l & 1]`` with
``T = {{0, 2}, {2, 0}, {1, 3}, {3, 1}}``, quantizer Q0 in states 0 and 1, Q1 in states 2 and 3).

Reconstruct quantizes every chosen TU again on reconstructed references. With dependent
quantization enabled its trellis takes ``rho0`` from the same snapshot ``S(k - 1)`` as decide,
not from the states ``S(k)`` with which CTU ``k`` is coded.

Coding order
~~~~~~~~~~~~

The trellis visits every position of the TU in coding order, from the last position of the scan
of the Bitstream specification down to position 0. It starts in state 0 with cost 0, and the other
states start empty. Zero levels ahead of the first nonzero one keep the path in state 0, as the
decoder's state machine does.

Every position is charged its branch cost. The zero levels ahead of the first nonzero one are not
coded, but each of them is still charged ``d(0) + rho_T(0, pc, 0)``, which includes a significance
flag of 0. Unlike ``Rr``, the trellis also charges ``c(sig, 1)`` at the level that ends up last,
and it adds nothing for the cbf, the last position or the group flags. These costs are an estimate,
and the rule defines them exactly.

Candidate levels
~~~~~~~~~~~~~~~~

For a coefficient ``C`` let ``a = |C|``. The dependent dequantizer of the Decoding process
reconstructs a multiple ``w`` of a step at ``q = QP + 1``, and ``m`` counts the whole steps below
``a``, with the table ``Q`` of the encoder quantization rule:

``m = (a x Q[q mod 6]) >> (28 + q div 6 - bd - n)``

With ``k0 = m >> 1`` and ``k1 = (m + 1) >> 1``, the candidates in a state of quantizer Q0 are 0,
``k0`` and ``k0 + 1``, and in a state of Q1 they are 0, ``k1`` and ``k1 + 1``. A candidate that
repeats one already listed is dropped. Levels are capped at the Decoding process's level range.

Branch cost
~~~~~~~~~~~

A branch from state ``s`` with level ``l`` costs

``d(l) + rho_T(s, pc, l)``

- ``d(l) = (a - t(l))^2 << K+`` with ``t(l)`` the dequantized magnitude of ``l`` in the quantizer of
  state ``s`` as the Decoding process computes it at ``QP``,
- ``rho_T(s, pc, l) = ((lambda x rho0(s, pc, l)) << K-) >> 12``, plus ``g((l - 4) >> 1) x
  ((lambda << K-) >> 8)`` for ``l >= 4``,
- ``K = 2 (bd + n - 15)``, ``K+ = max(K, 0)`` and ``K- = max(-K, 0)``.

``K`` converts the coefficient domain to the sample domain. The forward transform carries the gain
``2^(15 - bd - n)`` over the orthonormal transform (Decoding process, section Forward transform),
so one squared coefficient error is ``2^K`` squared sample errors. The first part of ``rho_T`` is
rounded once per table entry, which the hardware precomputes at slot start.

Selection and tie-breaking
~~~~~~~~~~~~~~~~~~~~~~~~~~

At every position each state keeps the one incoming branch of lowest total cost. Ties go to the
lower predecessor state and then to the lower level. After position 0 the path ends in the state of
lowest cost, ties to the lower state, and is traced back. Each nonzero level takes the sign of its
coefficient.

The hardware engines step two positions per cycle with precomputed two-step branch costs. They must
return the same path as the one-position-per-cycle search above, including its tie-breaks. Position
pairs are (last, last - 1) and so on down to (1, 0).

Tools and releases
------------------

The MIP, MTS and dependent quantization switches of the frame context select the steps above that
apply. The RTL implements a subset of them, and the model is configured to follow it. Three subsets
are defined.

The first release:

- search evaluates DC only, so every block has one candidate and the chroma list is DC three times,
- decide uses DC and DCT-II, so it supports frames with MIP and MTS disabled,
- decide and reconstruct quantize with the scalar quantizer when ``dq_en`` is clear and with the
  trellis (section Trellis) when it is set,
- the partition choice, the rate estimate from the snapshot and the complexity are complete.

The second release keeps all of the first except the search and the candidates:

- search runs the whole regular search of section Rough search (planar, DC and the angles, and the
  four chroma modes), without MIP, and keeps three candidates per block,
- decide prices only the first luma candidate of each block, with DCT-II, and takes the first
  chroma candidate without pricing it.

The model selects the second release with ``BLY_MODEL_TOOLS_SECOND_RELEASE``.
With a chroma list of one mode the chroma choice is DC and is not priced.

The third release keeps all of the second and adds MIP to the search:

- with ``mip_en`` set, search also runs step 4 of section Luma mode sets, so the MIP modes of the
  block size enter the ranking with their ``JS`` and can fill any of the three candidates,
- decide still prices only the first luma candidate of each block with DCT-II, and that candidate
  can be a MIP mode, which is predicted, priced with its ``b(m)`` and coded like any other,
- MTS stays off in search and decide, so a frame with ``mts_en`` set is priced and coded with
  pair 0 on every TU, as in the second release.

A frame with ``mip_en`` clear is coded exactly as in the second release. The model selects the
third release with ``BLY_MODEL_TOOLS_THIRD_RELEASE``.
