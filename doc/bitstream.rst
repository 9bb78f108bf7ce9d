Bitstream specification
=======================

A slice carries one CTU row. Its payload follows the 32-byte slice header defined in the slice
header section of the interface specification and holds the CTUs of the row from left to right,
coded by one binary arithmetic coder that starts at the first CTU and is terminated after the last.
Every CTU carries a bound on its own bits, and a commit rule replaces a CTU by a fixed-cost fallback
coding whenever its normal coding could push the slice past its budget.

The header supplies what the payload does not repeat: the bit depth, the chroma format, the
number of CTUs in the row (``W``), the MIP, MTS and dependent quantization switches and the
payload length in bytes. Prediction, transforms, quantization and reconstruction are specified in
the Decoding process.

Conventions
-----------

- ``>>`` is an arithmetic shift to the right (it rounds towards minus infinity) and ``<<`` a shift
  to the left. ``min``, ``max`` and ``clip(lo, hi, v)`` have their usual meaning.
- Bins are written in the order in which they are coded. A fixed-length or suffix value of ``n``
  bins is written most significant bin first.
- ``(x, y)`` is a position inside a block, ``x`` the column. Positions outside the block hold
  level 0.
- A CTU is numbered ``k = 0 .. W - 1`` inside its slice.
- A slice that breaks a rule called malformed below cannot come from the encoder, and a decoder
  reports it as an error.

Payload layout
--------------

Payload byte ``i`` is byte ``32 + i`` of the slice, so the first payload byte is byte 0 of the
first beat after the four header beats. Bits fill each byte from bit 7 down to bit 0. The coded
bits of CTU 0 start at bit 7 of payload byte 0, and the bits of every later CTU follow without any
alignment.

After the last CTU the coder is terminated as described below, which adds exactly one bit, and the
payload is then filled with zero bits up to the next byte boundary. The payload length ``L`` in
the header is the number of payload bytes, ``L = ceil((t + 1) / 8)`` with ``t`` the coder's shift
count at the end of the last CTU. Bytes of the slot after the payload are padding and are not part
of the coded data.

Arithmetic coder
----------------

Probability state
~~~~~~~~~~~~~~~~~

Every context holds a 7-bit state ``s`` in 0..127. The probability of a 1 is taken as
``(s + 0.5) / 128``. The most probable symbol is ``MPS = 1`` when ``s >= 64`` and ``MPS = 0``
otherwise, and the LPS index is ``q = min(s, 127 - s)`` in 0..63.

The coder keeps a 9-bit range in [256, 510]. For a context-coded bin the LPS subrange is
``rLPS[q][j]`` with ``j = (range >> 6) & 3``, and the table is

``rLPS[q][j] = ((2q + 1) x (288 + 64j) + 128) >> 8``

which is the LPS probability ``(2q + 1) / 256`` times the midpoint of the range quarter ``j``,
rounded. Every entry is at least 1 and smaller than the smallest range of its quarter. The values
are listed in the coder table at the end of this document.

Encoder
~~~~~~~

The encoder state is an unbounded integer ``low``, the range and a shift count ``t``. At the start
of a slice ``low = 0``, ``range = 510`` and ``t = 0``.

A context-coded bin ``b`` with state ``s``:

1. ``r = rLPS[q][(range >> 6) & 3]`` and ``range = range - r``.
2. If ``b`` is not the MPS, ``low = low + range`` and ``range = r``.
3. While ``range < 256``: ``range = range << 1``, ``low = low << 1`` and ``t = t + 1``.

A bypass bin ``b``: ``low = (low << 1) + b x range`` and ``t = t + 1``. The range is unchanged.

Every shift of the encoder adds exactly one bit to the payload, so after any bin the bits
determined so far are the ``t`` leading bits of ``low``, read as a ``(t + 9)``-bit number. A carry
out of a later addition can still change them, which is why a hardware encoder holds back a byte
and a run of 0xFF bytes until the carry is known.

Termination
~~~~~~~~~~~

