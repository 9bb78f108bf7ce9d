Decoding process
================

A decoder rebuilds each CTU from the syntax elements that the Bitstream specification parses: the
partition, the luma and chroma modes, the MTS indices and the quantized levels of every TU. The
process below turns them into samples. The encoder's reconstruct stage runs the same process, and
both must agree bit for bit, because every CTU predicts from the samples of the CTUs before it.

Samples are integers in ``0 .. 2^bd - 1`` for the bit depth ``bd`` (8, 10 or 12) of the frame. We
write ``>>`` for an arithmetic right shift that rounds towards minus infinity, ``clip(lo, hi, v)``
for clamping, ``N`` for a block width, ``n = log2 N`` and ``clip16`` for clamping to
``-32768 .. 32767``.

Order of reconstruction
-----------------------

A normal CTU is rebuilt in this order:

- the luma CUs in z-order, each one predicted, dequantized, inverse transformed and added before
  the next one is predicted,
- the Cb TU and the Cr TU (4:2:0 only), each an 8x8 block that covers the CTU.

Chroma never references luma, so the two chroma TUs can be rebuilt at any time relative to the luma
CUs. The picture is padded to a multiple of 16 in both directions, and the padded samples are
reconstructed and used as references like any other. Only the ``width x height`` samples of the
frame are output.

A fallback CTU is rebuilt as the Fallback CTU section of the Bitstream specification describes,
with the DC value of the DC mode below for a 16x16 luma block and an 8x8 chroma block.

Reference samples
-----------------

A block of size ``N`` at ``(x0, y0)`` in its component plane is predicted from ``4N + 1``
reference samples ``p(x, y)`` relative to its top-left sample:

- the above row ``p(x, -1)`` for ``x = 0 .. 2N - 1``, including the above-right run,
- the corner ``p(-1, -1)``,
- the left column ``p(-1, y)`` for ``y = 0 .. 2N - 1``, including the below-left run.

Availability
~~~~~~~~~~~~

Each reference sample is either available, holding the reconstructed sample at its position, or
unavailable. A sample at picture position ``(X, Y)`` is available only when all of the following
hold:

- it lies inside the padded picture (``X >= 0``, ``Y >= 0``, ``X`` below the padded width of the
  component),
- it lies in the CTU row of the block, in a CTU to the left of the block's CTU or inside the
  block's CTU, or it lies in the bottom line of the CTU row above and inter-row prediction is
  enabled in the frame context,
- inside the block's own CTU, it belongs to a luma block that precedes the current block in
  z-order, so it has already been reconstructed.

These rules have the following consequences, which the tests exercise:

- Samples below the bottom of the CTU are never available, so the below-left run of a block on
  the CTU's bottom edge, and of every chroma TU, is unavailable.
- The above-right run of a block on the CTU's top edge lies in the next CTU of the row above. It
  is available when the row above is and that CTU exists in the padded picture.
- The corner ``p(-1, -1)`` of a block on the left edge of the picture (``x0 = 0``) lies at
  ``X = -1``. It is unavailable even when the row above is available, and so is every sample of
  the left column.
- With inter-row prediction disabled, every slice is predicted from its own samples only. The
  first CTU of a slice then has no reference sample at all.
- Inside a CTU, z-order is taken at 4x4 granularity. For example, in a CTU split into sixteen
  4x4 CUs, block 3 (at luma ``(4, 4)``) has its above-right run in block 4 and its below-left run
  in block 8. Both come later in z-order, so both runs are unavailable.

Availability is constant over aligned runs of four samples in both components, so hardware can
carry one flag per run.

Substitution
~~~~~~~~~~~~

Unavailable samples are replaced before prediction:

- If no sample is available, every reference sample is ``2^(bd - 1)``.
- Otherwise the samples are visited in the order ``p(-1, 2N - 1)`` up to ``p(-1, 0)``, then
  ``p(-1, -1)``, then ``p(0, -1)`` to ``p(2N - 1, -1)``. If the first sample in that order is
  unavailable, it takes the value of the first available sample in the order. Every later
  unavailable sample takes the value of the sample visited just before it.

