Search and decide stages
^^^^^^^^^^^^^^^^^^^^^^^^

Search (``bly_search_stage``) and decide (``bly_decide_stage``) take the encoder's decisions from
original samples and the reconstructed row above, as the Encoder algorithm defines them. Neither
stage is in the CTU-to-CTU loop, so both run every block of a CTU independently and need no result
of the previous CTU except, in decide, its context snapshot.

Both stages issue their work at fixed counts that depend on nothing but the tool switches of the
frame context. A result that is not ready at its scheduled count is a design error, which the
stage checkers (``bly_search_checker``, ``bly_decide_checker``) report.

Ports
"""""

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
   * - ``fetch_search_row_valid``, ``fetch_search_row``
     - in
     - ``bly_ctu_row_t``
     - one row of a CTU buffer entry from fetch, written into search's own copy
   * - ``fetch_decide_row_valid``, ``fetch_decide_row``
     - in
     - ``bly_ctu_row_t``
     - one row of a CTU buffer entry from fetch, written into decide's own copy
   * - ``nbr_search_above``, ``nbr_decide_above``
     - in
     - ``bly_above_t``
     - reconstructed row above, valid from ``NBR_READY_COUNT`` (24)
   * - ``search_decide_cand_valid``
     - search out
     - logic
     - one block's list, block ``b`` at search count ``CAND_WRITE_COUNT`` + ``b`` (424 to 444)
   * - ``search_decide_cand_block``
     - search out
     - ``logic [BLOCK_ID_W-1:0]``
     - block number ``b`` of the list
   * - ``search_decide_cand_list``
     - search out
     - ``bly_cand_list_t``
     - the block's three luma candidates, sorted by cost
   * - ``search_decide_cand_chroma``
     - search out
     - ``bly_chroma_mode_e [CANDS_PER_BLOCK-1:0]``
     - the CTU's chroma candidates, repeated on every write
   * - ``search_rc_complexity_valid``, ``search_rc_complexity``
     - search out
     - ``logic [23:0]``
     - CTU complexity, one cycle at search count 16
   * - ``rc_search_qp``
     - search in
     - ``logic [QP_W-1:0]``
     - QP of the CTU, read for the search lambda at search count 21
   * - ``ec_decide_ctx_states``
     - in
     - ``bly_ctx_states_t``
     - context snapshot, sampled at decide count 0
   * - ``decide_recon_decision``
     - decide out
     - ``bly_decision_t``
     - decision of the CTU in reconstruct, stable through its slot

Candidate and decision buffers
""""""""""""""""""""""""""""""

The candidate buffer (``bly_cand_buffer``) sits in decide and holds the lists of two CTUs in two
halves. Each half is its own ``bly_sram_1r1w`` of 21 words of 120 bits (2,520 bits, a flop
register file), addressed by block, plus a 9-bit chroma list in flops. Search writes the lists of
CTU ``k + 1`` into one half, one block per cycle at its counts 424 to 444, while decide reads the
lists of CTU ``k`` from the other half.

- The write of block 20 completes a half, so the write half toggles and the completed half becomes
  the ready half.
- Decide takes the ready half as its read half at count 0 of its slot and keeps it through the
  slot, so the writes of the next CTU at counts 424 to 444 never touch it.
- A read presents a block index and returns the list one cycle later. The chroma list of the read
  half is always visible.
- Reset sets the write half to 0 and the ready and read halves to 1.

The decision buffer (``bly_decision_buffer``) is a flop register that takes the decision record at
decide count 447 and holds it through reconstruct's slot of the same CTU. Neither buffer loads in a
slot without a token, so a gap in the token stream leaves the last record in place.

Search schedule
"""""""""""""""

The search runs planar, DC, the 33 angles and the four chroma modes through the predictor lane
(``bly_search_lane``), one Hadamard unit (``bly_satd``) and the lists (``bly_search_lists``), as
section Search and decide with every tool describes them. The MIP lane (``bly_search_mip``,
``bly_search_mip_cost`` and a second ``bly_satd``) runs beside them, and its counts are given once,
in section Search MIP lane of that chapter. The table below does not repeat them. Every count is
fixed and does not depend on the tool switches.

.. list-table::
   :header-rows: 1

   * - counts
     - work
   * - 0 to 5
     - originals read from the copy as ``PLANE_BEAT8`` words (luma regions 0 to 3, Cb, Cr), written
       into the lane's original store at 2 to 7
   * - 0 to 23
     - left-column words read (luma rows 0 to 15, then Cb and Cr rows 0 to 7), registered at 1 to
       24
   * - 3 to 6
     - the four luma words through the Hadamard unit with a zero prediction, for the complexity
   * - 6 to 11
     - reference runs read (rows 3, 7, 11, then columns 3, 7, 11), registered at 8 to 13
   * - 16
     - complexity to rate control
   * - 20 to 22
     - QP from rate control at 20, search lambda at 21, mode bit costs at 22
   * - 24 to 222
     - the lane's requests: step 1 at 4x4, 8x8 and 16x16, then steps 2 and 3 and the chroma modes
   * - 240
     - the four chroma costs sorted into the chroma list
   * - 253
     - last Hadamard result
   * - 255
     - last regular result in the lists
   * - 421 to 441
     - list of block ``b`` read at ``421 + b`` and merged
   * - 424 to 444
     - candidate lists to the candidate buffer, one block per cycle

