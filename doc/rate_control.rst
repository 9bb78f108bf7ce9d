Rate control
============

Rate control sets the QP' of every CTU from an estimate based on the CTU's own complexity, corrected
by a buffer model of its slice and by the number of CTUs of the slice that fell back, and holds it
at or above a load floor, below which the CTU's bins are expected to need more than the coder's
slot. It uses the whole QP' range of the bit depth. Rate control runs in the first counts of the slot in which search
holds CTU ``k`` and settles ``QP(k)`` before search ranks any mode, so search and decide rank every
candidate of the CTU with the lambda of the QP at which it is coded. Every input is named by CTU
index within the slice, so the result does not depend on input timing and the C model follows it
exactly. The budget itself is guarded by the commit check, so rate control only steers the fill
and never has to be exact about it.

We settle the QP before search instead of letting search rank with a predicted QP and decide with
the final one. The complexity of a CTU is known at search count 16, long before search forms its
first mode cost, so the only price is one more CTU of lag in the buffer term. That lag is made up
by counting the two CTUs that are in flight at the bits expected at their own QP. A predicted QP
would miss the final one most where the content changes, which is where the QP moves furthest, and
search would then rank with a lambda that decide does not use.

Inputs
------

All quantities are integers. ``k`` is the CTU column in the row, from 0 to ``W - 1``, and every sum
and count restarts at the first CTU of each slice.