Smoothing
~~~~~~~~~

Luma reference samples are smoothed for some modes before angular or planar prediction. DC, MIP
and every chroma block use the unsmoothed samples. The filter is applied when ``N`` is 8 or 16,
the mode is planar or angular, and ``min(|m - 26|, |m - 10|)`` is greater than 7 for ``N = 8`` or
greater than 1 for ``N = 16``. Planar is mode 0 and is therefore smoothed at both sizes.

The smoothed samples ``q`` are:

- ``q(-1, -1) = (p(-1, 0) + 2 p(-1, -1) + p(0, -1) + 2) >> 2``,
- ``q(-1, y) = (p(-1, y + 1) + 2 p(-1, y) + p(-1, y - 1) + 2) >> 2`` for ``y = 0 .. 2N - 2``,
- ``q(x, -1) = (p(x - 1, -1) + 2 p(x, -1) + p(x + 1, -1) + 2) >> 2`` for ``x = 0 .. 2N - 2``,
- ``q(-1, 2N - 1) = p(-1, 2N - 1)`` and ``q(2N - 1, -1) = p(2N - 1, -1)``.

Here ``p(-1, -1)`` serves as ``p(-1, y - 1)`` for ``y = 0`` and as ``p(x - 1, -1)`` for ``x = 0``.

Intra prediction
----------------

Luma modes are planar (0), DC (1) and the angular modes 2 to 34, where 10 is horizontal and 26 is
vertical, or a MIP mode. Chroma takes planar, DC, horizontal (10), vertical (26) or DM, which the
Bitstream specification resolves to a luma mode. A chroma block is predicted like a luma block of
the same mode, with unsmoothed references and without the boundary filters.

DC
~~

``dc = (N + sum over x < N of p(x, -1) + sum over y < N of p(-1, y)) >> (n + 1)``

Every sample is ``dc``, except that a luma block filters its first row and column:

- ``pred(0, 0) = (p(-1, 0) + 2 dc + p(0, -1) + 2) >> 2``,
- ``pred(x, 0) = (p(x, -1) + 3 dc + 2) >> 2`` for ``x = 1 .. N - 1``,
- ``pred(0, y) = (p(-1, y) + 3 dc + 2) >> 2`` for ``y = 1 .. N - 1``.

Planar
~~~~~~

``pred(x, y) = ((N - 1 - x) p(-1, y) + (x + 1) p(N, -1) + (N - 1 - y) p(x, -1) + (y + 1) p(-1, N)
+ N) >> (n + 1)``

Angular
~~~~~~~

Each angular mode has an angle ``A`` in 1/32 of a sample per line:

.. list-table::
   :header-rows: 1

   * - modes
     - ``A``
   * - 2 to 9
     - 32, 26, 21, 17, 13, 9, 5, 2
   * - 10 to 17
     - 0, -2, -5, -9, -13, -17, -21, -26
   * - 18 to 25
     - -32, -26, -21, -17, -13, -9, -5, -2
   * - 26 to 34
     - 0, 2, 5, 9, 13, 17, 21, 26, 32

Negative angles also use the inverse angle ``B``:

.. list-table::
   :header-rows: 1

   * - ``A``
     - -2
     - -5
     - -9
     - -13
     - -17
     - -21
     - -26
     - -32
   * - ``B``
     - -4096
     - -1638
     - -910
     - -630
     - -482
     - -390
     - -315
     - -256

Modes 18 to 34 are vertical. They build a main reference ``ref[i] = p(i - 1, -1)`` for
``i = 0 .. 2N``. When ``A < 0`` and ``(N A) >> 5 < -1``, the main reference is extended to the left
with ``ref[i] = p(-1, -1 + ((i B + 128) >> 8))`` for ``i = (N A) >> 5 .. -1``. Then, for every
sample,

- ``t = (y + 1) A``, ``k = t >> 5`` and ``f = t & 31``,
- ``pred(x, y) = ((32 - f) ref[x + k + 1] + f ref[x + k + 2] + 16) >> 5``.