After the last bin of the last CTU the encoder takes ``V = (low + 255) & ~255``, the only multiple
of 256 in ``[low, low + 255]``. Because ``range >= 256``, ``V`` lies in ``[low, low + range)``,
the final interval. The payload is the ``t + 1`` leading bits of ``V`` as a ``(t + 9)``-bit
number (that is ``V >> 8``), followed by zero bits to the byte boundary. The eight bits dropped from
``V`` are zero, and a decoder reads zero bits past the end of the payload, so it sees ``V`` exactly.

The termination therefore adds at most ``T_BITS = 8`` bits beyond ``t``: one bit, plus at most
seven bits of alignment.

A decoder checks that the payload was terminated this way. The slice is malformed unless all of
these hold:

- the first 9 bits of the payload are below 510, so the initial ``value`` of the decoder lies in
  the initial range,
- the decoder's ``value`` is below 256 after the last bin of the last CTU, because it then equals
  ``V - low``,
- every payload bit after the terminating bit (bit ``t``, counting from 0) is zero,
- ``L`` is the payload length given in Payload layout.

Decoder
~~~~~~~

The decoder reads the payload as a bit string, with zero bits after its last byte. It starts a
slice with ``range = 510`` and ``value`` set to the first 9 bits.

A context-coded bin with state ``s``:

1. ``r = rLPS[q][(range >> 6) & 3]`` and ``range = range - r``.
2. If ``value < range`` the bin is the MPS. Otherwise the bin is the LPS, ``value = value -
   range`` and ``range = r``.
3. While ``range < 256``: ``range = range << 1`` and ``value = (value << 1) | next bit``.

A bypass bin: ``value = (value << 1) | next bit``. If ``value >= range`` the bin is 1 and
``value = value - range``, otherwise it is 0.

The decoder needs no termination step. It decodes exactly ``W`` CTUs and then makes the checks of
the Termination section.

Exact bit count
~~~~~~~~~~~~~~~

The bits of CTU ``k`` are ``t(k) - t(k - 1)``, with ``t(k)`` the shift count after the last bin
of CTU ``k`` and ``t(-1) = 0``. ``E(k)``, the exact bits of CTUs 0 to ``k - 2`` that the commit
rule uses, is ``t(k - 2)``, and 0 for ``k < 2``.

Contexts
--------

Context list
~~~~~~~~~~~~

There are 117 contexts, numbered 0..116. Ids 117..127 are not used. A context id is the base of
its group plus the offset given in the syntax sections below.

.. list-table::
   :header-rows: 1

   * - group
     - ids
     - offset
     - initial state
   * - fallback flag
     - 0
     - 0
     - 8, never updated
   * - QP delta nonzero
     - 1
     - 0
     - 40
   * - split 16 to 8
     - 2
     - 0
     - 64
   * - split 8 to 4
     - 3
     - 0
     - 64
   * - MIP flag
     - 4..6
     - block size class (4x4 0, 8x8 1, 16x16 2)
     - 40
   * - MPM flag
     - 7
     - 0
     - 80
   * - chroma mode
     - 8
     - 0
     - 40
   * - luma cbf
     - 9..11
     - block size class
     - 88, 80, 72
   * - chroma cbf
     - 12..13
     - 0 for Cb, 1 for Cr
     - 56
   * - MTS index
     - 14..17
     - bin index
     - 40, 64, 64, 64
   * - last x prefix
     - 18..30
     - see last position
     - 72
   * - last y prefix
     - 31..43
     - see last position
     - 72
   * - coded group flag
     - 44..47
     - ``2c + m``
     - 72, 100, 56, 88
   * - luma significance
     - 48..74
     - ``9d + 3p + u``
     - 40, 64, 88 for ``u`` = 0, 1, 2
   * - chroma significance
     - 75..92
     - ``6d + 3p + u``
     - 40, 64, 88 for ``u`` = 0, 1, 2
   * - luma greater than 1
     - 93..100
     - ``4e + g``
     - 48, 60, 72, 84 for ``g`` = 0..3
   * - chroma greater than 1
     - 101..104
     - ``2e + min(g, 1)``
     - 48, 72
   * - luma parity
     - 105..108
     - ``g``
     - 64
   * - chroma parity
     - 109..110
     - ``min(g, 1)``
     - 64
   * - luma greater than 3
     - 111..114
     - ``g``
     - 40, 52, 64, 76
   * - chroma greater than 3
     - 115..116
     - ``min(g, 1)``
     - 40, 64