.. list-table::
   :header-rows: 1

   * - symbol
     - meaning
     - source
   * - ``bpp16``
     - target bits per pixel in sixteenths, so one CTU has a target of ``T = 16 x bpp16`` bits
     - frame context
   * - ``QP_BASE``
     - ``CFG_RATE.BASE_QP``, the QP' from which the first CTU of a slice starts
     - frame context
   * - ``QP_MAX``
     - ``51 + 12 x c``, the largest QP' of the bit depth
     - frame context
   * - ``c``
     - depth code, 0, 1 or 2 for 8, 10 or 12 bits
     - frame context
   * - ``E(j)``
     - exact bits of CTU ``j`` as counted by code
     - code, in the slot of CTU ``j``
   * - ``U(j)``
     - bound of CTU ``j`` as committed (the fallback's bound if it fell back)
     - commit, at reconstruct count 432
   * - ``F(j)``
     - 1 if CTU ``j`` was committed as a fallback CTU, else 0
     - commit, at reconstruct count 432
   * - ``C(j)``
     - coder cycles of the normal coding of CTU ``j`` (Bitstream specification, section Bin groups
       and coder cycles), read only if CTU ``j`` was committed normally
     - commit, at reconstruct count 432
   * - ``X(j)``
     - complexity of CTU ``j``, below ``2^24``, as defined in Encoder algorithm, "CTU complexity"
     - search, at search count 16

When search starts CTU ``k``, reconstruct has committed CTU ``k - 3`` in the slot before and code
has coded CTU ``k - 4``. The rule therefore uses ``E`` up to CTU ``k - 4``, ``U`` and ``F`` up to CTU
``k - 3``, ``C`` of CTU ``k - 3`` and ``X`` of CTU ``k``, and ``X`` and ``QP`` of CTUs ``k - 3`` to
``k - 1``, which rate control set itself in the three slots before.

Rule
----

Complexity estimate. ``L(v)`` is the base-2 logarithm of ``v >= 1`` in eighths of an octave, taken
as ``8 x floor(log2(v))`` plus the three bits below the leading one of ``v`` (zeros below bit 0).

::

   delta(k) = L(X(k) + 1) - L(bpp16) - 16 x c
   QEc(k)   = floor(7 x delta(k) / 8) - 34 + 12 x c
   QEu(k)   = max(QEc(k), QL(k) + 7)
   QE(k)    = clamp(QEu(k), 0, QP_MAX)

``QEc(k)`` is the estimate from complexity, and ``QEu(k)`` is the whole estimate before the clamp.
``X`` doubles with every bit of depth, so ``16 x c`` takes the depth out of
``delta``, and ``12 x c`` puts the depth offset of QP' back. ``QEc`` rises by 7 QP steps for every
doubling of complexity and falls by 7 for every doubling of the target. It does not depend on the
base QP'. The slope and the constant -34 were chosen with ``make measure-slot-fill`` on the team's
synthetic images under an earlier rule, which held the QP at most 6 below ``QP_BASE``, and are kept.
The second term, the load line ``QL(k)`` raised by 7, is defined below.

Load floor. The coder takes two context-coded and eight bypass bins per cycle, so the bins of a CTU
grow with the size of its levels. Levels scale with ``X`` over the quantizer step, and the step
doubles every 6 QP' steps at every bit depth, so a CTU's coder cycles stay about the same along a
line that rises by 6 QP' steps for every doubling of ``X``. We call that line the load line of the
CTU and set it where its coder cycles are expected to be 420 of the 440 that the commit rule allows.

::

   QN(k) = floor(3 x L(X(k) + 1) / 4) + A
   A     = -48 in 4:2:0, -53 in 4:0:0
   rl(k) = 0                                                       for k < 3 or F(k - 3) = 1
   rl(k) = clamp(floor((420 - C(k - 3)) / 16) - (QP(k - 3) - QN(k - 3)), 0, 24)   otherwise
   QL(k) = QN(k) - rl(k)
   QF(k) = clamp(QL(k), 0, QP_MAX)

``3 x L / 4`` is 6 QP steps per octave. The depth drops out, because the ``16 x c`` that would take
it out of ``L`` and the ``12 x c`` that would put it back into QP' cancel exactly. ``QN`` is signed
and lies between -53 and 96.

``A`` is fitted by ``dv/tools/bly_fit_floor.py``, which builds the C model with the load line out of
reach and codes the fit set: the team's six images at 8, 10 and 12 bits and 16, 32 and 48
sixteenths, and the stimulus of ``rc_floor`` (three flat CTUs, then uniform noise) at 256 and 640
wide, every depth and amplitudes of 2 to 16 LSB, each in 4:2:0 and 4:0:0 and with the every-tool,
first-release and stage tool sets. For every CTU it takes the load margin ``QP - floor(3 x L / 4)``
and the coder cycles, and ``A`` is the lowest margin at and above which no CTU needs more than 420.
Its report, ``dv/tools/bly_floor_fit.txt``, is generated with it. The largest cycles by margin around
the anchors are:

.. list-table::
   :header-rows: 1

   * - load margin
     - largest coder cycles, 4:2:0
     - largest coder cycles, 4:0:0
   * - -56
     - 497
     - 436
   * - -55
     - 486
     - 419
   * - -54
     - 473
     - 426
   * - -53
     - 463
     - 420
   * - -52
     - 455
     - 406
   * - -51
     - 439
     - 399
   * - -50
     - 442
     - 402
   * - -49
     - 431
     - 363
   * - -48
     - 419
     - 340
   * - -47
     - 415
     - 339

4:0:0 has no chroma bins, so its line lies 5 steps lower.

The relief ``rl`` lowers the line for content that codes in fewer cycles than its complexity
suggests. ``X`` is taken from the original samples, so a ramp or an edge that prediction removes
almost completely has the same ``X`` as noise that it does not. On the gradient image at 12 bits a
CTU on its load line needs only about 250 cycles. CTU ``k - 3`` is the last one whose cycles are
known when ``QP(k)`` is settled. If it was coded at load margin ``QP(k - 3) - QN(k - 3)`` in ``C``
cycles, it could have gone about ``(420 - C) / 16`` steps lower and stayed within 420, because its
cycles rise by at most about 10 per QP step near the limit, and dividing by 16 keeps the relief on
the safe side. The relief is that lowest margin, taken as a relief only where it lies below the line,
and at most 24. A CTU that fell back gives none, because its cycles do not tell how far above the
limit it was.

The estimate is held 7 steps above the relieved line. Content whose line lies above ``QEc`` spends
more than ``QEc`` expects: on the fit set such CTUs coded on their line spend between 0.9 and 2 times
their target on average, and the noise of ``rc_floor`` about twice its target. Its bits halve over
about 7 QP steps, so ``QL + 7`` is where it spends its target. Without the lift the QP rests on the
floor while the buffer term catches up three CTUs late, and a 16-CTU slice of that noise runs out of
budget and lets its last four or five CTUs fall back.

Expected bits. The estimate, with its lift, is read the other way round to give the bits that CTU
``j`` is expected to spend at the QP it was given. A CTU coded at ``QEu(j)`` is expected to spend ``T``, and
the bits double for every 7 QP steps below it. That is 8/7 of an eighth of an octave per step,
which the rule takes as 9/8.

::

   m(j) = QEu(j) - QP(j)
   e(j) = clamp(m(j) + floor(m(j) / 8), -64, 16)
   G(j) = floor(T x P[e(j) mod 8] x 2^floor(e(j) / 8) / 256)
   P    = {256, 279, 304, 332, 362, 395, 431, 470}

``P[i]`` is ``2^(i / 8)`` in 256ths, rounded to the nearest integer, and ``e mod 8`` lies in 0 to
7 for negative ``e`` as well. ``G`` lies between ``T / 256`` and ``4 x T``.

Buffer term. With ``SE(m) = E(0) + ... + E(m)``, and ``SE(m) = 0`` for ``m < 0``:

::

   K(k)   = 0                                 for k < 3
   K(k)   = SE(k - 4) + U(k - 3)              for k >= 3
   H(k)   = G(0) + ... + G(k - 1)             for k < 3
   H(k)   = G(k - 2) + G(k - 1)               for k >= 3
   D(k)   = K(k) + H(k) - k x 15 x bpp16
   s      = 3 + floor(log2(bpp16))            (7 for bpp16 up to 31, 8 above)
   dqb(k) = clamp(floor(D(k) / 2^s), -12, 24)

``D`` is the spend of CTUs 0 to ``k - 1`` of the slice less the plan for them. CTUs up to
``k - 3`` are counted at what code and the commit reported, with the last committed CTU at its
bound, and the two CTUs still in decide and reconstruct at their expected bits. We plan each CTU
at 15/16 of its target because a bound is about 10% above the exact bits, and a slice that runs at
its full target reaches its end with no room to commit the last CTUs in the normal mode. ``2^s``
lies between a quarter and half of a CTU's target, so ``dqb`` takes two to four QP steps for every
CTU's worth of target that the slice is ahead.

Without ``H`` the first three CTUs of a slice would see no buffer at all, and every later CTU would
react to a CTU that spends far from its estimate only three CTUs later. On a picture of 4 CTUs
that is most of the slice.

Fallback term. ``N(k)`` is the number of fallback CTUs among CTUs 0 to ``k - 3`` of the slice, and
``N(k) = 0`` for ``k < 3``.

::

   dqf(k) = 6 x N(k)

A fallback CTU is committed at its small bound, so it pulls ``D`` down and the buffer term alone
would lower the QP after it. The CTU fell back because its normal bound did not fit, so the QP must
rise instead, and ``dqf`` raises it by one doubling of the step for every fallback and keeps it
there for the rest of the slice.

Result:

::

   Q(k)  = QE(k) + dqb(k) + dqf(k)
   R(k)  = QP_BASE for k = 0, QP(k - 1) otherwise
   lo(k) = max(R(k) - 12, 0),  hi(k) = min(R(k) + 12, QP_MAX)   for k < 3
   lo(k) = 0,                  hi(k) = QP_MAX                   for k >= 3
   QP(k) = max(clamp(Q(k), lo(k), hi(k)), QF(k))

Opening steps. Until the first commit report of the slice arrives, the buffer term rests on
estimates only, and a CTU of very low or very high complexity could take the QP to either end of
the range. The first three CTUs therefore start from ``QP_BASE`` and move at most 12 QP steps per
CTU, so the first CTU of a slice is coded within 12 of ``QP_BASE`` and the third within 36, unless
the load floor is higher. From ``k = 3`` on, the QP follows the rule alone.

``Q(k)`` and ``R(k) - 12`` are signed, and both can be negative (``R(k) - 12`` is -7 for
``QP_BASE`` 5), so the limits are taken before the QP is put into its unsigned width. The
configuration check refuses a frame whose ``BASE_QP`` is above ``QP_MAX`` of its own bit depth
(Interface specification, section Frame contexts and configuration). ``R(k)`` therefore lies in 0
to ``QP_MAX`` and ``lo(k)`` never exceeds ``hi(k)``. A bit depth that drops between frames while
``BASE_QP`` stays above the new ``QP_MAX`` is refused in the same way.

The floor takes precedence over every other limit, including the opening steps. Search derives
its lambda from ``QP(k)`` (Encoder algorithm, section Mode bits and search lambda), and decide,
reconstruct and code use it as the QP of the CTU, so a raised QP does not move search's ranking
away from decide's. ``floor`` rounds toward minus infinity, so negative values of ``D(k)``,
``delta(k)`` and ``420 - C`` shift arithmetically. ``N(k)`` can be held at 15, because
``QE + dqb + 6 x 15`` is at least 78 and so already above every ``QP_MAX``.

The budget does not rest on the QP. The commit rule of the Bitstream specification (section Commit
rule) keeps a CTU in the normal mode only if its bits, its own bound, the bound of the CTU before
it, ``F`` for every CTU still to come and ``T_BITS`` fit the budget. ``F`` is the same at every QP
(Bitstream specification, section Fallback CTU), because a fallback CTU carries no QP delta and its
offsets take 9 bits each at a step set by the bit depth alone. The QP delta of a normal CTU, up to
75 in magnitude for a step from QP' 0 to 75, is coded in the CTU's own bins and is part of its bound
``U(k)``, which the same check tests before the CTU commits. A slice therefore stays within its
budget at any QP and any QP step, and the rule needs no limit on the step from ``k = 3`` on. A CTU
whose normal bound at a low QP does not fit falls back, and ``dqf`` raises the QP of the CTUs after
it.

Fallback bound
--------------

The fallback mode guards the budget and the coder's slot, and the rule keeps it a rare event. The
rule's bound, which ``rc_floor`` checks, is that on its stimulus (12 bits in 4:2:0, 32 sixteenths,
``QP_BASE`` 56, three flat CTUs and then uniform noise of up to 6 LSB either way, at 256 and 640
wide) no CTU falls back for coder cycles or context-coded bins, and at most one CTU of a slice falls
back for any reason. The model codes the stimulus with no fallback at all.

