Search and decide stages
~~~~~~~~~~~~~~~~~~~~~~~~

Search (``bly_search_stage``) and decide (``bly_decide_stage``) take the encoder's decisions from
original samples and the reconstructed row above, as the Encoder algorithm defines them. Neither
stage is in the CTU-to-CTU loop, so both run every block of a CTU independently and need no result
of the previous CTU except, in decide, its context snapshot.

Both stages issue their work at fixed counts that depend on nothing but the tool switches of the
frame context. A result that is not ready at its scheduled count is a design error, which the
stage checkers (``bly_search_checker``, ``bly_decide_checker``) report.

Ports
^^^^^

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - type
     - meaning
   * - ``seq_search_slot``, ``seq_decide_slot``
     - in
     - ``bly_slot_t``
     - slot of each stage
   * - ``ctrl_all_frame_ctx``
     - in
     - ``bly_frame_ctx_t [2]``
     - frame contexts, the entry named by the token is used
   * - ``ctubuf_search_entry``, ``ctubuf_decide_entry``
     - in
     - ``bly_ctu_samples_t``
     - original samples of the CTU, stable through the slot
   * - ``nbr_search_above``, ``nbr_decide_above``
     - in
     - ``bly_above_t``
     - reconstructed row above, valid from ``NBR_READY_COUNT`` (24)
   * - ``search_decide_cand_valid``, ``search_decide_cand``
     - search out
     - ``bly_cand_set_t``
     - final candidate set, one cycle at search count 447
   * - ``search_rc_complexity_valid``, ``search_rc_complexity``
     - search out
     - ``logic [23:0]``
     - CTU complexity, one cycle at search count 436
   * - ``ec_decide_ctx_states``
     - in
     - ``bly_ctx_states_t``
     - context snapshot, sampled at decide count 0
   * - ``decide_recon_decision``
     - decide out
     - ``bly_decision_t``
     - decision of the CTU in reconstruct, stable through its slot

Candidate and decision buffers
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

Both buffers are double-buffered in flops. Search builds the candidate set of CTU ``k`` in its own
working registers and presents it at count 447. The candidate buffer (``bly_cand_buffer``) takes it
in that cycle and holds it through decide's slot of CTU ``k``, while search fills its working
registers for CTU ``k + 1``. The decision buffer (``bly_decision_buffer``) works the same way between
decide and reconstruct. Neither buffer loads in a slot without a token, so a gap in the token stream
leaves the last record in place.

Search schedule
^^^^^^^^^^^^^^^

The search has two lanes that share only the candidate lists. The predictor lane runs planar, DC
and the angles through the predictor and the Hadamard unit at 64 samples per cycle, which is four
4x4 blocks, one 8x8 block or four rows of the 16x16 block. The MIP lane runs the MIP engine at 128
MACs per cycle with its own Hadamard unit. The table is the worst case, MIP enabled.

.. list-table::
   :header-rows: 1

   * - counts
     - predictor lane
     - MIP lane
     - other
   * - 0 to 23
     - idle, row above not yet valid
     - idle
     - complexity from the original samples
   * - 24 to 155
     - step 1 (planar, DC, nine coarse angles) at 4x4, then 8x8, then 16x16
     - MIP modes at 4x4, then 8x8, then 16x16
     -
   * - 156 to 179
     - step 2 (two angles) at each level
     -
     -
   * - 180 to 203
     - step 3 (two angles) at each level
     -
     -
   * - 204 to 211
     - chroma modes on Cb and Cr
     -
     -
   * - 391
     -
     - last MIP product (47,104 MACs from count 24)
     -
   * - 420
     - every candidate list final
     -
     -
   * - 436
     -
     -
     - complexity to rate control
   * - 447
     -
     -
     - candidate set to the candidate buffer

Steps 2 and 3 of a level depend on the previous step of the same level. Because the levels run in
the order 4x4, 8x8, 16x16 within each step, every result that a step needs is at least 20 cycles old
when it is issued, more than the lane's pipeline depth.

Decide schedule
^^^^^^^^^^^^^^^

Decide has a predictor at 16 samples per cycle, the forward and inverse transforms at 16 samples
per cycle and eight trellis engines. The 16x16 candidates go first because they have the longest
trellis runs. The table is the worst case, with MIP, MTS and dependent quantization enabled.

.. list-table::
   :header-rows: 1

   * - counts
     - work
   * - 0 to 23
     - snapshot sampled, rate tables ``rho0`` and split and cbf costs computed
   * - 24 to 71
     - predictions of the three 16x16 candidates
   * - 24 to 210
     - forward transforms of every candidate with every enabled MTS pair, 16x16 first
   * - 72 to 191
     - predictions of the 8x8, 4x4 and chroma candidates
   * - 80 to 340
     - 16x16 trellis runs, 128 cycles each on engines 0 to 2
   * - 100 to 330
     - 8x8, 4x4 and chroma trellis runs on engines 3 to 7
   * - 360
     - every candidate cost final
   * - 380
     - partition and chroma choice
   * - 447
     - decision to the decision buffer

The current RTL implements the DC, DCT-II and scalar subset that the Encoder algorithm lists.
Both stages request the 21 DC predictions from count 24 in the work order 20, 16 to 19, 0 to 15.
The predictor, transforms and quantizer move 16 samples per beat in raster order inside the block,
so a 4x4 block is one beat, an 8x8 block four beats and the 16x16 block sixteen beats. The 48 beats
of a CTU therefore have fixed numbers, and the CTU position of every lane of every beat is a
constant. Predictions are stored under their beat number, and the original samples are selected
by the same constant map, so no sample is addressed through a computed index. The Hadamard unit of search already takes 64 samples
per cycle, while its predictor runs at 16, which is enough for DC alone.

.. list-table::
   :header-rows: 1

   * - counts
     - search
     - decide
   * - 0
     - search lambda
     - snapshot costs and lambda
   * - 0 to 3
     - complexity jobs on the original samples
     -
   * - 1 to 2
     -
     - ``rho0`` table and split flag costs
   * - 24
     - first prediction request
     - first prediction request
   * - 32
     -
     - residual beats into the forward transform as their predictions land
   * - 200 to 211
     - Hadamard jobs of the three levels
     -
   * - 299
     -
     - every TU rated and measured (asserted at 300)
   * - 300 to 324
     -
     - block costs, one per cycle through a four-register pipeline
   * - 327 to 334
     -
     - partition choice, one addition per count
   * - 335
     -
     - decision record final
   * - 436
     - complexity to rate control
     -
   * - 447
     - candidate set to the candidate buffer
     - decision to the decision buffer

Block costs are 64 bits wide. Every addition of two costs has a register of its own, and the
product of lambda and the rate is split into two halves of the rate, so no multiplier is wider
than 29 by 11 bits. The inverse transform holds its input for a few cycles between TUs of
different sizes, so the dequantized beats wait in a 32-entry queue in front of it. Its fill is
asserted empty by count 300.

Checkers
^^^^^^^^

The checkers are bound to the stages and assert:

- the candidate set and the complexity are presented only at counts 447 and 436 of a slot with a
  token,
- every prediction has returned by search count 200 and every Hadamard result by count 220,
- every luma candidate list is sorted by cost, so empty entries come last,
- every TU of decide is rated and measured by count 300 and the inverse transform never stalls,
- the decision record holds no mode or MTS entry at a position that starts no CU.