``c`` is 0 for luma and 1 for chroma. ``m``, ``d``, ``p``, ``u``, ``e`` and ``g`` are defined in
the residual coding section. The initial states are constants and do not depend on QP.

Adaptation
~~~~~~~~~~

The states are frozen for a whole CTU. Every context-coded bin of CTU ``k`` uses the state
``S(k)`` of its context, whatever bins came before it in the CTU. Between CTUs the states adapt
from bin counts with one CTU of lag:

- ``S(0)`` and ``S(1)`` are the initial states, at the start of every slice,
- ``S(k) = update(S(k - 1), counts of CTU k - 2)`` for ``k >= 2``.

The counts of a CTU are, per context, ``n0`` and ``n1``, the numbers of its context-coded bins
equal to 0 and to 1. A fallback CTU has zero counts for every context. Counts are 10 bits wide and
saturate at 1023, which the limit of 768 context-coded bins per CTU never reaches.

For each context other than the fallback flag, with ``n = n0 + n1``:

- if ``n = 0`` the state is unchanged,
- otherwise, with ``L`` the bit length of ``n`` (1 for ``n = 1``, 10 for ``n = 768``),
  ``delta = 128 x n1 - n x s`` and ``s' = clip(0, 127, s + ((delta + 2^L) >> (L + 1)))``.

The update moves the state between a quarter and a half of the way towards the observed frequency
``128 x n1 / n``. It needs one 10-by-7-bit multiply per context and no division.

The fallback flag context keeps state 8 in every CTU of every slice.

Bin groups and coder cycles
---------------------------

The arithmetic coder takes one group of bins per cycle. The bins of a CTU are split into groups in
bin order. A group takes up to two context-coded bins followed by up to eight bypass bins. A new
group starts at a third context-coded bin, at a ninth bypass bin, and at a context-coded bin that
follows a bypass bin. Groups restart at every CTU, so the first bin of a CTU always starts a new
group and no group holds bins of two CTUs.

The coder cycles of a CTU are ``C = G + 8``, with ``G`` the number of groups and 8 the fixed
overhead of a CTU in the code stage. A CTU is coded normally only if ``C <= C_MAX = 440``.

Groups do not change the bitstream. They fix the cycle count that the commit rule checks and that
the encoder model must report.

CTU syntax
----------

A CTU begins with its fallback flag. A normal CTU (flag 0) continues with the syntax below, in
this order. A fallback CTU (flag 1) is described in its own section.

.. list-table::
   :header-rows: 1

   * - element
     - present
     - binarization
   * - fallback flag
     - always
     - one bin, context 0
   * - QP delta
     - always
     - nonzero flag (context 1), then sign and magnitude in bypass bins
   * - split 16 to 8
     - always
     - one bin, context 2, 1 splits the CTU into four 8x8 quadrants
   * - split 8 to 4
     - for each quadrant in z-order when the CTU is split
     - one bin, context 3, 1 splits the quadrant into four 4x4 CUs
   * - luma mode
     - for each CU in z-order
     - MIP flag and MIP index, or MPM flag and index or remainder
   * - chroma mode
     - 4:2:0
     - one bin, context 8, then two bypass bins
   * - Cb residual, then Cr residual
     - 4:2:0
     - cbf (context 12 or 13), then residual coding of the 8x8 TU
   * - luma residual
     - for each CU in z-order
     - cbf (context 9 + size class), then, when the cbf is 1, the MTS index if MTS is enabled and
       the residual coding of the TU