The worst CTU of that stimulus is CTU 3, the first noise CTU after the flat ones, with
``X(3) = 1449``:

- ``L(1450) = 83``, so ``QN(3) = floor(249 / 4) - 48 = 14``.
- CTU 0 has ``X = 0``, so ``QN(0) = -48`` and its load margin is ``44 + 48 = 92``. With
  ``C(0) = 13`` the relief is ``clamp(25 - 92, 0, 24) = 0`` and ``QF(3) = 14``. A CTU of complexity
  0 never gives relief, because its margin is at least 48 and the first term at most 25.
- ``delta(3) = 83 - 40 - 32 = 11`` and ``QEc(3) = 9 - 34 + 24 = -1``, so ``QEu(3) = 14 + 7 = 21``.
- ``D(3) = 22 + 2 + 2 - 1,440`` and ``dqb(3) = -6``, so ``Q(3) = 15`` and ``QP(3) = 15``.

CTU 3 is coded at QP' 15 in 401 coder cycles (975 bits), where the rule without the load floor
gave QP' 0 and 534 cycles. The next CTUs rise to QP' 17 to 22 as the buffer term takes the spend of
CTU 3 in, at 287 to 354 cycles.

The relief is where a CTU can still pass the slot. If the content changes within three CTUs from
something that prediction removes to noise, CTU ``k`` reads a relief of up to 24 from a CTU that
was far below its limit and can fall back for coder cycles, and so can CTUs ``k + 1`` and ``k + 2``.
CTU ``k + 3`` reads CTU ``k``, which either fell back and gives no relief, or showed the cycles of
the noise. A change of content therefore costs at most three such fallbacks. On the fit set the
rule leaves 2 fallbacks for coder cycles among 22,986 CTUs, against 1,656 without the load floor,
and no CTU coded normally needs more than 438 cycles. Fallbacks for budget fall from 2,469 to
1,505. The rc_floor pattern at other depths and amplitudes lets at most two CTUs of a slice fall
back for budget, all at the end of a 16-CTU slice.