The lane's requests, its job order and the list update counts are those of sections Search
predictor lane and Search lists. The lane reads the best angle of a block two counts before the
request, so step 2 of block 20 at 183 sees ``a1``, written at 181, and step 3 at 220 sees ``a2``,
written at 218. The lists checker asserts both counts.

The first request is at 24, when the row above from the line store becomes valid. A luma reference
is selected from the six runs, the left column and the row above by the constant map of
``run_reference``, the same map that decide uses. A chroma reference is the Cb or Cr row above
and the original chroma left column. Neither costs a copy read after count 23.

Decide in the third release
"""""""""""""""""""""""""""

Decide predicts the first candidate of every block, which can be any regular mode or, with
``mip_en`` set, a MIP mode, and prices it with DCT-II and the scalar quantizer or, with ``dq_en``
set, the trellis. The rate of the block is ``16 x b(m) + Rr``, with ``b(m)`` of the candidate's
mode and block size (2 for planar, 3 for DC, 6 for an angle, and 6 at 4x4 and 5 at 8x8 and 16x16
for MIP). With ``mts_en`` set in the frame context the rate of a TU with a nonzero level also
carries ``16 x mb(0)``, which is 16, because MTS counts as enabled although decide uses pair 0
only. This holds for luma TUs of every size, 4x4 included, and an all-zero TU carries no MTS term.
The decision's chroma mode is the first chroma candidate, which decide does not price.
Reconstruct and the coder take every mode, so the decision needs nothing else.

``bly_decide_rate`` forms ``Rr`` and the MTS term together. The MTS term is one bit above the
constant ``32n`` of its last stage, so it adds no adder and no count, and ``bly_decide_cost`` adds
``16 x b(m)`` as before.

Decide schedule
"""""""""""""""

The worst case of decide is a 4:2:0 CTU with MIP, MTS and dependent quantization enabled and full
candidate lists: three luma candidates for each of the 21 blocks and three chroma candidates. Every
count below is fixed, because the trellis visits every position of a TU and no step depends on a
sample value or on QP. A CTU of 12-bit white noise at 1 bpp therefore runs exactly the same counts
as a flat CTU at 3 bpp, and the table holds for both.

.. list-table::
   :header-rows: 1

   * - work
     - TUs
     - trellis pairs per TU
     - engine slot cycles per TU
   * - 16x16 luma candidates
     - 3
     - 128
     - 256
   * - 8x8 luma candidates
     - 12
     - 32
     - 64
   * - 4x4 luma candidates
     - 48
     - 8
     - 16
   * - chroma candidates, Cb and Cr
     - 6
     - 32
     - 64

Every luma candidate is transformed with the five MTS pairs and quantized once, with the pair of
lowest ``M(p)``. The trellis work is 2,688 slot cycles, against 7,168 in the eight engines (16
slots) over a slot, so the engines are 37.5% occupied. The count of engines is set by the 16x16
chain, not by the total. Every tool set and 4:0:0 run the counts of this worst case, so a mode
with fewer tools leaves engines idle instead of finishing early.

The engine advances two positions per cycle, one pair of each of its two interleaved TUs, so a
TU advances one position per cycle. The requirements describe the engines as stepping one
coefficient per cycle across two interleaved TUs, which gives a 16x16 TU 512 cycles and cannot fit
a slot, so the engine departs from that figure.