Every CU has one TU of its own size. The chroma TUs are 8x8 and always use DCT-II.

QP delta
~~~~~~~~

The delta is ``QP(k) - QPpred`` with QP the QP' of the CTU in 0..75. ``QPpred`` is the QP of the
last normal CTU before ``k`` in the slice, or 32 when there is none. A fallback CTU carries no QP
and leaves ``QPpred`` unchanged.

The nonzero flag is 1 when the delta is not 0. It is followed by a sign bin (1 for negative) and
``|delta| - 1`` as an order-0 Exp-Golomb code, all bypass. A delta that gives a QP outside the QP'
range of the slice's bit depth (Decoding process, section Quantization) is malformed.

An order-``k`` Exp-Golomb code of ``v`` is written as follows: while ``v >= 2^k``, write a 1, set
``v = v - 2^k`` and ``k = k + 1``. Then write a 0 and ``v`` in ``k`` bins.

Luma mode
~~~~~~~~~

Luma modes are planar (0), DC (1) and the angular modes 2..34 of the Decoding process, or a MIP
mode with a matrix index and a transpose flag. With MIP enabled in the header, each CU codes a MIP
flag with context ``4 + size class``. A MIP CU then codes the transpose flag and the matrix index
in bypass bins:

.. list-table::
   :header-rows: 1

   * - CU size
     - matrices
     - index code
   * - 4x4
     - 16
     - 4 bins
   * - 8x8
     - 8
     - 3 bins
   * - 16x16
     - 6
     - index 0 and 1 in 2 bins, index ``i >= 2`` as ``i + 2`` in 3 bins

A CU that is not MIP, or every CU when MIP is disabled, codes its mode against three most probable
modes (MPM). The MPM flag (context 7) is 1 when the mode is in the list. The list index then
follows as 0, 10 or 11 in bypass bins. Otherwise the mode's rank among the 32 modes that are not in
the list, in increasing order, follows in 5 bypass bins.

The list is built from the left mode ``A`` and the above mode ``B``:

- ``A`` is the mode of the CU that covers the luma sample left of the CU's top-left sample, and
  ``B`` of the CU that covers the sample above it.
- The left sample is available inside the CTU and, for the CTU's left column, in the CTU to the
  left when the CTU is not the first of the slice. The above sample is available only inside the
  CTU, because the row above belongs to another slice.
- An unavailable neighbour counts as DC, a MIP CU as planar and every CU of a fallback CTU as DC.

If ``A = B`` and ``A < 2`` the list is planar, DC, vertical (26). If ``A = B >= 2`` it is ``A``,
``2 + ((A + 29) mod 32)``, ``2 + ((A - 1) mod 32)``. If ``A != B`` it is ``A``, ``B`` and the first
of planar, DC and vertical (26) that is neither ``A`` nor ``B``.

Chroma mode
~~~~~~~~~~~

The chroma mode bin (context 8) is 0 for DM. DM takes the luma mode of the CU covering luma sample
(8, 8) of the CTU, or planar when that CU is MIP. A bin of 1 is followed by two bypass bins
selecting planar (00), DC (01), horizontal (10) or vertical (11). Horizontal and vertical are the
angular modes 10 and 26.

An explicit mode is coded with the bin 1 and its two bypass bins even when it equals the mode that
DM would give. The encoder never chooses DM, so it always codes the bin as 1.

MTS index
~~~~~~~~~

The MTS index names one of the five transform pairs of the Decoding process, 0 being DCT-II in
both directions. It is a truncated unary code with a maximum of 4 (``i`` ones, then a 0 unless
``i = 4``), and bin ``n`` of it uses context ``14 + n``. It is coded for luma TUs with a cbf of 1
when MTS is enabled in the header, and is 0 otherwise.

Residual coding
---------------

Scan
~~~~