The largest CTU coded normally on the fit set needs 438 cycles, which is 430 of the coder's 432
records. A CTU that close to the limit can still miss the binarizer's deadline at count 431, which
the model does not predict, so ``rc_floor`` counts every such CTU as a time fallback.

Timing
------

Search presents ``X(k)`` at search count 16. Code reports ``E`` of its CTU once, at a count that
depends on the CTU's bins (the latest is given in the architecture, section Entropy coder), so
rate control takes the running sum of ``E`` as it
stands at code count 447 and uses that copy in the next slot. Rate control forms the spend, the
plan, ``delta``, ``N`` and ``H(k)`` at search count 18, the deviation and ``QE`` at 19, and
registers ``QP(k)`` at 20. ``QN(k)`` and ``rl(k)`` are registered at 18, ``QL(k)``, the lifted
``QEu(k)`` and ``QF(k)`` at 19, and ``QF(k)`` is merged into the limits at 19, because
``max(clamp(Q, lo, hi), QF)`` equals ``clamp(Q, max(lo, QF), max(hi, QF))`` whenever ``lo`` does
not exceed ``hi``. The load margin ``QP(k) - QN(k)`` goes into a register of three entries at count
21, so the entry of CTU ``k - 3`` is there at count 18 of CTU ``k``. ``C`` and ``F`` are taken from
the commit of the slot before with ``U``. The QP is held from count 21 to the end of the slot. ``G(k)`` is formed
from ``QEu(k)`` and ``QP(k)`` at counts 21 to 23 of the same slot, so ``H`` of the next CTU needs
no cycle of its own. Search takes its lambda at
count 21, and at count 447 the sequencer copies the QP into the token that decide receives. For
``k < 4`` the ``E`` copy that rate control holds belongs to the previous row and is ignored, and
likewise ``U`` and ``F`` for ``k < 3``.