The 16x16 chain
'''''''''''''''

A 16x16 candidate holds one engine slot for its whole forward pass, and its levels leave the
engine about 50 cycles after its last step. The chain of the third 16x16 candidate is therefore the
critical path of the stage. The table counts it with the latencies stated in Predictor,
transforms and quantizer, with the predictor at 64 samples per cycle and five forward transforms
at 64 lanes, and with every 16x16 candidate a MIP mode. A MIP request holds the predictor for its
table rows plus one, so the 16x16 requests are 13 cycles apart. The last two columns are the
engine with the two-position step and with the four-position step.

.. list-table::
   :header-rows: 1

   * - step
     - cycles, two positions per step
     - ends at count
     - cycles, four positions per step
     - ends at count
   * - third 16x16 request (24 + 2 x 13)
     -
     - 50
     -
     - 50
   * - MIP prediction latency and four beats
     - 16 + 4
     - 69
     - 16 + 4
     - 69
   * - forward transforms, last coefficient beat
     - 13 + 4
     - 86
     - 13 + 4
     - 86
   * - sum of magnitudes of four beats, five ``M(p)`` compared, first step read
     - 8
     - 94
     - 8
     - 94
   * - 128 pairs or 64 quads on one slot
     - 254
     - 348
     - 126
     - 220
   * - step latency, end state and traceback of 16 groups
     - 51
     - 399
     - 53
     - 273
   * - dequantizer at 64 lanes
     - 7
     - 406
     - 7
     - 280
   * - coefficient error, square, group sum, ``Dt`` and ``J``
     - 11
     - 417
     - 11
     - 291
   * - block cost, partition and chroma choice, decision record
     - 15
     - 432
     - 15
     - 306

Decide prices every candidate by its distortion in the transform domain, so the chain has no
inverse transform and no reconstruction. With the two-position step it ends at 432, 15 counts
before the handoff. With the four-position step (``STEP_POSITIONS`` 4) it ends at 306, so we
propose that step for decide. It halves the trellis work to 1,344 slot cycles, and the engines are
about 19% occupied. A faster MIP issue in the predictor would move the whole chain earlier but is
not needed.

The worst-case schedule still rests on a 64-lane datapath that is not yet specified, so we take
none of it into the RTL. It stays the target for the full tool set and is not claimed by the
current RTL. Dependent quantization at the DC subset has a schedule of its own, given below.

What the worst case needs besides the engines
'''''''''''''''''''''''''''''''''''''''''''''

- A 64-lane forward transform with its ready rule across size changes, and a 64-lane dequantizer.
- A coefficient store per engine. The five pairs of a candidate stay in flops until ``M(p)`` is
  known, and the chosen pair is copied into a ``bly_sram_1r1w`` of 64-lane words in front of the
  engine that takes the TU. A 4x4 group never crosses a four-row beat, so one word gives both
  positions of a pair.
- A level queue per engine, drained into the dequantizer in the order of the constant table. A
  64-lane beat of a 16x16 TU is complete only when its last group has left the engine.
- The constant table of engine slots, built on the measured TU periods (12 cycles for a 4x4 TU
  back to back with four positions per step, and a wait for the bank after a 16x16 TU on the same
  slot), and the turn aligned at count 0.
- Rate tables in reconstruct, which runs CTU ``k`` while decide builds the set of ``k + 1``. The
  snapshot travels with the decision record and reconstruct has a ``bly_trellis_rates`` of its
  own, valid at count 20.

The chain table above counts the MIP hold of the three 16x16 requests only. ``bly_pred`` holds the
request after a MIP block for one cycle per table row plus one, so a CTU whose 63 luma candidates
are all MIP adds 159 cycles (96 rows and one more per block) to its requests. The schedule of
section Search and decide with every tool takes that hold into its request counts (its section
Predictors and MIP table reads), and the current RTL does the same on the first candidate, as
section Prediction requests and residual reads below gives.

The current decide RTL prices the first candidate of each block with DCT-II and either quantizer,
in the work order 20, 16 to 19, 0 to 15, at the fixed request counts of section Prediction
requests and residual reads. The predictor, transforms and quantizer move 16 samples per beat in
raster order inside the block, so a 4x4 block is one beat, an 8x8 block four beats and the 16x16 block sixteen beats. The 48 beats
of a CTU therefore have fixed numbers, and the CTU position of every lane of every beat is a
constant. The Hadamard unit of search already takes 64 samples per cycle, while its predictor runs
at 16, which is enough for DC alone.

.. list-table::
   :header-rows: 1

   * - counts
     - search
     - decide
   * - 0
     -
     - snapshot costs and lambda, read half of the candidate buffer
   * - 0 to 3
     - complexity reads of the originals, jobs at 2 to 5, total final at 12
     -
   * - 0 to 15
     - left column reads
     -
   * - 0 to 5
     -
     - reference runs read from the CTU copy
   * - 0 to 15
     -
     - original left column read, one row per cycle
   * - 1 to 2
     -
     - ``rho0`` table and split flag costs
   * - 16
     - complexity to rate control
     -
   * - 20 to 83
     - reference reads, two per block
     -
   * - 21 to 22
     - search lambda of the QP from rate control, DC bit cost
     -
   * - 23
     -
     - candidate list of block 20 read
   * - 24
     - first prediction request
     -
   * - 24 to 86
     - prediction requests
     -
   * - 25 to 123
     -
     - prediction requests, one per block at its count of ``REQUEST_COUNT``
   * - 42 to 133
     -
     - original and predicted beats read at their counts of ``BEAT_READ_COUNT``
   * - 198 to 209
     - Hadamard reads, jobs of the three levels at 200 to 211
     -
   * - 347
     -
     - every TU rated and measured with ``dq_en`` set (``LAST_MEASURE_COUNT``)
   * - 362
     -
     - ``COST_COUNT``, every TU asserted done
   * - 363 to 387
     -
     - block costs, one per cycle through a five-register pipeline
   * - 389 to 396
     -
     - partition choice, one addition per count
   * - 397
     -
     - decision record final
   * - 421 to 441
     - SATD reads, one block per cycle
     -
   * - 424 to 444
     - candidate lists to the candidate buffer
     -
   * - 447
     -
     - decision to the decision buffer