A TU of size ``N`` (4, 8 or 16) is divided into 4x4 coefficient groups. Groups are scanned in the
up-right diagonal order over the group grid, and the 16 positions of a group in the same order
over the group. The up-right diagonal order sorts positions by ``x + y`` and, within a diagonal,
by increasing ``x``, so a 4x4 group starts (0, 0), (0, 1), (1, 0), (0, 2), (1, 1), (2, 0). The scan
index of a position is ``16 x group index + index in the group``.

Coding runs backwards, from the last significant position to scan index 0.

Last position
~~~~~~~~~~~~~

The last significant position ``(X, Y)`` is the nonzero level with the highest scan index. Each of
``X`` and ``Y`` is split into a prefix ``gi`` and a suffix:

.. list-table::
   :header-rows: 1

   * - value
     - 0
     - 1
     - 2
     - 3
     - 4, 5
     - 6, 7
     - 8..11
     - 12..15
   * - prefix ``gi``
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - suffix bins
     - 0
     - 0
     - 0
     - 0
     - 1
     - 1
     - 2
     - 2

The prefix is truncated unary with the maximum ``gi(N - 1)`` (3, 5 and 7 for ``N`` = 4, 8, 16).
The suffix is the value less the smallest value of its prefix, in bypass bins. The order is the
prefix of ``X``, the prefix of ``Y``, the suffix of ``X``, the suffix of ``Y``.

Bin ``n`` of a prefix uses context ``base + offset + (n >> shift)``, with base 18 for ``X`` and 31
for ``Y``:

.. list-table::
   :header-rows: 1

   * - TU
     - offset
     - shift
   * - luma 4x4
     - 0
     - 0
   * - luma 8x8
     - 3
     - 1
   * - luma 16x16
     - 6
     - 1
   * - chroma 8x8
     - 10
     - 1

Coefficient groups
~~~~~~~~~~~~~~~~~~

Groups are coded from the group of the last position down to group 0. The group of the last
position and group 0 are always coded. Every group between them first codes its coded group flag,
which is 1 when the group holds a nonzero level. Its context is ``44 + 2c + m`` with ``c`` 0 for
luma and 1 for chroma and ``m = min(1, f(right) + f(below))``, where ``f`` is the flag of the group
to the right and of the group below (1 for the group of the last position, 0 outside the TU and
for groups after the last). A coded group flag of 1 on a group whose levels are all zero is
malformed.

A coded group is coded in four passes, each over the group's positions in coding order:

1. Flags, in flag mode. For each position: the significance flag (not coded at the last position,
   where it is 1), and for a significant position the greater-than-1 flag, and when that is 1 the
   parity flag and the greater-than-3 flag. All are context-coded.
2. Remainders, in flag mode. For each position with a greater-than-3 flag of 1, the remainder
   ``(a - 4) >> 1`` with Rice parameter ``r2``.
3. Levels, in bypass mode. For each position, the absolute level ``a``, less 1 at the last
   position, with Rice parameter ``r3``.
4. Signs. For each nonzero level, one bin, 1 for negative.

In flag mode the absolute level is ``a = sig + gt1 + par + 2 x gt3 + 2 x remainder``. Passes 2, 3
and 4 are bypass bins. The next section decides the mode of each group.

Context selection
~~~~~~~~~~~~~~~~~

The template of a position ``(x, y)`` is its neighbours ``(x + 1, y)``, ``(x, y + 1)`` and ``(x +
1, y + 1)`` inside the TU. All three are coded earlier. For the flag contexts each neighbour
contributes its partial level ``pv(a) = a`` for ``a < 4`` and ``4 + (a & 1)`` otherwise, which is
what pass 1 has decoded of it. With ``sum`` the sum of the three partial levels and ``nz`` the
number of nonzero neighbours:

- ``u = min(2, (sum + 1) >> 1)``,
- ``g = min(3, sum - nz)``,
- ``p`` is 0 for ``x + y < 2``, 1 for ``x + y < 5`` and 2 otherwise in luma, and 0 for ``x + y <
  2`` and 1 otherwise in chroma.

