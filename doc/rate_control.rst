Rate control
============

Rate control sets the QP' of every CTU from an estimate based on the CTU's own complexity, corrected
by a buffer model of its slice and by the number of CTUs of the slice that fell back. The QP never
falls more than 6 below ``QP_BASE``. Rate control runs in the slot in which search holds CTU ``k``
and writes ``QP(k)`` into the token at the search-to-decide handoff. Every input is named by CTU
index within the slice, so the result does not depend on input timing and the C model follows it
exactly. The budget itself is guarded by the commit check, so rate
control only steers the fill and never has to be exact about it.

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
     - target bits per pixel in sixteenths, so one CTU has a target of ``16 x bpp16`` bits
     - frame context
   * - ``QP_BASE``
     - ``CFG_RATE.BASE_QP``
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
     - search, at search count 436

When search holds CTU ``k``, reconstruct holds CTU ``k - 2`` and code holds CTU ``k - 3``. The rule
therefore uses ``E`` up to CTU ``k - 3``, ``U`` and ``F`` up to CTU ``k - 2`` and ``X`` of CTU ``k``.

Rule
----

Complexity estimate. ``L(v)`` is the base-2 logarithm of ``v >= 1`` in eighths of an octave, taken
as ``8 x floor(log2(v))`` plus the three bits below the leading one of ``v`` (zeros below bit 0).

::

   delta(k) = L(X(k) + 1) - L(bpp16) - 16 x c
   QE(k)    = clamp(floor(7 x delta(k) / 8) - 34 + 12 x c, 0, QP_MAX)

``X`` doubles with every bit of depth, so ``16 x c`` takes the depth out of ``delta``, and
``12 x c`` puts the depth offset of QP' back. The estimate rises by 7 QP steps for every doubling of
complexity and falls by 7 for every doubling of the target. It does not depend on ``QP_BASE``. The
slope and the constant -34 were chosen with ``make measure-slot-fill`` on the team's synthetic
images, where ``QP_BASE`` is 32 plus the depth offset.

Buffer term. With ``SE(m) = E(0) + ... + E(m)``, and ``SE(m) = 0`` for ``m < 0``:

::

   D(k)   = 0                                              for k < 2
   D(k)   = SE(k - 3) + U(k - 2) - (k - 1) x 15 x bpp16    for k >= 2
   s      = 3 + floor(log2(bpp16))                         (7 for bpp16 up to 31, 8 above)
   dqb(k) = clamp(floor(D(k) / 2^s), -12, 24)

``D`` is the spend of the slice so far, counting the last committed CTU at its bound, less the plan
for the CTUs it covers. We plan each CTU at 15/16 of its target because a bound is about 10% above
the exact bits, and a slice that runs at its full target reaches its end with no room to commit
the last CTUs in the normal mode. ``2^s`` lies between a quarter and half of a CTU's target, so
``dqb`` takes two to four QP steps for every CTU's worth of target that the slice is ahead.

Fallback term. ``N(k)`` is the number of fallback CTUs among CTUs 0 to ``k - 2`` of the slice, and
``N(k) = 0`` for ``k < 2``.

::

   dqf(k) = 6 x N(k)

A fallback CTU is committed at its small bound, so it pulls ``D`` down and the buffer term alone
would lower the QP after it. The CTU fell back because its normal bound did not fit, so the QP must
rise instead, and ``dqf`` raises it by one doubling of the step for every fallback and keeps it
there for the rest of the slice.

Result:

::

   QP(k) = clamp(QE(k) + dqb(k) + dqf(k), max(QP_BASE - 6, 0), QP_MAX)

Search ranks its candidates with the lambda of ``QP_BASE``, and its decisions move away from the
exhaustive search quickly as the QP falls below that. With ``make measure-rd-cost`` the synthetic
gradient came out 10% to 13% above the exhaustive search with the floor at ``QP_BASE - 12``, and 4% to
5% with the floor at ``QP_BASE - 6``, where the mean over all images is 2.47%. The QP is therefore
held at most 6 below ``QP_BASE``.

``floor`` rounds toward minus infinity, so negative values of ``D(k)`` and ``delta(k)`` shift
arithmetically. Until the handoff, tokens carry ``QP_BASE``, and only decide, reconstruct and code
use the QP. ``N(k)`` can be held at 15, because ``QE + dqb + 6 x 15`` is at least 78 and so
already above every ``QP_MAX``.

Timing
------

The inputs of CTU ``k`` arrive in the same slot, because search of ``k``, reconstruct of ``k - 2``
and code of ``k - 3`` run in lockstep. Code must report ``E`` at code count 444 at the latest.
Rate control forms the spend, the plan, ``delta`` and ``N`` at search count 445 from the reports it
has registered, the deviation and ``QE`` at 446, and drives ``QP(k)`` at 447, when the sequencer
copies it into the token that decide receives. For ``k < 3`` the ``E`` reports it sees belong to
the previous row and are ignored, and likewise ``U`` and ``F`` for ``k < 2``.

Rows of consecutive slices overlap in the pipeline, so every input is matched to its slice by the
token of the reporting stage. The checker asserts that the ``E`` and ``U`` it uses are those of CTUs
``k - 3`` and ``k - 2`` of the same row and frame context.

Measured fill
-------------

``make measure-slot-fill`` codes each synthetic image at 8, 10 and 12 bits at 2 bits per pixel
with ``QP_BASE`` at 32 plus the depth offset, once with every tool and once with the first-release
tools that the stages run today. The fill is the payload over the budget, averaged over slots.

.. list-table::
   :header-rows: 1

   * - image
     - every tool
     - first release
   * - flat (2 rows)
     - 30% to 31%
     - 53%
   * - gradient (4 rows)
     - 7%
     - 9%
   * - edges (4 rows)
     - 96% to 97%
     - 97% to 98%
   * - texture (4 rows)
     - 96%
     - 96% to 97%
   * - text (3 rows)
     - 65%
     - 66%
   * - noise (2 rows)
     - 86% to 93%
     - 95% to 96%
   * - mean over 57 slots
     - 65.1%
     - 68.8%
   * - largest slice against its budget
     - 99.6%
     - 99.3%

No slice is over its budget. The target of 95% is missed for these reasons:

- The flat and gradient images would need a QP far below ``QP_BASE - 6`` to reach their budget.
  Without the floor the same rule measured 87.1% with every tool and 90.4% with the first-release
  tools, but ``make measure-rd-cost`` then gave a mean RD cost 5.1% above the exhaustive search,
  against the 4% target.
- The third row of the text image holds 8 white lines and 8 lines of padding. It codes 100 to 220
  bits against 6,656 at any QP, so even with every other slot full the mean could not reach 95%.

A search lambda that follows the QP of the previous CTU would remove the first limit. It is a change
to search and to the schedule of rate control, and it has not been made.