Prediction requests and residual reads
''''''''''''''''''''''''''''''''''''''

Decide's predictor (``bly_pred`` in ``bly_block_pred``) gives the first beat of a regular mode 7
counts after it takes the request. A MIP mode first reads its ``R`` table rows of 64 weights (1 at
4x4, 2 at 8x8 and 8 at 16x16), so its first beat leaves ``R + 1`` counts later, and the predictor
holds the next request for ``B + R + 1`` counts instead of ``B`` for a block of ``B`` beats. The
first candidate of any block can be a MIP mode, so we place every request at the count that a MIP
request would need at that block, whatever the mode of the candidate. The counts are in
``REQUEST_COUNT`` of ``bly_decide_pkg``, which derives them from the hold.

.. list-table::
   :header-rows: 1

   * - blocks
     - request taken
     - next request after
     - first beat stored, MIP
     - first beat stored, regular mode
   * - 20
     - 25
     - 25
     - 41
     - 32
   * - 16 + i
     - 50 + 7i
     - 7
     - 60 + 7i
     - 57 + 7i
   * - b (4x4)
     - 78 + 3b
     - 3
     - 87 + 3b
     - 85 + 3b

The spacing equals the predictor's own hold after a MIP block, so the predictor is ready at every
request count in every mode. A regular mode or a MIP mode after a regular one leaves its beats in
the prediction store early, and they wait there.