With dependent quantization enabled, ``d = max(0, state - 1)`` and ``e = state >> 1``, where
``state`` is the quantizer state at the position. With it disabled ``d = e = 0``. The offsets in
the context list then select the significance contexts by ``d``, ``p`` and ``u`` and the other
flags by ``e`` and ``g``.

Quantizer state
~~~~~~~~~~~~~~~

The dependent quantizer has the states 0..3. The state is 0 at the last position of a TU and, after
each position in coding order, becomes ``T[state][a & 1]`` with ``T = {{0, 2}, {2, 0}, {1, 3},
{3, 1}}``. It steps at every position down to scan index 0, including the positions of groups with
a flag of 0, whose levels are 0. States 0 and 1 use quantizer Q0 and states 2 and 3 quantizer Q1,
as the Decoding process defines them. The parity ``a & 1`` is the parity flag for ``a >= 2``, so a
decoder knows the state of every pass-1 position before it decodes the position's flags.

Rice parameters
~~~~~~~~~~~~~~~

For passes 2 and 3 the template uses the full absolute levels of the three neighbours, which are
decoded by then. With ``sa`` their sum:

.. list-table::
   :header-rows: 1

   * - ``sa``
     - 0..3
     - 4..9
     - 10..11
     - 12..21
     - 22..23
     - 24..45
     - 46..47
     - 48 or more
   * - ``r2``
     - 0
     - 0
     - 0
     - 1
     - 1
     - 2
     - 2
     - 3
   * - ``r3``
     - 0
     - 1
     - 2
     - 2
     - 3
     - 3
     - 4
     - 4

A value ``v`` with Rice parameter ``r`` is coded as ``v >> r`` ones, a 0 and the ``r`` low bits of
``v`` when ``v >> r < 4``. Otherwise it is coded as four ones followed by ``v - (4 << r)`` as an
order-``(r + 1)`` Exp-Golomb code. Levels are limited to ``|level| <= 32767``, and a larger
absolute level is malformed.

Context-coded bin limit
-----------------------

