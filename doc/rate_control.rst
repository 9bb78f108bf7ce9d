Rate control
============

Rate control sets the QP' of every CTU from an estimate based on the CTU's own complexity, corrected
by a buffer model of its slice and by the number of CTUs of the slice that fell back. It uses the
whole QP' range of the bit depth. Rate control runs in the first counts of the slot in which search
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
   * - ``X(j)``
     - complexity of CTU ``j``, below ``2^24``, as defined in Encoder algorithm, "CTU complexity"
     - search, at search count 16

When search starts CTU ``k``, reconstruct has committed CTU ``k - 3`` in the slot before and code
has coded CTU ``k - 4``. The rule therefore uses ``E`` up to CTU ``k - 4``, ``U`` and ``F`` up to CTU
``k - 3`` and ``X`` of CTU ``k``, and ``X`` and ``QP`` of CTUs ``k - 2`` and ``k - 1``, which rate control set
itself in the two slots before.

Rule
----

Complexity estimate. ``L(v)`` is the base-2 logarithm of ``v >= 1`` in eighths of an octave, taken
as ``8 x floor(log2(v))`` plus the three bits below the leading one of ``v`` (zeros below bit 0).

::

   delta(k) = L(X(k) + 1) - L(bpp16) - 16 x c
   QEu(k)   = floor(7 x delta(k) / 8) - 34 + 12 x c
   QE(k)    = clamp(QEu(k), 0, QP_MAX)

``QEu(k)`` is the same estimate before the clamp. ``X`` doubles with every bit of depth, so ``16 x c`` takes the depth out of ``delta``, and
``12 x c`` puts the depth offset of QP' back. The estimate rises by 7 QP steps for every doubling of
complexity and falls by 7 for every doubling of the target. It does not depend on the base QP'.
The slope and the constant -34 were chosen with ``make measure-slot-fill`` on the team's synthetic
images under an earlier rule, which held the QP at most 6 below ``QP_BASE``, and are kept.

Expected bits. The estimate is read the other way round to give the bits that CTU ``j`` is
expected to spend at the QP it was given. A CTU coded at ``QEu(j)`` is expected to spend ``T``, and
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
   QP(k) = clamp(Q(k), lo(k), hi(k))

Opening steps. Until the first commit report of the slice arrives, the buffer term rests on
estimates only, and a CTU of very low or very high complexity could take the QP to either end of
the range. The first three CTUs therefore start from ``QP_BASE`` and move at most 12 QP steps per
CTU, so the first CTU of a slice is coded within 12 of ``QP_BASE`` and the third within 36. From
``k = 3`` on, the QP follows the rule alone.

``Q(k)`` and ``R(k) - 12`` are signed, and both can be negative (``R(k) - 12`` is -7 for
``QP_BASE`` 5), so the limits are taken before the QP is put into its unsigned width. The
configuration check refuses a frame whose ``BASE_QP`` is above ``QP_MAX`` of its own bit depth
(Interface specification, section Frame contexts and configuration). ``R(k)`` therefore lies in 0
to ``QP_MAX`` and ``lo(k)`` never exceeds ``hi(k)``. A bit depth that drops between frames while
``BASE_QP`` stays above the new ``QP_MAX`` is refused in the same way.

There is no floor below ``QP_BASE``. Search derives its lambda
from ``QP(k)`` (Encoder algorithm, section Mode bits and search lambda), and decide, reconstruct
and code use it as the QP of the CTU, so a low QP on flat content does not move search's ranking
away from decide's. ``floor`` rounds toward minus infinity, so negative values of ``D(k)`` and
``delta(k)`` shift arithmetically. ``N(k)`` can be held at 15, because ``QE + dqb + 6 x 15`` is at
least 78 and so already above every ``QP_MAX``.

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

Without a floor, QP' 0 is a normal operating point for low-complexity content after a run of flat
CTUs. This is open (Design review, case R3-2). At QP' 0 a CTU of low-level noise can pass the 432
records or the 440 cycles of the coder and fall back, and ``dqb`` stays at -12, so several CTUs in a
row fall back. On the C model, three flat CTUs followed by noise of about 4 LSB at 12 bits make six
CTUs of each slice fall back in a row. A CTU just below 432 records can also miss the binarizer's
deadline at count 431, which is a fallback that the model does not predict. No floor per bit depth
has been shown to keep a CTU within both limits yet.

Timing
------