The residual reader reads beat ``j`` from the CTU copy and the prediction store at count
``BEAT_READ_COUNT[j]``, and the beat enters the forward transform three counts later. The package
builds that table from a CTU in which every first candidate is MIP: beat ``j`` is read in the count
after its MIP beat is stored, one count after beat ``j - 1``, and not before the forward transform's
ready rule takes it (``2 B - B'``, section Dependent quantization at the DC subset). The reads do
not move with the modes, so every later count of the stage is fixed.

.. list-table::
   :header-rows: 1

   * - blocks
     - beats
     - read
     - into the forward transform
     - last coefficient beat
   * - 20
     - 0 to 15
     - 42 to 57
     - 45 to 60
     - 101
   * - 16 + i
     - 16 + 4i to 19 + 4i
     - 82 + 4i to 85 + 4i
     - 85 + 4i to 88 + 4i
     - 105 + 4i
   * - b = 0 to 8
     - 32 + b
     - 104 + b
     - 107 + b
     - 118 + b
   * - b = 8 to 15
     - 32 + b
     - 88 + 3b
     - 91 + 3b
     - 102 + 3b

Block 16 waits 25 counts behind the last beat of block 20 and block 0 waits 7 behind block 19 for
the ready rule, so the MIP hold costs those blocks less than it costs the predictor. From block 8
on the 4x4 beats follow their requests. Against the schedule of regular modes alone, block 20 and
the 8x8 blocks enter the transform 9 counts later, block 0 9 counts later and block 15 23 counts
later.

The counts hold for every CTU with a MIP candidate at any block for these reasons:

- Every count is taken for a MIP mode at every block, the longest hold of each size. A transposed
  mode or another matrix of the same size reads the same number of rows.
- Bit depth, QP, ``dq_en`` and ``mts_en`` change no latency of the predictor, the forward
  transform, the quantizers or the engines, and decide prices luma only, so 4:2:0 and 4:0:0 run
  the same counts.
- The work order and the size of every block are constants.

``bly_decide_checker`` asserts that every request is taken at its count with the predictor ready,
that every beat is stored before its read and read at its count, and that every beat enters the
forward transform three counts after its read.

Dependent quantization at the DC subset
'''''''''''''''''''''''''''''''''''''''

With ``dq_en`` set in the frame context, the levels of decide's 21 luma TUs come from the trellis
of the Encoder algorithm instead of the scalar quantizer. The subset has one candidate per block
and prices no chroma, so the trellis work of a CTU is 192 quads: 64 for the 16x16 TU, 64 for the
four 8x8 TUs and 64 for the sixteen 4x4 TUs. The 16x16 TU alone holds a slot for 128 cycles, and a
single engine would need about 256 cycles on each slot, which ends past the cost deadline. Decide
therefore has two engines (``bly_trellis_engine`` with ``STEP_POSITIONS`` 4) in a new module,
``bly_decide_trellis``, and gives each of the four slots about 128 cycles of work.

Every slot has a feed that follows a constant table (``TRELLIS_FEED`` in ``bly_decide_pkg``). A
feed reads one coefficient group of its TU every eight counts, from the last group in scan order
down to group 0, and presents the group's four quads on the next four turns of its slot. Quad ``m``
of a TU is presented at ``first read + 3 + 2m``. Both engines are aligned at count 0, so slot 0
presents at odd counts and slot 1 at even counts.

.. list-table::
   :header-rows: 1

   * - feed
     - engine, slot
     - blocks, in order
     - first group read
     - TU period
     - first quad of TU ``i``
     - last quad of TU ``i``
     - levels stored by
   * - 0
     - 0, 0
     - 20
     - 102
     - 128
     - 105
     - 231
     - 284
   * - 1
     - 0, 1
     - 16 to 19
     - 107
     - 32
     - 110 + 32i
     - 140 + 32i
     - 169 + 32i
   * - 2
     - 1, 0
     - 0 to 7
     - 120
     - 16
     - 123 + 16i
     - 129 + 16i
     - 176 + 16i
   * - 3
     - 1, 1
     - 8 to 15
     - 127
     - 16
     - 130 + 16i
     - 136 + 16i
     - 183 + 16i

The last column is the latest count in which the TU's last level group is written. It adds the
longest drain that ``make unit-trellis`` measures for the four-position step (53 cycles for a
16x16 TU, 29 for an 8x8 TU and 47 for a 4x4 TU) to the last quad. The 8x8
period of 32 equals the measured back-to-back period, and the 4x4 period of 16 is above the
measured 12. The first reads are set by the coefficients:

.. list-table::
   :header-rows: 1

   * - blocks
     - last coefficient beat written, at most
     - first group read
   * - 20
     - 101
     - 102
   * - 16 + i
     - 105 + 4i
     - 107 + 32i
   * - b = 0 to 7
     - 118 + b
     - 120 + 16b
   * - 8 + i
     - 126 + 3i
     - 127 + 16i

The residual beats enter the forward transform at the fixed counts of section Prediction requests
and residual reads. The last residual beat of block 20 is at 60, and
a TU's last coefficient beat follows its last residual beat by ``fwd_xform_latency`` plus ``B -
1``, which is ``9 + 2B``. The package derives every first read from these counts. The first read
of a feed is the first count of its slot's parity (even for slot 0, odd for slot 1) after the last
coefficient beat of each of its TUs, less the TU's offset of ``i`` periods in the feed. Block 16
sets the read of feed 1, block 0 that of feed 2 and block 8 that of feed 3, and the later TUs of
each feed are read further behind their coefficients. The checker asserts every first read
against the coefficient beats written.

Decide's forward transform is built with ``FEEDS_INVERSE`` clear, so its ready rule is the
``2 B - B'`` of the transpose stores alone (Predictor, transforms and quantizer, section Latency
and ready). Decide has no inverse transform, and the ``4 B - 3 B'`` rule would delay block 16 by
24 counts and every later TU with it.

Stores
''''''

The trellis needs the whole TU before its first quad, because coding starts at the last position,
and it reads the TU by coefficient groups while the transform writes it by beats. The coefficient
store is therefore a ``bly_plane_ram`` of 16 lanes with one 16x16 plane per partition level (3
planes of 16 rows, magnitudes of 16 bits). Each beat is written as it leaves the forward
transform, at ``BEAT_ADDRESS`` of its beat number (a row, an 8x8 beat or a 4x4 block), so every TU
sits at its CTU position. A feed reads a group as one ``PLANE_BLOCK4`` access. The store has one
read port, and the four feeds read at counts that differ modulo 8 (the first reads are 6, 3, 0 and
7 modulo 8), so no two reads meet. The package stops the elaboration if two of its derived first
reads share a residue. A sign store of the same shape and one bit per lane keeps the
coefficient signs for the levels.

Each engine returns one group per cycle, with the level magnitude and the quantizer state of its
16 positions. The groups are written at their CTU positions into a level store per engine, a
``bly_plane_ram`` of 17-bit lanes. Engine 0 has the 16x16 and 8x8 planes, engine 1 the 4x4 plane.
Every bank of the four stores holds at most 48 words, so the wrappers build them in flops (12,288
bits of coefficients, 768 of signs and 13,056 of levels and states).

Levels to the dequantizer
'''''''''''''''''''''''''

A level reader reads beat ``j`` of the work order from the level store and the sign store at count
``LEVEL_READ_COUNT + j`` (285 + ``j``) and presents it three counts later to the dequantizer, with
its sign, its Q1 flags (state 2 or 3) and the state group of every lane. The dequantizer runs with
``dq_en`` set, and the distortion takes the coefficients of each beat from the coefficient park as
in the scalar path. The rate
of the TU takes ``rho0`` of each lane's state group, and the zeros after the last position and the
significance flag of the last position are priced in state 0, because the path stays in state 0
until its first nonzero level.

.. list-table::
   :header-rows: 1

   * - blocks
     - beats
     - levels stored by
     - read from the level store
     - into the dequantizer
   * - 20
     - 0 to 15
     - 284
     - 285 to 300
     - 288 to 303
   * - 16 + i
     - 16 + 4i to 19 + 4i
     - 169 + 32i
     - 301 + 4i to 304 + 4i
     - three counts later
   * - b = 0 to 7
     - 32 + b
     - 176 + 16b
     - 317 + b
     - three counts later
   * - b = 8 to 15
     - 32 + b
     - 183 + 16(b - 8)
     - 317 + b
     - three counts later

The 16x16 TU sets ``LEVEL_READ_COUNT``, which the package derives from the first read of feed 0,
its 64 quads and the drain of 53 (``LARGE_DRAIN``). Every other TU is stored at least 36 counts
before it is read (block 7). The last beat enters the dequantizer at 335, and nothing after the
dequantizer waits on a TU size, so the 48 beats stay back to back. The dequantizer takes 4 counts
(``DEQUANT_LATENCY``) and the distortion 8 (``DISTORTION_LATENCY``), so the last TU is measured
at 335 + 4 + 8 = 347, which the package names ``LAST_MEASURE_COUNT``. Its rate is known 4 counts
after its last level beat, earlier than its distortion. ``make unit-decide`` reports the count at
which the last TU is rated and measured on every run. The checker asserts every TU done at
``COST_COUNT``.

Costs and the end of the slot
'''''''''''''''''''''''''''''

``COST_COUNT`` is ``LAST_MEASURE_COUNT`` plus a margin of 15 (``COST_MARGIN``), 362 for every
frame, with or without dependent quantization and MIP, so the block costs, the partition choice
and the decision record keep one set of counts. The decision record is final at 397, and the
handoff stays at count 447 with 50 counts of margin. A change of the predictor's MIP hold or of
the forward transform's latency moves the beat reads, the first reads of all four feeds and
``LEVEL_READ_COUNT`` through the package, and the cost counts follow them.
With ``dq_en`` clear the scalar quantizer feeds the dequantizer, the stores are not written and
the feeds and the reader stay idle.

Rate tables
'''''''''''

``bly_trellis_rates`` is started at count 0 with the snapshot ``ec_decide_ctx_states``, the
lambda of the token's QP and the bit depth, so the set is valid from count 20 and stays valid
until the next count 0. The first quad of the CTU is at 105, and the last TU leaves the engines
by 295, so every quad and every traceback of a CTU uses the tables of its own snapshot.

Relation to the worst case
''''''''''''''''''''''''''

This schedule is not the worst-case schedule above and does not replace it. The worst case
transforms five MTS pairs for 63 luma candidates and six chroma TUs on a 64-lane datapath and
needs up to eight engines. Here one candidate per block runs through the 16-lane datapath, and
two engines are enough. The 16x16 chain has the same shape in both: its slot is held for 128
cycles, and the TU leaves the engine about 53 cycles after its last quad. In the subset that chain
ends at 284 and the decision at 397, while the worst case puts the decision at 306 with the
four-position step. MIP first candidates and the MTS term of pair 0 run in this schedule, and more
candidates per block or more MTS pairs need the worst-case schedule.

Checks
''''''

``bly_decide_trellis_checker`` is bound to ``bly_decide_trellis`` and asserts:

- the slot counts run 0 to 447 and wrap, so every CTU takes exactly 448 counts,
- at most one feed reads the coefficient store in a cycle, and every feed presents only on its
  slot's turn,
- the rate set is valid before the first quad, and every TU start finds its slot ready,
- the first group read of each TU comes after the last beat of its coefficients is written, and
  each TU starts at the count of the table, with a MIP first candidate at any block,
- every TU's levels are stored by the count in the last column of the feed table, every beat read
  by the level reader belongs to a stored TU, and all 21 TUs are stored by ``COST_COUNT``.

``make unit-decide`` runs ``bly_decide_trellis`` alone against the C model's trellis through DPI
(``bly_decide_trellis_tb``) before the stage test. The stage test then runs without and with
``dq_en`` against the Python reference, whose trellis is written from the Encoder algorithm, and
reports the count at which the last TU is rated and measured. Its MIP runs load a random table
over the MIP write port and make the first candidate of every block, or of blocks drawn at random,
a MIP mode, so the request and read counts of the worst case run with dependent quantization on
and off. Its MTS runs set ``mts_en`` and check the MTS term of every TU rate.

Decide dataflow
"""""""""""""""

Decide keeps no CTU-sized array in flops. Its own CTU copy (``bly_ctu_copy``, four entries) is
written by fetch and read one beat, row or column per cycle with a latency of two, the entry being
the token's ``ctu_buf``. The work is split over four modules:

- ``bly_decide_predict`` reads the references, issues the requests and stores the predictions,
- ``bly_decide_residual`` forms the residual beats and runs the forward transform, quantizer and
  dequantizer,
- ``bly_decide_distortion`` measures the distortion ``Dt`` of every TU in the transform domain,
- ``bly_decide_cost`` holds the snapshot costs, the TU rates and distortions, the block costs,
  the partition choice and the decision record.

Inside the CTU every reference run of a block lies on row or column 3, 7 or 11. These six runs are
read once per CTU at counts 0 to 5 (rows first, data at counts 2 to 7) and held, together with the
original left column, which is read from the copy's left-column port at counts 0 to 15. The row
above comes from the line store from count 24. The reference of each block is selected from these
registers by a constant map, so every block reads its references once and keeps them for all its
candidates. The list of the block presented to the predictor is read from the candidate buffer one
cycle ahead, and the first candidate's mode is the mode of the request and of the decision.

Decide stores its arrays in RAM wrappers:

.. list-table::
   :header-rows: 1

   * - array
     - organization
     - written
     - read
   * - prediction store
     - 48 words of 192 bits, by beat number
     - by the predictor, one beat per cycle
     - once per beat by the residual reader
   * - coefficient park
     - 48 words of 256 bits, the forward coefficients of a beat
     - by beat number, as each beat leaves the forward transform
     - once per beat as the dequantizer returns it
   * - TU rates, TU distortions
     - 21 words of 20 and of 39 bits, by work order
     - as each TU is rated and measured
     - once each from ``COST_COUNT`` + 1
   * - candidate buffer halves
     - 21 words of 120 bits each
     - by search
     - by the request side
   * - coefficient and sign stores
     - ``bly_plane_ram``, 3 planes of 16 rows, 16 and 1 bits per lane
     - as each coefficient beat leaves the forward transform, with ``dq_en`` set
     - by the trellis feeds, one group per read, and by the level reader
   * - level stores
     - ``bly_plane_ram``, 2 planes and 1 plane of 16 rows, 17 bits per lane
     - by the two engines, one group per cycle each
     - by the level reader, one beat per count

The residual reader issues beat ``j`` to the CTU copy and the prediction store in the same cycle,
at its count of ``BEAT_READ_COUNT``, once beat ``j`` is stored and a three-entry residual queue has
room for it two cycles later. The queue's head is fixed at entry 0, so the transform input is
never selected by a pointer. The read counts keep the beats three counts apart from read to
transform, so the queue holds at most one beat. The prediction store and the coefficient park are
above 4,096 bits and become macros, and the other arrays are flop register files.

Distortion
''''''''''

The distortion of a TU is ``Dt``, the sum of ``(C - C')^2`` over its positions, where ``C`` is the
forward coefficient that the quantizer or the trellis took and ``C'`` the dequantizer's output with
its clip. Both quantizers feed the same dequantizer, and the beats leave it in the work order, so
one park serves both. Its read is issued by the dequantizer's output, which is held one count to
meet the data. A beat of the dequantizer at count ``t`` goes through these registers:

.. list-table::
   :header-rows: 1

   * - count
     - step
     - width
   * - ``t + 1``
     - dequantized beat held, park word read
     - 16 bits a lane
   * - ``t + 2``
     - error ``C - C'`` of every lane
     - 17 bits
   * - ``t + 3``
     - square of every lane
     - 31 bits
   * - ``t + 4`` to ``t + 6``
     - pair sums, 16 to 8, 4 and 2
     - 32 to 34 bits
   * - ``t + 7``
     - beat sum
     - 35 bits
   * - ``t + 8``
     - TU sum, which the cost unit writes on the last beat of the TU
     - 39 bits

A nonzero ``C'`` always has the sign of ``C``, so ``|C - C'|`` is at most ``2^15`` and its square
fits 31 bits. The checker asserts the bound on every lane. ``Dt`` of a 16x16 TU is then below
``2^39``. Every addition wider than 24 bits has a register of its own, the TU sum included. The
TU sum leaves from its register, so the 39-bit add and the write setup of the cost unit's
distortion RAM never share a cycle.

The cost shifts ``Dt`` left by ``12 + K``, with ``K = 2 (bd + n - 15)`` of the TU's size and the
frame's bit depth. The shift is 2 to 14 and is taken in the first register of the cost pipeline,
where the 4096 of the sample-domain cost used to be, so ``J`` stays below ``2^56``.

Block costs are 64 bits wide. Every addition of two costs has a register of its own, and the
product of lambda and the rate is split into two halves of the rate, so no multiplier is wider
than 29 by 11 bits. The 21 block costs stay in flops because the partition choice reads them at
constant positions.

Synthesis of the decide blocks
''''''''''''''''''''''''''''''

The four blocks that the fixed counts and the MTS term touch were synthesized and timed alone at
the slow corner with ``make run-synth-<block> run-sta-<block> BLY_GENERIC_ABC=0``. The forward
transform inside ``bly_decide_residual`` was read as a black box from a netlist of its ports only,
so its cells are not counted. The stage itself was not synthesized.

.. list-table::
   :header-rows: 1

   * - block
     - cells
     - flops
     - area, square micrometres
     - worst setup slack at 480 MHz
   * - ``bly_decide_rate``
     - 21,006
     - 334
     - 2,126
     - +206 ps, lane levels into the last-position scan register
   * - ``bly_decide_predict``
     - 232,912
     - 15,330
     - 35,091
     - +199 ps, slot count through the request count compare to the candidate buffer read
   * - ``bly_decide_trellis``
     - 618,686
     - 72,269
     - 85,668
     - +249 ps, rate builder row into its product register
   * - ``bly_decide_residual``
     - 68,601
     - 3,942
     - 8,247
     - +363 ps, slot count through the beat read count compare to the CTU copy read

The residual block first missed by 19 ps on a path from the frame's ``dq_en`` straight to the
level outputs, through the fanout of the level and dequantizer selects. The switch is now taken
from a register, which it may be because it changes only at a slot start.

Search storage
""""""""""""""

Search keeps its own copy of the CTU buffer (``bly_search_copy``) and no CTU-sized array outside the
RAM wrappers. The copy has two entries, selected by bit 0 of the token's entry, so fetch writes the
next CTU into one while search reads the other. An entry is split over four plane maps
(``bly_wide_plane_ram``), one for each value of ``y mod 4``. Each map is a ``bly_plane_ram`` of 16
banks with local row ``y div 4``, and a read gives one 16-lane shape in each map, so the 64-lane
shapes below are one access with a latency of two cycles.

.. list-table::
   :header-rows: 1

   * - read shape
     - samples
     - lane ``l``
     - used for
   * - ``PLANE_ROW``, ``y`` a multiple of 4
     - rows ``y`` to ``y + 3``
     - ``((x + l) mod 16, y + l div 16)``
     - reference rows 3, 7 and 11, the last row of each strip
   * - ``PLANE_BLOCK4``, ``y`` a multiple of 4
     - the same strip as four 4x4 blocks side by side
     - ``((x + 4 (l div 16) + l mod 4) mod 16, y + (l mod 16) div 4)``
     - not used yet
   * - ``PLANE_COLUMN``, ``y`` = 0, ``x`` a multiple of 4
     - columns ``x`` to ``x + 3`` of the 16 luma rows
     - ``(x + l div 16, l mod 16)``
     - reference columns 3, 7 and 11, the last of each four
   * - ``PLANE_BEAT8``, ``x`` and ``y`` multiples of 8
     - the 8x8 block as four 4x4 blocks in z-order, each in raster order
     - sample ``l mod 16`` of 4x4 block ``l div 16``
     - originals of the Hadamard jobs and of the complexity

A write takes the 16-lane shapes of ``bly_plane_ram`` (a row, an aligned 4x4 block or an 8x8 beat)
and becomes a masked row write in every map it touches. Every bank holds 12 words of 12 bits, so
the wrappers build it in flops. The left-column words of the copy hold one plane row each, as in
the other copies. The rest of the search data is kept as follows:

- the luma column left of the CTU (16 samples) and the Cb and Cr columns (8 samples each), in
  registers,
- the six reference runs of 16 samples, in registers,
- the originals of the Hadamard jobs, in the lane's original store (one ``bly_sram_1r1w`` of 4
  words of 768 bits for luma and one of 2 words for chroma, flops),
- the predictions, in the lane's gathers (four of 64 samples per predictor, flops),
- the lists, in the banks, angle stores and block 20 registers of ``bly_search_lists``.

The copy's single read port serves the original reads at counts 0 to 5 and the run reads at 6 to
11, and is idle for the rest of the slot.

The unit test (``make unit-search``) runs the stage over a picture of 5 x 3 CTUs at the bit depth
that the seed selects, with slots without a token and without a fetch, and compares every luma
list, the chroma list and the complexity with the C model in its second release. It also checks
every read and write shape of ``bly_wide_plane_ram`` against a plain array. ``make
unit-search_lane`` runs the lane, the Hadamard unit and the lists alone with resets in mid-slot.

Checkers
""""""""

The checkers are bound to the stages and assert:

- the list of block ``b`` is written at search count 424 + ``b`` of a slot with a token, every
  block's list is written, and the complexity is presented only at count 16,
- the slot count stays below 448 while the stage is busy,
- the complexity words reach the Hadamard unit only at counts 3 to 6 and never with a lane job,
- every reference is requested after its runs, left columns and row above are loaded (count 24
  for luma, 25 for chroma), and the last Hadamard result leaves before count 254,
- every luma candidate list is sorted by cost, so empty entries come last,
- the MIP table reads, reduced samples, jobs and final MIP lists fall at the counts of section
  Search MIP lane,
- the lane and lists checkers (``bly_search_lane_checker``, ``bly_search_lists_checker``) add the
  predictor and gather rules and the list update spacing of section Search and decide with every
  tool,
- candidate blocks are written in order, one per cycle, and never into the half that decide reads,
- in a frame with MIP off, every first candidate that decide predicts is a regular mode,
- decide's reference reads and beat reads never meet on the CTU copy's port,
- every request of decide is taken at its count of ``REQUEST_COUNT`` with the predictor ready,
  every beat is read at its count of ``BEAT_READ_COUNT`` after its prediction is stored, and
  enters the forward transform three counts later,
- every TU of decide is rated and measured and every beat has left the residual reader by
  ``COST_COUNT`` (362),
- every lane's coefficient error ``C - C'`` lies between ``-2^15`` and ``2^15``,
- the decision record holds no mode or MTS entry at a position that starts no CU.