Rows of consecutive slices overlap in the pipeline, so every input is matched to its slice by the
token of the reporting stage. The checker asserts that the ``E`` and ``U`` it uses are those of CTUs
``k - 4`` and ``k - 3`` of the same row and frame context.

Slots that cannot be filled
---------------------------

Some content codes far below its budget even at QP' 0. The third row of the text image holds 8
white lines and 8 lines of padding, and it codes 100 to 220 bits against 6,656 at any QP. Its
prediction is already exact, so every TU codes as zero residual, and the format has no syntax that
would spend bits there usefully. The fallback costs more bits but reconstructs no better, so
choosing it, or a worse prediction mode, would only move padding into the payload. Rate control
therefore does not try to fill such a slot, and padding fills it.

The fill target is a mean over slots. The blank row is 3 of the 57 slots of
``make measure-slot-fill`` (one per bit depth), so even with every other slot full the mean on
these images would be at most about 94.9%. The target is therefore missed on the team's images,
and the miss is listed in the known issues.

Measured fill
-------------

``make measure-slot-fill`` codes each synthetic image in 4:2:0 at 8, 10 and 12 bits at 2 bits per
pixel with the base QP' at 32 plus the depth offset, once with every tool and once with the
first-release tools that the stages run today. ``make measure-slot-fill-400`` codes the luma of the
same images as 4:0:0. The fill is the payload over the budget, averaged over slots. The figures
below were measured on the C model with the rule of this document. The last two columns give the
fallback CTUs per slot with every tool, from the model's own count. A slot holds 4 CTUs of the flat
image, 8 of noise, 12 of edges, 13 of text and 16 of the others.