Search presents ``X(k)`` at search count 16. Code reports ``E`` of its CTU once, at a count that
depends on the CTU's bins (the latest is given in the architecture, section Entropy coder), so
rate control takes the running sum of ``E`` as it
stands at code count 447 and uses that copy in the next slot. Rate control forms the spend, the
plan, ``delta``, ``N`` and ``H(k)`` at search count 18, the deviation and ``QE`` at 19, and
registers ``QP(k)`` at 20. The QP is held from count 21 to the end of the slot. ``G(k)`` is formed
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
     - 49.4% to 52.9%
     - 61.9% to 64.5%
     - 18.6% to 21.1%
     - 53.1% to 54.1%
     - 0
     - 0
   * - gradient (4 rows)
     - 85.9% to 97.4%
     - 93.4% to 98.1%
     - 66.9% to 93.1%
     - 69.2% to 94.9%
     - 1.9
     - 0.1
   * - edges (4 rows)
     - 96.5% to 97.6%
     - 94.6% to 98.2%
     - 85.4% to 86.6%
     - 95.7% to 97.7%
     - 4.3
     - 0
   * - texture (4 rows)
     - 99.0% to 99.3%
     - 98.7% to 99.3%
     - 98.6% to 98.9%
     - 98.2% to 98.3%
     - 5.4
     - 4.7
   * - text (3 rows)
     - 64.9% to 65.1%
     - 71.8% to 81.2%
     - 62.1% to 64.7%
     - 68.2% to 76.8%
     - 2.8
     - 0.3
   * - noise (2 rows)
     - 90.6% to 91.4%
     - 94.2% to 94.7%
     - 95.5% to 96.9%
     - 92.4% to 92.6%
     - 4.0
     - 4.0
   * - mean over 57 slots
     - 85.9%
     - 90.1%
     - 77.6%
     - 85.1%
     -
     -
   * - largest slice against its budget
     - 99.7%
     - 99.7%
     - 99.4%
     - 99.6%
     -
     -

No slice is over its budget. The target of 95% is missed in both formats, and the points that each
image takes off the mean with every tool in 4:2:0 are:

- text, 5.5 points. The blank row codes about 100 bits at QP' 0, as described above.
- flat, 5.1 points. Two of the four CTUs of the first row have a complexity of 0 and code 11 to
  150 bits at QP' 0. The other flat CTUs spend far less than their estimate expects, the opening
  steps keep the first three CTUs of each slice within reach of ``QP_BASE``, and the commit reports
  reach only the last CTU of each 4-CTU slice.
- gradient, 1.7 points, and noise, 0.9 points. Half of the noise CTUs fall back, about 4 of 8 per
  slot, and a fallback leaves most of its CTU's target unspent. The gradient at 12 bits has no
  fallback and still fills 85.9%, so that loss comes from the QP, which stays above what the slot
  could take. We have not measured how much of it the opening steps cause.
- edges and texture, 0.8 points together.

The slope and constant of ``QE`` were chosen in 4:2:0, where chroma adds to the bits of a CTU of
the same luma complexity. In 4:0:0 a CTU spends less at the QP that ``QE`` gives, and ``G``
overestimates the bits in flight, so the QP of flat, gradient and edge content stays higher than the
slot could take. The rule has no term for the chroma format.

With the same rule ``make measure-rd-cost`` gives a mean RD cost 2.82% above the exhaustive
search, against the 4% target. The gradient pictures are the furthest above.

.. list-table::
   :header-rows: 1

   * - image
     - 8 bits
     - 10 bits
     - 12 bits
   * - flat
     - 2.37%
     - 2.56%
     - 2.52%
   * - gradient
     - 7.78%
     - 4.50%
     - 2.75%
   * - edges
     - 1.40%
     - 1.42%
     - 1.44%
   * - texture
     - 4.55%
     - 3.57%
     - 2.32%
   * - text
     - 2.49%
     - 2.43%
     - 2.09%
   * - noise
     - 2.08%
     - 2.35%
     - 2.13%
   * - mean
     - 3.45%
     - 2.81%
     - 2.21%

At a low QP the loss comes from the three candidates that search keeps, which are often three
neighbouring angles, and not from the coarse angle steps or the search lambda. On the gradient
image under the rule without expected bits and opening steps, a search that evaluated all 35
regular modes, or weighted the mode bits 2 to 16 times more, left the RD cost within a point of
where it was, while a decide that priced every regular mode brought it to 0.1%. Search is
therefore left as it is.