When ``f = 0`` this is ``ref[x + k + 1]``. Modes 2 to 17 are horizontal and follow the same steps
with the roles of ``x`` and ``y`` swapped: ``ref[i] = p(-1, i - 1)``, the extension is
``ref[i] = p(-1 + ((i B + 128) >> 8), -1)``, ``t = (x + 1) A`` and
``pred(x, y) = ((32 - f) ref[y + k + 1] + f ref[y + k + 2] + 16) >> 5``.

Luma blocks of the two pure directions filter their first line:

- mode 26: ``pred(0, y) = clip(0, 2^bd - 1, p(0, -1) + ((p(-1, y) - p(-1, -1)) >> 1))``,
- mode 10: ``pred(x, 0) = clip(0, 2^bd - 1, p(-1, 0) + ((p(x, -1) - p(-1, -1)) >> 1))``.

MIP
~~~

A MIP mode names a matrix and a transpose flag. It applies to luma CUs only and is signalled only
when MIP is enabled in the frame context. The prediction works on the unsmoothed references in
four steps.

.. list-table::
   :header-rows: 1

   * - CU
     - boundary per side
     - inputs ``I``
     - reduced size ``R``
     - matrices
     - bytes per matrix
     - table offset
   * - 4x4
     - 2
     - 4
     - 4
     - 16
     - 64
     - 0
   * - 8x8
     - 4
     - 8
     - 4
     - 8
     - 128
     - 1024
   * - 16x16
     - 4
     - 8
     - 8
     - 6
     - 512
     - 2048

Boundary averaging reduces the top row ``p(x, -1)`` for ``x < N`` and the left column
``p(-1, y)`` for ``y < N`` to ``I / 2`` samples each. With ``g = 2N / I`` samples per group,
``top[i] = (g / 2 + sum over j < g of p(i g + j, -1)) >> log2 g`` and ``left[i]`` likewise. The
input vector is ``u = top, left`` in that order, or ``u = left, top`` when the transpose flag is
set.

The matrix product uses the signed inputs ``v[0] = u[0] - 2^(bd - 1)`` and
``v[i] = u[i] - u[0]`` for ``i >= 1``. For every output ``o = 0 .. R^2 - 1``

``red[o] = clip(0, 2^bd - 1, u[0] + ((32 + sum over i < I of w[o][i] v[i]) >> 6))``

where ``w[o][i]`` is the table byte at ``offset + matrix x bytes per matrix + o I + i``, read as a
two's complement number, so a weight is a multiple of 1/64 between -2 and 2. The reduced block
places ``red[y R + x]`` at ``(x, y)``, or at ``(y, x)`` when the transpose flag is set.

Upsampling is needed at 8x8 and 16x16, where ``N = 2R``. Reduced sample ``(x, y)`` is placed at
``(2x + 1, 2y + 1)`` of the block. The odd rows are completed first: in row ``2y + 1``, sample
``(2x, 2y + 1)`` is ``(a + b + 1) >> 1`` of its left neighbour ``a`` in the row, which is
``p(-1, 2y + 1)`` for ``x = 0``, and its right neighbour ``b``. Every column is then completed the
same way: sample ``(x, 2y)`` is ``(a + b + 1) >> 1`` of the sample above it, which is ``p(x, -1)``
for ``y = 0``, and the sample below it.

The table holds 5,120 bytes. Software writes it over APB as 1,280 little-endian words, with byte
``4k`` of the table in bits 7:0 of word ``k``, through the MIP table window of the Interface
specification. The table has no reset value, and a frame that uses MIP must find it loaded.

Transforms
----------

Kernels
~~~~~~~

Every kernel is an ``N x N`` integer matrix ``M`` whose row ``k`` approximates basis function
``k`` of the orthonormal transform scaled by ``64 sqrt(N)``. Entry ``M[k][j]`` weights sample
``j``. The entries are built from a few magnitudes:

.. list-table::
   :header-rows: 1

   * - table
     - magnitudes, index 0 first
   * - ``C``
     - 64, 90, 89, 87, 83, 80, 75, 70, 64, 57, 50, 43, 36, 25, 18, 9, 0
   * - ``S4``
     - 0, 29, 55, 74, 84
   * - ``S8``
     - 0, 17, 32, 46, 60, 71, 78, 85, 86
   * - ``S16``
     - 0, 8, 17, 25, 33, 40, 48, 55, 62, 68, 73, 77, 81, 85, 87, 88, 88

DCT-II takes ``m = ((2j + 1) k 16 / N) mod 64`` and gives ``C[m]`` for ``m <= 16``,
``-C[32 - m]`` for ``16 < m <= 32``, ``-C[m - 32]`` for ``32 < m <= 48`` and ``C[64 - m]``
otherwise. Row 0 is therefore 64 throughout.

DST-VII and DCT-VIII share the magnitudes ``SN`` through a sine of angle ``a`` in units of
``pi / (2N + 1)``:

- DST-VII uses ``a = (2k + 1)(j + 1)``, DCT-VIII uses ``a = N - 2kj - k - j``.
- Reduce ``a`` modulo ``2(2N + 1)`` into ``0 .. 4N + 1``. If ``a >= 2N + 1``, the entry is
  negative and ``a`` becomes ``a - (2N + 1)``.
- If ``a > N``, ``a`` becomes ``2N + 1 - a``. The magnitude is ``SN[a]``.

For example, row 1 of the 4-point DST-VII is 74, 74, 0, -74.

A luma TU uses the MTS pair that its MTS index names. Chroma TUs, and every TU when MTS is disabled
in the frame context, use pair 0.

.. list-table::
   :header-rows: 1

   * - MTS index
     - horizontal
     - vertical
   * - 0
     - DCT-II
     - DCT-II
   * - 1
     - DST-VII
     - DST-VII
   * - 2
     - DCT-VIII
     - DST-VII
   * - 3
     - DST-VII
     - DCT-VIII
   * - 4
     - DCT-VIII
     - DCT-VIII

Inverse transform
~~~~~~~~~~~~~~~~~

The dequantized coefficients ``d[v][u]`` of a TU (row ``v`` is the vertical frequency) are
transformed columns first, with the vertical kernel ``V`` and the horizontal kernel ``H``:

- ``e[y][u] = clip16((64 + sum over v of V[v][y] d[v][u]) >> 7)``,
- ``r[y][x] = (2^(19 - bd) + sum over u of H[u][x] e[y][u]) >> (20 - bd)``.

The residual ``r`` is not clipped. A TU whose cbf is 0 has ``r = 0``.

Forward transform
~~~~~~~~~~~~~~~~~

The encoder transforms the residual ``s`` rows first:

- ``h[y][k] = clip16((2^(n + bd - 10) + sum over j of H[k][j] s[y][j]) >> (n + bd - 9))``,
- ``c[v][k] = clip16((2^(n + 5) + sum over y of V[v][y] h[y][k]) >> (n + 6))``.

The integer transform then carries the gain ``g = 2^(15 - bd - n)`` over the orthonormal one. No
row or column of any kernel has a magnitude sum above ``64 N``, which DCT-II row 0 reaches, so
for every residual within ``+-(2^bd - 1)`` both stages stay inside 16 bits and the clips never
act. This covers 12-bit full-scale input through the 16-point DST-VII, whose largest row sum is
935. Only the inverse transform's first clip can act, and only on coefficients that no forward
transform of a valid residual produces.

Kernel properties
~~~~~~~~~~~~~~~~~