A CTU never codes more than 768 context-coded bins. Each coded group is coded either in flag mode
(passes 1, 2 and 4) or in bypass mode (passes 3 and 4), and every position of a group in flag mode
can add up to four context-coded bins. Before pass 1 of each coded group, with ``n`` the
context-coded bins of the CTU so far (the group's own coded group flag included) and ``np`` the
number of positions the group codes (16, or the scan index of the last position in its group plus
one for the group of the last position), the group is coded in bypass mode when ``n + 4 x np + R >
768``. Once a group is in bypass mode, every later group of the CTU is in bypass mode too.

``R`` is a reserve for the context-coded syntax that can still follow outside the coefficient
flags: the sum of ``Rtu`` over the TUs not yet started (the later TUs of the CTU, whose cbf is not
yet coded) plus ``Rgroup`` of the current TU. ``Rtu`` and ``Rgroup`` are constants of the TU kind,
listed below. ``Rgroup`` is not a count of the groups still to come and is the same for every group
of the TU.

.. list-table::
   :header-rows: 1

   * - TU
     - ``Rtu`` (cbf, MTS, last prefixes, group flags)
     - ``Rgroup``
   * - luma 4x4
     - 1 + 4 + 6 + 0 = 11
     - 0
   * - luma 8x8
     - 1 + 4 + 10 + 2 = 17
     - 2
   * - luma 16x16
     - 1 + 4 + 14 + 14 = 33
     - 14
   * - chroma 8x8
     - 1 + 0 + 10 + 2 = 13
     - 2

``Rtu`` counts the four MTS bins whether MTS is enabled or not.

The limit holds by construction. Before the residuals at most 40 bins are context-coded (fallback
flag, QP delta flag, five split flags, two per CU for 16 CUs and the chroma mode), and the reserve
of all TUs is at most 202, so ``n`` plus the context-coded syntax still to come outside the flags
is at most 242. A group in flag mode passed the check, so after its flags this sum is still at most
768. A bin of the other syntax moves one bin from the second term to the first. Bypass mode adds
nothing to either.

Fallback CTU
------------

A fallback CTU codes its fallback flag as 1 and then only bypass bins: one 9-bit quantized DC
offset per 8x8 block, as a two's complement number. The blocks are the four luma quadrants in
z-order, then Cb and then Cr in 4:2:0.

Every block is predicted as a flat block at the DC value that the Decoding process gives for a
16x16 luma block or an 8x8 chroma block of the CTU, so the four quadrants share one luma DC. An
offset level ``o`` reconstructs the block to ``clip(0, 2^bd - 1, DC + o x step)``. The encoder
takes ``mean = (sum of the block's 64 original samples + 32) >> 6`` and ``diff = mean - DC``, and
codes ``o = sign(diff) x ((|diff| + step / 2) >> log2(step))``, which lies in -128..128. An offset
outside that range is malformed, although its 9 bits can hold it.

The flag uses the fixed state 8, for which a 1 is the LPS with ``q = 8`` and the cost bound 66.
The cost ``F`` of a fallback CTU is its bound ``U`` as defined below:

.. list-table::
   :header-rows: 1

   * - bit depth
     - step
     - offsets
     - ``F`` in 4:2:0
     - ``F`` in 4:0:0
   * - 8
     - 2
     - 9 bits each
     - ceil((66 + 16 x 54) / 16) + 1 = 60
     - ceil((66 + 16 x 36) / 16) + 1 = 42
   * - 10
     - 8
     - 9 bits each
     - 60
     - 42
   * - 12
     - 32
     - 9 bits each
     - 60
     - 42

At 1 bpp (bpp16 = 16) the slice budget is ``B = 16 x 16 W = 256 W`` bits, and ``W x F + T_BITS
<= 60 W + 8 <= 256 W`` for every ``W >= 1``, so for every width from 64 to 3840 and every budget
of at least 1 bpp a row of fallback CTUs fits.

Bound and commit
----------------

Cost bound of a bin
~~~~~~~~~~~~~~~~~~~

``bound[q][m]`` is an upper bound, in sixteenths of a bit, on what a context-coded bin with LPS
index ``q`` can add to the output, ``m`` = 0 for the MPS and 1 for the LPS. It is the least
integer ``b`` with ``range^16 <= 2^b x sub^16`` for every range from 256 to 510, where ``sub`` is
the subrange that the bin leaves before renormalization (``rLPS[q][j]`` for the LPS and ``range -
rLPS[q][j]`` for the MPS). So ``b >= 16 log2(range / sub)`` for every range, and the generator
computes it in exact integer arithmetic. The values are in the coder table.

The bound of a CTU is ``U(k) = ceil(Sc / 16) + nb + 1``, with ``Sc`` the sum of ``bound[q][m]``
over the CTU's context-coded bins, each with the state of its context in ``S(k)``, and ``nb`` its
number of bypass bins. A fallback CTU counts ``U(k) = F``.

Why the bound holds
~~~~~~~~~~~~~~~~~~~

Consider ``Phi = t - log2(range)``. A context-coded bin leaves the subrange ``sub`` and then shifts
``n`` times, so ``t`` grows by ``n`` and ``range`` becomes ``sub x 2^n``. ``Phi`` therefore grows by
``log2(range / sub)``, which is at most ``bound[q][m] / 16`` for the range the bin met. A bypass
bin grows ``t`` by 1 and leaves the range, so ``Phi`` grows by exactly 1.

Over CTU ``k`` the growth of ``Phi`` is therefore at most ``Sc / 16 + nb``. The bits of the CTU are
``t(k) - t(k - 1) = Phi growth + log2(range_end) - log2(range_start)``, and because both ranges lie
in [256, 510], the last term is less than 1. The bits are an integer below ``Sc / 16 + nb + 1``,
so they are at most ``ceil(Sc / 16) + nb < U(k)``. The same holds for the fallback CTU, whose
``F`` is computed by this formula with the LPS bound of the flag. Summed over a slice, the
bits of CTUs 0 to ``k`` never exceed the sum of their ``U``.

Commit rule
~~~~~~~~~~~

The encoder keeps the normal coding of CTU ``k`` only if all of these hold, and codes it as a
fallback CTU otherwise:

- ``E(k) + U(k - 1) + U(k) + (W - 1 - k) x F + T_BITS <= B``, with ``U(-1) = 0``, ``U(k - 1)`` the
  bound of CTU ``k - 1`` as committed and ``B = bpp16 x W_pad`` the slice budget in bits,
- ``C <= 440``,
- at most 768 context-coded bins.

The rule keeps the payload within ``B``. For ``k = 0`` a fallback fits because ``W x F + T_BITS <=
B``. If the check of CTU ``k - 1`` passed, or CTU ``k - 1`` fell back, then ``E(k - 1) + U(k - 2) +
U(k - 1) + (W - k) x F + T_BITS <= B`` held when it was committed, and ``E(k) <= E(k - 1) + U(k -
2)``, so a fallback of CTU ``k`` always fits. At the end of the slice the payload is at most ``t(W
- 1) + T_BITS`` bits, which the last commit kept within ``B``.

The commit of CTU ``k`` needs ``E(k)`` only, so the bits of CTU ``k - 1`` may still be in the coder
when it is decided.

Coder table
-----------

``rLPS[q][j]`` for the four range quarters ``j`` and ``bound[q][m]`` in sixteenths of a bit. The
table is generated by tools/gen_tables.py, which also checks that every ``rLPS`` entry lies below
the smallest range of its quarter and that every bound holds for every range.

=====  =====  =====  =====  =====  =====  =====
q      j = 0  j = 1  j = 2  j = 3  MPS    LPS
=====  =====  =====  =====  =====  =====  =====
0      1      1      2      2      1      138
1      3      4      5      6      1      108
2      6      7      8      9      1      94
3      8      10     11     13     1      86
4      10     12     15     17     1      80
5      12     15     18     21     2      76
6      15     18     21     24     2      71
7      17     21     24     28     2      68
8      19     23     28     32     2      66
9      21     26     31     36     2      63
10     24     29     34     39     3      60
11     26     32     37     43     3      58
12     28     34     41     47     3      57
13     30     37     44     51     3      55
14     33     40     47     54     4      53
15     35     43     50     58     4      52
16     37     45     54     62     4      50
17     39     48     57     66     4      49
18     42     51     60     69     5      47
19     44     54     63     73     5      46
20     46     56     67     77     5      45
21     48     59     70     81     5      44
22     51     62     73     84     6      43
23     53     65     76     88     6      42
24     55     67     80     92     6      41
25     57     70     83     96     6      40
26     60     73     86     99     7      39
27     62     76     89     103    7      38
28     64     78     93     107    7      38
29     66     81     96     111    7      37
30     69     84     99     114    8      36
31     71     87     102    118    8      35
32     73     89     106    122    8      35
33     75     92     109    126    9      34
34     78     95     112    129    9      33
35     80     98     115    133    9      32
36     82     100    119    137    9      32
37     84     103    122    141    10     31
38     87     106    125    144    10     30
39     89     109    128    148    10     30
40     91     111    132    152    11     29
41     93     114    135    156    11     29
42     96     117    138    159    11     28
43     98     120    141    163    12     28
44     100    122    145    167    12     27
45     102    125    148    171    12     27
46     105    128    151    174    13     26
47     107    131    154    178    13     26
48     109    133    158    182    13     25
49     111    136    161    186    14     25
50     114    139    164    189    14     24
51     116    142    167    193    14     24
52     118    144    171    197    15     23
53     120    147    174    201    15     23
54     123    150    177    204    16     22
55     125    153    180    208    16     22
56     127    155    184    212    16     22
57     129    158    187    216    17     21
58     132    161    190    219    17     21
59     134    164    193    223    18     21
60     136    166    197    227    18     20
61     138    169    200    231    18     20
62     141    172    203    234    19     19
63     143    175    206    238    19     19
=====  =====  =====  =====  =====  =====  =====
