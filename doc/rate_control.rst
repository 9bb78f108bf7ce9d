Rate control
============

Rate control sets the QP' of every CTU from a buffer model of its own slice and from the CTU's
complexity. It runs in the slot in which search holds CTU ``k`` and writes ``QP(k)`` into the token at
the search-to-decide handoff. Every input is named by CTU index within the slice, so the result does
not depend on input timing and the C model follows it exactly. The budget itself is guarded by the
commit check, so rate control only steers the fill and never has to be exact about it.

Inputs
------

All quantities are integers. ``k`` is the CTU column in the row, from 0 to ``W - 1``, and every sum
restarts at the first CTU of each slice.

.. list-table::
   :header-rows: 1

   * - symbol
     - meaning
     - source
   * - ``bpp16``
     - target bits per pixel in sixteenths
     - frame context
   * - ``T``
     - ``16 x bpp16``, the target of one CTU in bits (``B / W``)
     - frame context
   * - ``QP_BASE``
     - ``CFG_RATE.BASE_QP``
     - frame context
   * - ``QP_MAX``
     - ``51 + 12 x depth code``, the largest QP' of the bit depth
     - frame context
   * - ``E(j)``
     - exact bits of CTU ``j`` as counted by code
     - code, in the slot of CTU ``j``
   * - ``U(j)``
     - bound of CTU ``j`` as committed (the fallback's bound if it fell back)
     - commit, at reconstruct count 432
   * - ``X(j)``
     - complexity of CTU ``j``, below ``2^24``, as defined in Encoder algorithm, "CTU complexity"
     - search, at search count 436

When search holds CTU ``k``, reconstruct holds CTU ``k - 2`` and code holds CTU ``k - 3``. The rule
therefore uses ``E`` up to CTU ``k - 3``, ``U`` of CTU ``k - 2`` and ``X`` up to CTU ``k``.

Rule
----

Buffer term. With ``SE(m) = E(0) + ... + E(m)``, and ``SE(m) = 0`` for ``m < 0``:

::

   D(k)    = 0                                       for k < 2
   D(k)    = SE(k - 3) + U(k - 2) - (k - 1) x T       for k >= 2
   s       = 4 + floor(log2(bpp16))                   (8 for bpp16 up to 31, 9 above)
   dqb(k)  = clamp(floor(D(k) / 2^s), -12, 24)

``D`` is the spend of the slice so far, counting the last committed CTU at its bound, less the target
of the CTUs it covers. ``2^s`` is the power of two at or below ``T``, so one QP step is taken for
roughly every CTU's worth of target that the slice is ahead or behind.

Complexity term. ``lg(x) = floor(log2(x + 1))``, which lies between 0 and 24.

::

   A(1)     = X(0)
   A(k + 1) = A(k) + floor((X(k) - A(k)) / 8)        for k >= 1
   dqc(0)   = 0
   dqc(k)   = clamp(lg(X(k)) - lg(A(k)), -3, 3)      for k >= 1

``A`` is a running average of the complexity of the CTUs before ``k`` in the same slice, so a CTU
that is busier than its neighbors gets a coarser QP and a flat one a finer QP.

Result:

::

   QP(k) = clamp(QP_BASE + dqb(k) + dqc(k), 0, QP_MAX)

``floor`` rounds toward minus infinity, so negative values of ``D(k)`` and of ``X(k) - A(k)`` shift
arithmetically. Until the handoff, tokens carry ``QP_BASE``, and only decide, reconstruct and code
use the QP.

Timing
------

The three inputs of CTU ``k`` arrive in the same slot, because search of ``k``, reconstruct of
``k - 2`` and code of ``k - 3`` run in lockstep. Code must report ``E`` at code count 444 at the
latest. Rate control forms the spend at search count 445 from the reports it has registered, the
deviation and the complexity step at 446, and drives ``QP(k)`` at 447, when the sequencer copies it
into the token that decide receives. For ``k < 3`` the ``E`` reports it sees belong to the
previous row and are ignored, and likewise ``U`` for ``k < 2``.

Rows of consecutive slices overlap in the pipeline, so every input is matched to its slice by the
token of the reporting stage. The checker asserts that the ``E`` and ``U`` it uses are those of CTUs
``k - 3`` and ``k - 2`` of the same row and frame context.