The kernel tests check the following bounds against the real transforms, computed in double
precision (DCT-II by SciPy's orthonormal DCT, DST-VII and DCT-VIII from their defining formulas):

- Every entry of ``M`` differs from ``64 sqrt(N)`` times the orthonormal basis by at most 1.5.
- Every entry of ``M M^T - 4096 N I`` is at most ``20 N`` in magnitude.
- For every MTS pair, size and bit depth, and every residual block within ``+-(2^bd - 1)``, each
  coefficient of the forward transform lies within ``0.03 g (2^bd - 1) N`` of ``g`` times the
  orthonormal 2-D transform. The bound is 3% of the largest DC coefficient.

Quantization
------------

The QP of a CTU is ``QP'`` in ``0 .. 51 + 6 (bd - 8)``, that is up to 51, 63 and 75 at 8, 10 and
12 bits. Chroma uses the same ``QP'`` as luma. Levels lie in ``-32767 .. 32767``. We write
``L = {40, 45, 51, 57, 64, 72}`` and ``t = bd + n - 9``.

Scalar dequantization
~~~~~~~~~~~~~~~~~~~~~

With dependent quantization disabled in the frame context, level ``l`` gives

``d = clip16((l L[QP' mod 6] 2^(QP' div 6) + 2^(t - 1)) >> t)``

Dependent dequantization
~~~~~~~~~~~~~~~~~~~~~~~~

With dependent quantization enabled, two quantizers interleave. The Quantizer state section of
the Bitstream specification steps the state ``s`` through the positions of a TU with
``next = T[s][l & 1]``, ``T = {{0, 2}, {2, 0}, {1, 3}, {3, 1}}``, starting from 0. Q0 serves
states 0 and 1 and reconstructs the even multiples of the step, Q1 serves states 2 and 3 and
reconstructs the odd multiples and zero. With ``q = QP' + 1``:

- ``w = 2 l`` in Q0 and ``w = 2 l - sign(l)`` in Q1,
- ``d = clip16((w L[q mod 6] 2^(q div 6) + 2^t) >> (t + 1))``.

Encoder quantization
~~~~~~~~~~~~~~~~~~~~

The decoder never uses this rule, but the model and the RTL must agree on it. With
``Q = {26214, 23302, 20560, 18396, 16384, 14564}`` and ``b = 29 + QP' div 6 - bd - n``, a
coefficient ``c`` is quantized with a rounding offset of 171/512 of a step:

``l = sign(c) min(32767, (|c| Q[QP' mod 6] + 171 x 2^(b - 9)) >> b)``

Lambda
~~~~~~

Every rate-distortion cost uses ``lambda = 0.57 x 2^((QP' - 12) / 3)`` with the distortion as a sum
of squared errors in sample units of the frame's bit depth and the rate in bits. Because ``QP'``
includes ``6 (bd - 8)``, lambda follows the bit depth by itself. The integer table below holds
lambda with 8 fractional bits, rounded to the nearest integer, and is the only definition that
costs may use.

.. list-table::
   :header-rows: 1

   * - QP'
     - +0
     - +1
     - +2
     - +3
     - +4
     - +5
     - +6
     - +7
   * - 0
     - 9
     - 11
     - 14
     - 18
     - 23
     - 29
     - 36
     - 46
   * - 8
     - 58
     - 73
     - 92
     - 116
     - 146
     - 184
     - 232
     - 292
   * - 16
     - 368
     - 463
     - 584
     - 735
     - 927
     - 1167
     - 1471
     - 1853
   * - 24
     - 2335
     - 2942
     - 3706
     - 4669
     - 5883
     - 7412
     - 9339
     - 11766
   * - 32
     - 14825
     - 18678
     - 23533
     - 29649
     - 37356
     - 47065
     - 59298
     - 74711
   * - 40
     - 94130
     - 118596
     - 149422
     - 188260
     - 237193
     - 298844
     - 376520
     - 474386
   * - 48
     - 597688
     - 753040
     - 948771
     - 1195377
     - 1506080
     - 1897542
     - 2390753
     - 3012160
   * - 56
     - 3795084
     - 4781507
     - 6024321
     - 7590169
     - 9563013
     - 12048642
     - 15180337
     - 19126026
   * - 64
     - 24097283
     - 30360674
     - 38252052
     - 48194566
     - 60721348
     - 76504105
     - 96389132
     - 121442697
   * - 72
     - 153008210
     - 192778264
     - 242885393
     - 306016420
     -
     -
     -
     -

Reconstruction
--------------

Every sample of a TU is ``clip(0, 2^bd - 1, pred + r)``. The reconstructed block replaces its
reference samples for the blocks after it, with no loop filter. A decoder must match the encoder's
reconstruction exactly, so every intermediate above is part of the format.