.. list-table::
   :header-rows: 1

   * - image
     - 4:2:0, every tool
     - 4:2:0, first release
     - 4:0:0, every tool
     - 4:0:0, first release
     - fallbacks, 4:2:0
     - fallbacks, 4:0:0
   * - flat (2 rows)
     - 38.9% to 41.0%
     - 64.5% to 67.0%
     - 17.8% to 18.4%
     - 51.2% to 52.0%
     - 0
     - 0
   * - gradient (4 rows)
     - 80.0% to 92.8%
     - 91.7% to 96.1%
     - 64.5% to 87.1%
     - 68.4% to 92.3%
     - 0
     - 0
   * - edges (4 rows)
     - 89.7% to 93.1%
     - 92.7% to 94.1%
     - 78.6% to 82.2%
     - 90.1% to 90.7%
     - 1.3
     - 0
   * - texture (4 rows)
     - 96.1% to 97.5%
     - 95.9% to 96.7%
     - 96.1% to 98.6%
     - 96.1% to 96.5%
     - 2.2
     - 2.4
   * - text (3 rows)
     - 64.6% to 65.6%
     - 70.6% to 79.3%
     - 61.6% to 64.6%
     - 68.5% to 75.3%
     - 1.0
     - 0
   * - noise (2 rows)
     - 90.0% to 94.0%
     - 93.1% to 93.6%
     - 91.6% to 92.7%
     - 89.5% to 90.0%
     - 1.7
     - 2.0
   * - mean over 57 slots
     - 82.3%
     - 88.4%
     - 74.8%
     - 82.3%
     -
     -
   * - largest slice against its budget
     - 98.9%
     - 99.4%
     - 99.0%
     - 98.7%
     -
     -

No slice is over its budget. The target of 95% is missed in both formats, and the points that each
image takes off the mean with every tool in 4:2:0 are:

- flat, 6.3 points. Two of the four CTUs of the first row have a complexity of 0 and code 11 to
  150 bits at QP' 0. The other flat CTUs spend far less than their estimate expects, the opening
  steps keep the first three CTUs of each slice within reach of ``QP_BASE``, the lifted estimate
  holds the CTUs with an edge above what their slot could take, and the commit reports reach only
  the last CTU of each 4-CTU slice.
- text, 5.5 points. The blank row codes about 100 bits at QP' 0, as described above.
- gradient, 2.6 points, and edges, 1.8 points. Their complexity overstates their bins, so the load
  floor and the lifted estimate hold their QP above what the slot could take until the relief of
  CTU ``k - 3`` lowers the line.
- noise and texture, 1.5 points together. A fallback leaves most of its CTU's target unspent.

The load floor costs 3.6 points of the mean with every tool and 1.7 with the first-release tools
against the rule without it (85.9% and 90.1%), and 2.8 and 2.8 points in 4:0:0 (77.6% and 85.1%).
In exchange the fallbacks per slot fall on every image, and none of them is for coder cycles.

The slope and constant of ``QE`` were chosen in 4:2:0, where chroma adds to the bits of a CTU of
the same luma complexity. In 4:0:0 a CTU spends less at the QP that ``QE`` gives, and ``G``
overestimates the bits in flight, so the QP of flat, gradient and edge content stays higher than the
slot could take. Only the load line has a term for the chroma format.

With the same rule ``make measure-rd-cost`` gives a mean RD cost 2.31% above the exhaustive
search, against the 4% target. The gradient pictures are the furthest above.

.. list-table::
   :header-rows: 1

   * - image
     - 8 bits
     - 10 bits
     - 12 bits
   * - flat
     - 1.11%
     - 1.18%
     - 1.18%
   * - gradient
     - 8.07%
     - 4.00%
     - 4.32%
   * - edges
     - 1.86%
     - 1.95%
     - 2.06%
   * - texture
     - 2.58%
     - 2.20%
     - 2.13%
   * - text
     - 2.25%
     - 2.53%
     - 2.18%
   * - noise
     - 0.66%
     - 0.62%
     - 0.66%
   * - mean
     - 2.75%
     - 2.08%
     - 2.09%

At a low QP the loss comes from the three candidates that search keeps, which are often three
neighbouring angles, and not from the coarse angle steps or the search lambda. On the gradient
image under the rule without expected bits and opening steps, a search that evaluated all 35
regular modes, or weighted the mode bits 2 to 16 times more, left the RD cost within a point of
where it was, while a decide that priced every regular mode brought it to 0.1%. Search is
therefore left as it is.
