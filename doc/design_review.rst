Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and saw only the
requirements and the plan. They worked concrete cases through it and reported faults they could
show. A second reading of the plan against the requirements added cases D1 to D5. The move of the
CTU-sized arrays into RAM was read the same way, against the requirements and the microarchitecture
only, before its RTL was written, and gave cases S1 to S14. The trellis engine and the worst-case
decide schedule were read the same way and gave cases T1 to T16. The 4x4 loop with its trellis and
the trellis timing of the TU engine were read against the requirements and the architecture before
the loop's RTL changed, and gave cases L1 to L14. The snapshot register, the rate tables and the
trellis of reconstruct's TU engine were read the same way and gave cases Q1 to Q6. The MIP table
copies and their write path were read the same way and gave cases W1 to W9. Decide's schedule with
dependent quantization at the DC subset was read the same way and gave cases DQ1 and DQ2. The
datapaths and schedules of search and decide with every tool were read against the requirements and
the architecture before any of their stage RTL was written, and gave cases F1 to F4. Case F5 was
found while that chapter was written. The read pipeline of the plane RAM was read the same way and
gave cases P1 and P2. The MIP table reads of reconstruct's TU engine and its original park were read
the same way and gave cases U1-1 to U1-7. The 4x4 loop's schedule for every luma mode and MTS pair
was read the same way before the loop's RTL changed, and gave cases K1-1 to K1-7. The text of the
16-lane five-pair transform and the 4x4 inverse transform as built was read the same way and gave
cases E1-1 to E1-3. The counts of the 4x4 lane after the trellis, with the drain of a 4x4 TU in
decide's own schedule, were read the same way and gave cases N1-1 and N1-2. The placement of the
search lane's requests, gathers and best angles was read the same way before the lane was instanced,
and gave cases H1-1 to H1-5. Decide's price in the transform domain, without its inverse
transform, was read the same way before its RTL was written and gave cases D2-1 to D2-5. Decide's schedule
with dependent quantization on the rebuilt transforms was read the same way and gave case X2-1. The
4x4 loop with every mode and pair as built was read the same way and gave cases K2-1 to K2-5. The
second rate control rule, which settles the QP before search, was read the same way against the
requirements and the project's documents and gave cases R3-1 to R3-7. The load floor of rate control
was read the same way after it was written and before it reached the main line, and gave cases
R4-1 to R4-6. The rebuilt five-pair forward transform and its decide counts were read the same way
and gave cases E3-1 to E3-7. The MIP lane of search was read the same way and gave cases M5-1 to
M5-5, of which M5-1 is fixed in the Search and decide stages chapter. The other cases R4, E3 and M5
are open, and their fix column gives the fix that was proposed. Decide's fixed request and beat
read counts for MIP first candidates, with the MTS term of the rate, were read the same way against
the architecture, without the RTL, and gave cases D5-1 and D5-2. The chroma lines held in the lead
window, as a queue written in line order, were read the same way against the input chapter and the
Interface specification, without the RTL or the tests, and gave cases I5-1 to I5-6. Cases I5-3 and
I5-5 are open, and I5-2 and I5-6 still need a sentence of the input chapter changed. The third
stage of the reset synchronizer, with every reset edge one cycle later, and the register file's
response taken from flops were read the same way against the control chapter and the Interface
specification, without the RTL, and gave case C1-1. The slot
scheduler and slice buffer without port-to-port paths (registered read request and ``tvalid``, the
read half switched at the end of the cycle that loads a slot's last beat) were read the same way
against the control chapter and the Interface specification, without the RTL, and gave case SC-1. The start of frame decided by the input unit,
with a registered request that the registers and the frame contexts take one edge later, was read
the same way against the input and control chapters and the Interface specification, without the
RTL or the tests, and gave cases SF-1 to SF-4. Each other
finding below was fixed in the plan or the specification, or is marked open. The last column names
the test or run that covers it, or says that it does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - A1
     - With MTS on and 12-bit noise, decide's third 16x16 candidate finishes its transforms near
       cycle 205 to 246, and 256 trellis steps at one coefficient per cycle end past 448.
     - high
     - Every trellis engine steps two coefficients per cycle, 16x16 candidates are transformed
       first, and each stage's schedule is written before its RTL and asserted.
     - unit-trellis for the engine. The top-level test ``decide_worst`` codes 12-bit noise with
       every tool at 1 and 3 bpp and asserts 448 cycles per CTU in every stage. It fails until
       decide prices every candidate and tool, and the worst-case decide schedule is open, see T4
   * - A2
     - At 3840 wide with an input line time of 6,730 cycles, rows are ready every P + 160 cycles, so
       search of row n+1 and reconstruct of row n meet on the single-port line store at drifting
       counts.
     - high
     - The line store queues each stage's reads at count 0 of its slot and delivers them at count
       24, above the worst arbitration delay, and the delayed write drains between reads.
     - unit-nbr (row periods P, P + 1, P + 160, P + 311, P + 447) and the top-level test row_period
   * - A3
     - A 4x4 block that picks MIP is reconstructed by the decoder from averaged reconstructed
       boundaries, but reconstruct had only decide's prediction from original samples, so the
       reconstruction drifts.
     - high
     - Reconstruct has its own MIP instance and table copy inside the 20-cycle 4x4 loop.
     - not yet: the copy is instanced and loaded (mip_refused, mip_sof, mip_preset), but the loop
       does not read it
   * - A4
     - Rate terms for a row's first CTU came from whatever state reconstruct held, so they depended
       on input timing and the model could not follow.
     - high
     - Decide of CTU k uses the state with which CTU k-1 of its slice is coded, the initial state
       for k = 0.
     - the top-level test row_period, whose slices are compared with the model, which takes no input timing
   * - A5
     - In a fully 4x4-split textured CTU at 3 bpp, coefficients switched to bypass at 768 bins and
       the remaining mode, cbf and last-position bins added about 40 more.
     - high
     - The switch happens at 768 less a running reserve for the remaining non-coefficient syntax,
       and the bin count is part of the commit check.
     - unit-ec, fully 4x4-split dense CTUs at 3 bpp with 702 to 741 context-coded bins
   * - A6
     - Frame B cuts A while A's row 61 is in flight, and C cuts B four lines later and latches into
       A's context entry, so row 61 leaves with C's settings.
     - high
     - An entry is freed only when its frame is closed and none of its rows or slots is
       outstanding. A start of frame with no free entry drops the frame and counts it.
     - the top-level test short_frames and unit-sched run frames
   * - A7
     - A 3840-wide frame at 3 bpp followed one line later by a 64x64 frame at its minimum offset
       opens the new slot 1,100 cycles before the old one ends.
     - high
     - A row also waits for the previous row's P and for slot_end(n-1) - OFFSET(n), and counts as
       late.
     - the top-level test width_change and unit-sched runs boundary and frames
   * - A8
     - Search's MIP work of 47,104 MACs at 105 per cycle needs 449 cycles.
     - high
     - MIP in search runs at 128 MACs per cycle on a byte-order table copy read one 64-byte row at
       a time and held for up to 16 cycles (W1). This replaced the 48 weights per cycle of the
       first fix.
     - unit-pred runs the search MIP lane alone, unit-search the stage with it against the C
       model, and the search checker asserts its table reads and its last reduced sample at 401.
   * - A9
     - Decide's 63 MIP candidates need 6,144 weight reads, 512 cycles at 12 per cycle.
     - high
     - Decide's table copy reads 64 weights per cycle.
     - unit-pred runs ``bly_mip`` on a ``bly_mip_table``. Decide has its copy but predicts regular modes only.
   * - A10
     - A start of frame between two APB writes runs the frame at the new width with the old offset.
     - medium
     - Shadow registers are committed together by the commit bit.
     - the top-level test shadow_commit and unit-ctrl
   * - A11
     - A core reset at beat 1,000 of 2,884 left the serializer with an open packet, and the next
       slice was appended to it.
     - medium
     - The first beat of every slice carries tuser[0], and the receiver discards an open slice at
       the next marker.
     - the top-level tests core_reset-1 and core_reset-2, and unit-sched run reset
   * - A12
     - A 16x16 TU's levels are final near cycle 180, and binarizing 440 coder cycles of bins at the
       coder's rate ends near cycle 584.
     - high
     - The binarizer runs at twice the coder rate, and prediction information and chroma come
       before the luma residuals.
     - unit-ec, whose worst-case runs showed 4 context-coded bins per cycle to be too slow (see D8)
   * - D1
     - A frame cut in its first row never has a slot, so its context entry is never freed. After a
       second such frame every start of frame is dropped until reset.
     - high
     - An entry is freed when its frame is closed and nothing of it is outstanding, including frames
       that produced no slice.
     - the top-level test first_row_cut, unit-sched run frames and the frame context proof of make formal
   * - D2
     - A reset asserted just before the edge that latches a frame context, or in mid-access of the
       MIP table, corrupts state that must survive that reset.
     - high
     - Reset assertion is synchronized as well as its release, and RAM enables and cross-domain
       captures are blocked one cycle before the internal reset asserts.
     - the top-level test apb_reset_sof, unit-ctrl and the reset synchronizer proof of make formal
   * - D3
     - Software commits configuration A and starts writing B before the next start of frame, which
       then latches B's width with A's height and offset.
     - high
     - The commit copies every shadow register into a pending bank in one cycle, and a start of
       frame latches only that bank.
     - the top-level test shadow_commit and unit-ctrl
   * - D4
     - A short frame leaves a chroma line incomplete, and restarting chroma on the luma marker
       shifts every chroma line of the next frame down by one.
     - high
     - Chroma carries its own frame marker in tuser[0], and each stream restarts on its own marker.
     - the top-level test chroma_short and unit-input
   * - D5
     - The serializer stalls the beat that already carries tlast, and a closing beat after it
       appears as a one-beat packet without a marker.
     - medium
     - No closing beat is sent when the stalled beat carries tlast. The stall is counted and
       raised.
     - the top-level test stall_last_beat, unit-sched run cut and the slot scheduler proof of make formal
   * - D6
     - A narrow frame at a long offset follows a wide frame. Its row starts before the wide frame's
       slot ``n - 2`` has been read out, so code writes the slice buffer half that is still being
       sent.
     - high
     - The row start rule has a fourth term, ``slot_end(n - 2) - 4 x 448``. It never wins inside a
       frame.
     - unit-sched run frames
   * - D7
     - With the slice buffer half taken from row parity, a frame with an odd number of rows puts
       the first slice of the next frame in the same half as its own last slice.
     - high
     - Halves alternate on a running slice count that only a core reset clears.
     - unit-sched and unit-ec
   * - D8
     - A kept 16x16 CU of about 420 coder records, with levels final at count 232, is still
       binarizing at the commit count when the binarizer takes 4 context-coded bins per cycle.
     - high
     - The binarizer takes 8 context-coded and 16 bypass bins per cycle.
     - unit-ec worst-case runs, which finish the largest kept CTU by count 393, and the front end
       checker's deadline assertion at count 431 in every unit and top-level test
   * - D9
     - The generic pipelined predictor, transforms and quantizers take 42 cycles from a 4x4 block's
       issue to its reconstruction, against 20 for the z-order loop.
     - high
     - Reconstruct has a dedicated 4x4 loop of exactly 20 cycles with DC and DCT-II, with the scalar
       quantizer or its own trellis, a min-plus tree over the 16 positions.
     - unit-recon, which fails a run if any block takes more than 20 cycles, the checker in every
       top-level test, and unit-trellis4
   * - S1
     - In a fully split CTU the boundary registers hold (3, 7) and (7, 3) when block (4, 4) is
       predicted, so its above-left corner (3, 3) is lost. The 8x8 CU at (8, 8) loses (7, 7) the same
       way.
     - high
     - A 3x3 register keeps the bottom-right sample of every rebuilt 4x4 unit. The CTU top row and
       left column take their corners from the line store and the held left column.
     - unit-recon, which compares the corner, runs and availability of every luma TU with the
       reference at its issue (a copy with the corner taken from the bottom-row register fails 19 of
       24 CTUs)
   * - S2
     - The row above is loaded into the boundary register at count 0, but the line store output is
       only valid from count 24, so every CTU with a row above predicts from zeros.
     - high
     - Blocks in the CTU top row read ``nbr_recon_above`` directly at count 24 or later.
     - unit-recon and every top-level test, which decode each slice and compare the reconstruction
   * - S3
     - With entries given out as column modulo 4, at a width of five CTUs CTU 4 of row n and CTU 0 of
       row n + 1 share entry 0, and fetch overwrites it while search reads it.
     - medium
     - The sequencer gives entries out by the count of fetch loads modulo 4, continuous across rows
       and frames. The input checker asserts that fetch never writes an entry another stage holds.
     - unit-input and the top-level tests corners and width_change
   * - S4
     - The reconstruct copy has one read port, but the fallback sums need three rows per cycle at
       counts 0 to 7, and the 16x16 TU and the Cb TU both read at counts 29 to 32.
     - medium
     - The fallback reads rows 0 to 23 at counts 0 to 23, the port goes to the 4x4 loop, fallback,
       chroma and luma in that order, and the luma TU engine issues at count 28 + 80 q.
     - unit-recon and the recon checker, which asserts one reader per cycle
   * - S5
     - One prediction park cannot hold the 16x16 luma TU and the Cb TU, which park together from count
       31 with two writes per cycle.
     - medium
     - Each lane has its own park: luma 16 beats, chroma 4, the 4x4 loop one block.
     - unit-recon
   * - S6
     - A single 64-lane search copy of 9,216 bits would be a macro, and the write of a 16-sample row
       would clobber the rest of a 64-sample word.
     - medium
     - The search copy is four plane maps split by ``y mod 4``, each bank in flops with one write per
       cycle.
     - unit-search, which checks every read and write shape of the copy against a plain array
   * - S7
     - The inverse DCT-VIII built as the reversed DST-VII with alternating output signs gives wrong
       residuals. Only the forward identity holds.
     - medium
     - The inverse alternates the input signs, runs the inverse DST-VII and reverses the output.
     - unit-xform, inverse TUs of every MTS pair with DCT-VIII
   * - S8
     - One 4x4 group read per cycle cannot also deliver the neighbour template two positions to the
       right and below, and the two-cycle read latency lengthens the TU setup.
     - medium
     - The binarizer reads each group while the previous one is prepared, keeps the template edges in
       registers and records each group's last position as rows are written.
     - unit-ec, with the binarizer finish count unchanged (393 worst case), and the front-end checker
   * - S9
     - If decide measures distortion in the sample domain, its inverse-transform outputs need the
       original and the prediction a second time while residual reads still run.
     - medium
     - Decide parks the original and predicted beats when they are first read and takes the distortion
       from the park.
     - unit-decide
   * - S10
     - The even-odd forward DCT-II multiplies butterfly sums, which are wider than the residual.
     - low
     - The widths are stated per butterfly level (14, 15 and 16 bits for a 13-bit residual).
     - unit-xform
   * - S11
     - The unit chapters still described the flop CTU buffer, the whole-entry ports and the
       observation port of reconstruct.
     - low
     - The chapters, checkers and tests follow the new storage. The testbench rebuilds the committed
       CTU through a monitor.
     - every top-level test, which compares each CTU with the decoder through the monitor
   * - S12
     - A left column of 384 bits written in 24 pieces needs a write mask that the wrappers do not
       have.
     - low
     - The left column is kept one plane row per word.
     - unit-mem
   * - S13
     - A candidate buffer of 5,040 bits in one array would be placed in a macro.
     - low
     - The two halves are two arrays of 2,520 bits each.
     - unit-decide
   * - S14
     - Every plane bank holds fewer than 4,096 bits, so the copies are flops: about 57 kbit against 18
       kbit before.
     - low
     - Stated in the microarchitecture. The read multiplexers are one bank deep instead of a whole CTU
       wide.
     - not measured on the whole design, because make synth has not completed
   * - T1
     - With a two-cycle metric loop one TU advances one position per cycle, so reconstruct, with one
       TU per lane, needs 64 cycles for an 8x8 TU and 256 for a 16x16 TU, against 32 and 128 in its
       plan. The 16x16 levels would be out near count 389, past the lane's 344.
     - high
     - ``bly_trellis_quad_step`` advances one TU by four positions per two-cycle loop, with ties
       ordered by the middle state and then the start state, so a slot covers an 8x8 TU in 32
       cycles and a 16x16 TU in 128. Reconstruct's windows are still to be planned from it.
     - unit-trellis with four positions per step, and a planted start-state-only tie order that
       it fails
   * - T2
     - A 4x4 TU through this step takes about 47 cycles, against the 20 cycles per block of the
       4x4 loop.
     - high
     - Open. How the 20-cycle loop and exact dependent quantization in reconstruct are reconciled
       is settled at architecture level, with the customer if needed.
     - not yet
   * - T3
     - The request counts of the worst-case decide schedule put 16x16 MIP requests 8 cycles apart,
       while the predictor waits one cycle per table row, which makes them 12.
     - high
     - The schedule is recounted with the predictor's rule.
     - not yet, the schedule is open
   * - T4
     - The 16x16 chain does not demonstrably end by count 447. The MTS choice and the distortion
       and cost trees take more stages than the schedule gave them.
     - high
     - Recounted with every unit's stated latency, the chain ends at 447 with no margin with the
       two-position step and at 321 with the four-position step, which is proposed for decide. The
       64-lane datapath it needs is open, so decide keeps the scalar quantizer.
     - not yet
   * - T5
     - The engine's turn alternated from reset, so a constant schedule met the other slot's turn in
       half of the rows.
     - high
     - ``stage_trellis_align`` sets the turn of the next cycle to slot 0, and the caller aligns it
       once per slot.
     - unit-trellis, which aligns on both cycle parities and checks the turn after every alignment
   * - T6
     - With two banks a slot could not start 4x4 TUs back to back every 16 cycles.
     - medium
     - Three banks per slot, 96 words.
     - unit-trellis, which measures 16 cycles between 4x4 TU starts in runs without gaps
   * - T7
     - The pair coefficient buffer of the schedule had no wrapper shape for its writes of five pairs
       per beat and eight independent reads.
     - medium
     - Five pairs stay in flops until the choice, and the chosen pair goes to a RAM in front of its
       engine. With every tool, 16x16 TUs wait in a pair store of group words read by one slot at a
       time, and 8x8 and 4x4 TUs in delay lines that meet the choice.
     - unit-trellis_feed, on the worst-case table with random choices of all five pairs
   * - T8
     - One TU-wide level store had up to eight writers per cycle.
     - medium
     - A level queue per engine, drained in the order of the constant table. With every tool,
       three level paths take the engines' groups, each at most one per cycle by the constant
       table.
     - unit-trellis_feed, whose level path checker asserts one group per cycle and each group at
       its count
   * - T9
     - The 64-lane datapath was named but not specified.
     - medium
     - Specified as a 16-lane large lane with five-pair forward transforms and a 4x4 lane, with
       the area of each choice from the measured transforms.
     - unit-mts_select, unit-mts_former4, unit-mts_former and unit-inv_xform4 cover the pair
       choice and the transforms of both lanes, each unit alone. The stage does not use them yet
   * - T10
     - Reconstruct cannot reuse decide's rate set, which is rebuilt for the next CTU.
     - medium
     - Reconstruct takes the snapshot from the context store at decide's slot start, holds it for
       one slot and has its own rate builder.
     - unit-recon_rates, and unit-recon with dependent quantization on (4:0:0 rows of 4x4 CUs)
   * - T11
     - The select stage of the metric loop fits only as six parallel comparisons.
     - medium
     - The step and the end-state pick are built that way.
     - synthesis of ``bly_trellis_engine`` alone, +0.349 ns on the metric add at the slow corner
   * - T12
     - The last position, all-zero TUs and the invalid start states were not defined for the step.
     - low
     - Pairs start at scan index ``N x N - 1``, the first pair uses state 0 alone, and the cbf,
       last-position and group costs stay outside the trellis.
     - unit-trellis, all-zero TUs and the only nonzero run ending at every scan position
   * - T13
     - Random data rarely ties, and back-to-back slots were not named.
     - low
     - Snapshots with every context at equal cost, and directed groups without gaps on both slots.
     - unit-trellis
   * - T14
     - The rate builder's widths, row map and read structure were not given.
     - low
     - Stated with the rate tables.
     - unit-trellis, every QP of every bit depth with random snapshots
   * - T15
     - Modes other than the worst case had no schedule.
     - low
     - Every mode runs the worst-case counts.
     - not yet, the schedule is open
   * - T16
     - The engine's rate departs from the requirement's one coefficient per cycle per engine.
     - note
     - Recorded with its reason, a 16x16 TU at that rate needs 512 cycles.
     - none beyond T4
   * - L1
     - The loop uses all 20 cycles with DC and DCT-II. A fully split CTU with MIP, angular 4x4 CUs
       or the 4-point DST-VII and DCT-VIII cannot be predicted and transformed in the cycles left.
     - high
     - The schedule is stated for DC, DCT-II and either quantizer only, and the other 4x4 modes and
       kernels stand in the known-issues list.
     - not yet: no 4x4 mode but DC is built, and the checker stops a run with one
   * - L2
     - Cycle 8 held a 31 by 7 multiply, a 40-bit add and a six-level shift.
     - high
     - The error is formed at natural width: cycle 7 shifts the operands, and cycle 8 holds one
       multiply of at most 23 by 7 bits with one addend and a shift of at most 6.
     - unit-trellis4. Not yet: synthesis of bly_recon_trellis4, whose run did not finish
   * - L3
     - A 16-bit negate ahead of the 16 by 15 multiply of cycle 6 does not fit a cycle.
     - high
     - The one's complement of a negative coefficient is multiplied and the scale added as one more
       partial product.
     - unit-trellis4 with coefficients -32768, -1, 0 and 1 at every QP. Not yet: synthesis of
       bly_recon_trellis4
   * - L4
     - Cycle 10 compared the candidates of a parity and then added the two positions of a pair.
     - high
     - Cycle 9 decides between level 0 and the even candidate by a second sum on the same square,
       so cycle 10 only selects and adds.
     - unit-trellis4. Not yet: synthesis of bly_recon_trellis4, whose run did not finish
   * - L5
     - The tree nodes selected payloads of up to 8 positions of levels and values per entry, with
       no timing figure for the loop.
     - medium
     - Entries carry 2-bit states only. The picks are held, and cycle 14 selects the path's levels
       while it compares the end states.
     - not yet: a synthesis of bly_recon_trellis4 alone did not finish, and the whole loop has none
   * - L6
     - At the largest E allowed by the window, a 16x16 CU's levels end near count 309 and its
       binarization near 470, past the commit.
     - high
     - E of the 16x16 TU is bounded by the binarizer at about 173.
     - not yet: the TU engine has no trellis
   * - L7
     - With dependent quantization on, no 8x8 TU has a schedule, and 75-cycle chroma windows would
       still be one cycle short and delay every luma notice.
     - high
     - The windows stay. The 8x8 luma TU is to take the four-position node as a step, and the
       chroma engine is to hold Cb and Cr in flight together.
     - not yet: the TU engine has no trellis, recorded in the known-issues list
   * - L8
     - With dependent quantization on, the TU engine dequantizes scalar while the header carries
       the flag, so a decoder drifts on 8x8 and 16x16 TUs.
     - high
     - Recorded in the known-issues list. No test enables dependent quantization until the TU
       engine has its trellis.
     - not yet
   * - L9
     - The loop's rate tables are decide's for the CTU, but decide works on the next CTU while
       reconstruct runs this one, and no signal carries them.
     - medium
     - Reconstruct takes the snapshot from the same net as decide at decide's slot start, holds it
       for one slot and builds its own tables from it, valid by count 20.
     - unit-recon_rates, and unit-recon with dependent quantization on (4:0:0 rows of 4x4 CUs)
   * - L10
     - The tree equals the one-position search only if no branch cost depends on the path.
     - medium
     - Stated, with the Encoder algorithm's definition of the costs as the reason.
     - unit-trellis4 against the model's search on random and initial snapshots
   * - L11
     - The TU engine's recursion and its relation to the engines of the requirements were not
       given.
     - low
     - The engine of the trellis package is named, with its two positions per cycle and the plan's
       choice of it.
     - not yet: the TU engine has no trellis
   * - L12
     - Candidates of value 0, the clip of a multiple and the rounding of a negative coefficient
       were not defined.
     - medium
     - Defined in the loop's trellis section, following the Encoder algorithm.
     - unit-trellis4 with mostly-zero TUs and the coefficient edges at every bit depth and QP
   * - L13
     - The loop's substitution cycle, the unit test figure, the quantizer latency and the name t
       disagreed between sections.
     - low
     - Aligned. The dequantized magnitude is v(w), the quantizer latency 4 cycles, and the 18-cycle
       figure is marked as not rerun.
     - none (documents)
   * - L14
     - The original block is used in cycle 2, which needs registered read data.
     - low
     - Stated: the copy registers its read data after the lane rotation.
     - unit-recon
   * - W1
     - A search copy arranged by output (48 weights a read, one output of several matrices) ends
       256 4x4 predictions together, so about 49 kbit of reduced samples must wait for the
       Hadamard unit, and at 16x16 only 96 of the 128 multipliers work.
     - high
     - Search has a byte-order copy like decide and reconstruct. One 64-byte row held for up to 16
       cycles keeps all 128 multipliers busy at every size in 368 cycles with 80 reads, and every
       read group ends at most 32 predictions (512 samples). This replaces the 48 weights a cycle
       of A8.
     - unit-pred, the search MIP lane against its Python reference, every reduced sample of six
       passes exactly once
   * - W2
     - The search MIP schedule was open. One size after the other it ends at 407, and with 16x16
       last the twelve 16x16 predictions are upsampled and measured after the lists are final.
     - high
     - The lane reads 16x16 at counts 28 to 75, 8x8 at 76 to 139 and 4x4 from 140 to 395, after
       the boundary of block 20 is loaded at 27.
     - unit-pred checks the order, the 80 reads, the 368 output cycles and the latency of the
       lane. The search checker asserts every read count, the last reduced sample at 401 and the
       last MIP Hadamard result at 417.
   * - W3
     - Decide's 96 MIP row reads delay ``bly_pred`` by one cycle per row, so in an all-MIP CTU the
       16x16 predictions end at 95 and the trellis runs pass the cost deadline.
     - high
     - Every request of decide sits at the count that a MIP request needs at its block, and every
       beat is read at a fixed count of a CTU whose first candidates are all MIP (Search and decide
       stages, section Prediction requests and residual reads). The feeds' first reads, the level
       reads and the cost counts follow from those counts, so the last TU is measured at 347, the
       cost count is 362 and the decision is final at 397 in every mode. With every tool decide has
       two predictors, each with its own rows of the table, on the same rule.
     - ``make unit-decide``, whose MIP runs make every first candidate or blocks drawn at random a
       MIP mode, 12-bit noise included, with dependent quantization on and off, and whose checkers
       assert every request, beat read, transform input and first group read at its count. The
       MIP runs with dependent quantization fire ``a_coefficients_stored`` on the previous RTL.
       The top-level tests ``search_mip`` and ``search_mip_schedule``
   * - W4
     - The write path ran from the APB pins through decode to six macros in three stages in one
       cycle, with no timing budget.
     - medium
     - Every MIP window write has one wait state, and prepare, address, data and write leave flops
       of the registers. The write still lands in the cycle the access completes.
     - unit-ctrl (wait state, refusal in either decode cycle), unit-pred (copies), the top-level
       tests mip_refused, mip_sof and mip_preset
   * - W5
     - The access rules of the window looked incomplete: partial strobes, reads and addresses
       outside the table.
     - low
     - None needed. The Interface specification refuses a write without all strobes, refuses every
       read of the window with ``pslverr`` and treats addresses past the window as unmapped. The
       copies only see accepted words.
     - unit-ctrl, registers and registers_full
   * - W6
     - With ``ENABLE`` cleared and the ISP stopped in mid-frame, it was not stated whether the frame
       closes, so software might wait forever for the table window.
     - medium
     - The Interface specification states that a refused start of frame still closes a short frame
       and that the acceptance condition is ``CTRL.ENABLE``, ``STATUS.BUSY`` and
       ``STATUS.CORE_RESET`` all clear.
     - mip_refused (write refused while busy after ``ENABLE`` is cleared, accepted after release),
       registers_full (writes in and just after a core reset)
   * - W7
     - A partial load leaves the three copies with different contents for words never written, and
       the padding lanes of the by-output search rows were never written.
     - low
     - Software must load all 1,280 words before it sets ``MIP_EN`` (Interface specification). The
       padding is gone with W1.
     - every top-level test loads the whole table before its first frame
   * - W8
     - Reconstruct shares one copy between the 4x4 loop and the luma TU engine by priority, but
       ``bly_pred`` cannot wait for the table, and the chroma case was not stated.
     - low
     - The two readers never work in the same quadrant window, so they never meet, and the copy's
       checker asserts that no stage read meets a write. Chroma DM of a MIP CU is planar, so chroma
       never reads the table.
     - not yet: reconstruct does not read its copy
   * - W9
     - The search address map depended on a size order that the microarchitecture did not give,
       and the memory table lacked the new macros.
     - low
     - The copies follow the byte order of the Decoding process, which is stated, and the memory
       table lists the six macros.
     - unit-pred, every row of each copy against a plain array after random-order loads

   * - D5-1
     - The predictor's hold after a MIP block is ``B + R + 1``, but the worst-case 16x16 chain
       placed its MIP requests 12 cycles apart (``B + R`` at 64 lanes). At 13 the third request is
       at 50, and the chain ends two counts later than stated, at 306 with the four-position step
       and 432 with the two-position step. The sentence on the MIP table reads named no table and
       contradicted the chain table.
     - low
     - The chain is restated at 13 cycles, ending at 306 and 432, both before the handoff at 447,
       and the sentence names the chain table and says which requests it counts.
     - none (documents). The worst-case chain is not built
   * - D5-2
     - Section Relation to the worst case still said that MIP or MTS needs the worst-case
       schedule, while this change runs MIP first candidates and the MTS term in the DC-subset
       schedule, which gave two rules for a frame with ``mip_en`` set.
     - low
     - The sentence now says that MIP first candidates and the MTS term of pair 0 run in the
       schedule as built, and that more candidates or MTS pairs need the worst-case schedule.
     - none (documents)
   * - Q1
     - Groups were read one per cycle while the chain takes one per two cycles, so at 16x16 about
       seven group matrices waited at once, and the inner states that the traceback selects had no
       storage.
     - medium
     - Group 1 is read at ``L + 1`` and group ``j`` at ``L + 2j - 2``, so one matrix is in flight.
       Every end state keeps the chosen start state and inner states of each group of its path,
       16 bits a group, in a register that each select copies from the chosen start state.
     - unit-trellis_tu, with the checker asserting that no group matrix arrives in the cycle of a
       chain select
   * - Q2
     - An 8x8 MIP CU with dependent quantization took 77 cycles against its 76-cycle window.
     - high
     - With ``dq_en`` set the 8x8 TUs issue at ``24 + 80 q``, the 16x16 TU at 32 and Cb at 28, so
       the 8x8 window is 80 cycles and the copy reads stay apart.
     - unit-recon_dq for the issue counts with DC (8x8 TUs rebuilt in 76 of 80 cycles). Not yet
       with MIP, because the reconstruct MIP copy is not built
   * - Q3
     - The chroma notices come about 20 cycles later with ``dq_en`` set, so the binarizer's finish
       moves, although the plan said nothing after count 344 changes.
     - medium
     - Stated with an estimate of count 413 against the deadline of 431. Open until it is run.
     - not yet: a top-level run with dependent quantization on, 12-bit noise at the lowest QP,
       with the front end checker's assertion at count 431
   * - Q4
     - The loop's branch stages hold their shifts and widths for 4x4 only.
     - medium
     - The shifts are given with ``n = log2 N`` and the widths restated (``|C|`` shifted by at most
       8, a 22 by 7 multiply with one addend, a size index in the clip table).
     - unit-trellis_tu at luma 8x8 and 16x16 and chroma 8x8, every QP of every bit depth
   * - Q5
     - No test was planned for the snapshot path and the TU trellis.
     - medium
     - unit-recon_rates, unit-recon with dependent quantization on against a reference trellis that
       is checked against ``bly_model_trellis``, row starts off the 448-cycle grid and a core reset
       between decide's and reconstruct's slot of one CTU, and a planned unit test of the TU
       trellis.
     - unit-recon_rates, unit-recon (4:0:0 rows of 4x4 CUs with dependent quantization on),
       unit-recon_dq (every partition in 4:2:0) and unit-trellis_tu
   * - Q6
     - The size and the valid count of the rate set disagreed between sections.
     - low
     - Given once in Prediction and transform units and referred to. The set is valid by count 20.
     - unit-recon_rates checks the tables from count 20
   * - F1
     - P0 and P1 each read the candidate buffer one cycle before a request, on its one read port,
       and meet at counts 98, 119, 140 and 161 (block 16 against block 5 at 98).
     - medium
     - P0 loads the lists of blocks 16 to 20 into registers at counts 1 to 5, and P1 reads the list
       of block ``b`` at ``47 + 9b`` and holds it for the three candidates. The checker asserts
       one read per cycle.
     - not yet: the decide checker assertion. ``unit-trellis_feed`` starts at the former outputs
       and does not read the candidate buffer
   * - F2
     - From count 198 to 219 the search Hadamard unit is asked for two jobs in four cycles (16x16
       step 2, chroma and 4x4 step 3). A delayed 16x16 job would put ``a2`` after the step 3
       request at 220.
     - high
     - The lane's table serves 16x16 jobs first. A chroma job waits up to four cycles and a 4x4
       job up to two in the four gathers of its instance, and ``a2`` is in the list by 218.
     - not yet: ``unit-search_lane`` with the gather checker and an assertion on ``a2`` (not yet
       written)
   * - F3
     - The staggered 16x16 instances update block 20's list every two cycles, but a bank update
       reads and writes back over three, so one instance's mode would be lost.
     - medium
     - Block 20 has its own register, which inserts a cost in one cycle. The job orders of the
       banks are stated, with the quadrant changing on every 4x4 job.
     - not yet: ``unit-search_lane`` with a CTU whose best 16x16 mode of a round comes from I0,
       against the C model's lists (not yet written)
   * - F4
     - The verification plan gave no status for ``unit-mts_select``.
     - note
     - The status is stated.
     - none (documents)
   * - F5
     - The search MIP pass was to read its first row at count 24, but the boundary of block 20
       needs the row above, which the line store gives only at count 24, and must be substituted
       and averaged before the lane can use it.
     - medium
     - The pass starts at 28 and the other 20 boundaries load at 28 to 47. The last reduced sample
       leaves at 401 and block 0's MIP list is final at 415, six cycles before its readout.
     - not yet: ``unit-search_lane`` (not yet written)
   * - DQ1
     - The level reader gives the 48 level beats back to back from 266 to 313, but the inverse
       transform makes an 8x8 TU after the 16x16 TU wait 12 cycles and a 4x4 TU after an 8x8 TU
       wait 3. The last TU is then measured near 352, not near 340, which leaves 8 counts to a
       cost count of 360.
     - medium
     - The waits are stated in the schedule, and ``COST_COUNT`` is 370, which leaves 18 counts
       after the last TU and puts the decision at 405.
     - unit-decide with ``dq_en`` set, which reports the count of the last measured TU and the
       queue's largest fill, with the checker's assertion at ``COST_COUNT``
   * - DQ2
     - The first group reads leave one or two counts after the last coefficient beats, which were
       measured in one run of the scalar path.
     - note
     - None needed while the forward transform's output counts depend only on the block sizes.
       A change of modes or sizes in front of the trellis must rebuild the table.
     - the checker's assertion that each first group read follows the last beat of its TU, in
       unit-decide with ``dq_en`` set
   * - P1
     - With the bank addresses registered, the text did not say where the read data is registered.
       If the rotation followed registered bank outputs, it would run in the consumer's cycle, and
       the 4x4 loop of reconstruct counts on its second cycle starting from flops.
     - medium
     - The banks are flop arrays read directly in the cycle after the request, and the rotated beat
       is registered at the end of that cycle, so every consumer gets flops two cycles after the
       request.
     - unit-recon, every 4x4 block at 20 cycles. The beat is a register output in the RTL, which no
       assertion checks
   * - P2
     - The text said that a read sees a write of its request cycle, but not that it misses a write
       of the next cycle, although the flop banks give exactly that.
     - low
     - Both rules are stated in the Microarchitecture, Storage section.
     - unit-mem, every legal shape written in its read's request cycle and again in the next cycle,
       and random traffic compared exactly
   * - U1-1
     - No test drew a MIP TU in reconstruct, so the MIP cycle counts of the TU engine (60 and 79 at
       8x8, 102 and 157 at 16x16) were derived, not measured.
     - medium
     - The MIP figures are marked as derived until a unit test draws MIP TUs with a loaded table.
     - not yet: ``unit-recon_modes``, 8x8 MIP TUs in quadrants 0 and 3 and 16x16 MIP TUs with every
       matrix and transpose, ``dq_en`` clear and set
   * - U1-2
     - The stage's port table did not list the MIP table write inputs of its copy.
     - low
     - The four ``ctrl_mip_wr_*`` ports are listed with their timing.
     - not yet: the table load of ``unit-recon_modes``. ``unit-pred`` loads the copy alone with
       stray words, random waits and a reset warning after one write in 16. Refused writes are
       not driven into the stage
   * - U1-3
     - The original park was described for MIP TUs only. A TU of another mode read through it would
       read beat ``b`` in the cycle of its write and get the old word.
     - note
     - Other modes take the original straight from the copy, and the residual selects by the TU's
       mode. A bound checker asserts that every park read finds its beat written for the same TU.
     - the park assertion in every unit-recon run, and ``unit-recon_modes`` with DC and MIP TUs in
       consecutive quadrants
   * - U1-4
     - Prediction and transform units gave a MIP delay of one cycle per row, 80 reconstruct reads
       per CTU and DM of a MIP CU as some regular mode.
     - note
     - The delay is one cycle per row plus one, a CTU reads at most 16 rows, and DM of a MIP CU
       is planar.
     - not yet: no checker counts the table reads per CTU
   * - U1-5
     - The binarizer timing gave the 16x16 TU's last level row for DC only.
     - note
     - The MIP figure is given (count 154, ``L`` at 95), still before the entropy coder's 232.
     - not yet: a top-level run with dependent quantization and a MIP 16x16 CU
   * - U1-6
     - The table's read data feeds ``bly_mip``'s products without a register, and that path has
       not been timed. A register would make ``d`` 4 at 8x8 and use the last cycle of the 8x8
       window with ``dq_en`` set.
     - note
     - Open. The text states the untimed path and its effect on the window.
     - not yet: synthesis and timing of ``bly_pred`` with ``bly_mip_table`` in front
   * - U1-7
     - The First release section said that MIP takes no lane logic of its own.
     - note
     - MIP is named with the original park and its delay.
     - none needed
   * - K1-1
     - The text gave each angular sample the line entries ``e`` and ``e + 1``, which holds on the
       main reference only. On the projected extension two neighbours can be two entries apart
       (``A = -26``, sample (0, 3) reads entries 4 and 6), so the angles -9 to -26 would not
       match the decoder.
     - high
     - Both operand indices of a sample go through the projection on their own, and the text says
       so. The RTL prepares them that way.
     - unit-loop4_pred, every angle at every 4x4 position against the C model, and the whole loop
       in the 4x4 draws of unit-recon_modes
   * - K1-2
     - At ``A = 32`` the second index of the last sample fell past the 17 entries of the line.
     - low
     - The second index is set to the first where the first is ``ref[8]``, whose weight is 0.
     - unit-loop4_pred under random initial state, modes 2 and 34 at every position
   * - K1-3
     - The timing table did not mention the only synthesis of the loop's passes (-1.11 and
       -0.78 ns in the older flow), scaled adders linearly with width, and put a whole forward row
       pass into cycle 3.
     - medium
     - The table scales adders with the log of their width, the first cycle of each two-cycle pass
       forms butterflies or pre-adds only, the earlier figures are stated, and the loop is to be
       synthesized before its RTL lands.
     - synthesis of bly_recon_pred4 and bly_recon_prep4 (Unit test section). Not yet: the loop
   * - K1-4
     - Cycle 2 chained the 24-bit MIP carry add, the clip and the 13-bit residual subtract, about
       2.0 to 2.2 ns.
     - medium
     - Cycle 1 ends each MIP output in one carry-save tree and one carry add. Cycle 2 clips by a
       bound compare, places and subtracts, so it holds one carry add.
     - synthesis of bly_recon_pred4, and unit-loop4_pred, whose full-scale and flat draws clip
       MIP outputs at 0 and at full scale
   * - K1-5
     - No test covered the new modes, the checker list dropped the rule that stops a 4x4 CU with
       another mode, and the text still said the reconstruct MIP copy was not built.
     - medium
     - The loop now builds every mode, so the rule is gone and the checker asserts the loop's counts
       instead. The copy is described as read by the TU engine and the loop, and the Unit test
       section states what runs.
     - unit-loop4_pred, and the loop with every mode and pair in unit-recon_modes, with the checker
       asserting the loop's counts in place of the rule
   * - K1-6
     - The text said no add in the loop is wider than 25 bits, while the trellis adds 38-bit
       path costs.
     - low
     - The sentence is limited to the transforms.
     - none (documents)
   * - K1-7
     - The table port is shared with the TU engine, whose windows overlap the loop's preparation
       (block ``4 (q + 1)`` is prepared at ``101 + 80 q``), and the text did not say what the
       following record carries when the next window has no 4x4 CU.
     - low
     - The overlap and the loop's counts are stated, the engine's counts stay in its own section,
       and an invalid following record reads nothing.
     - the checker's one-requester rule (``a_table_read_alone``) in the ``all`` draws and the
       directed draw of unit-recon_modes, which places 8x8 MIP quadrants next to 4x4 MIP CUs
       (see K2-2)
   * - K2-1
     - Cycle 19 was given as a 14-bit add, while the unclipped inverse row pass reaches about
       +-31,615. A 12-bit DC block at QP' 75 with pair 0, references of 3072 and original rows
       4095, 0, 4095, 4095 / 4095 x 4 / 0, 4095, 4095, 0 / 0, 0, 4095, 4095 has
       ``r(3, 0) = 5643``. The decoder gives 4095, and a 14-bit add would wrap to 0.
     - high
     - The RTL already adds the 16-bit residual to the prediction in 18 bits before the clip, and
       the directed block passed before any change. The schedule and timing tables now say 18 bits,
       and the Transforms section gives the case.
     - the directed draw of unit-recon_modes (the block itself, then 12-bit full-scale CTUs at
       QP' 75 with every pair and both quantizers)
   * - K2-2
     - No draw placed an 8x8 MIP quadrant next to 4x4 MIP CUs, so case K1-7 was not exercised,
       and the text did not say why the 16x16 MIP reads never meet a loop read.
     - medium
     - The directed draw has quadrant 0 as an 8x8 MIP CU and quadrant 1 as 4x4 MIP CUs, with
       dependent quantization on and off, and the testbench logs every quadrant window read by
       both. The MIP table sections state the offsets of both readers and that a 16x16 CU has no
       4x4 CUs.
     - the directed draw of unit-recon_modes, with ``a_table_read_alone``
   * - K2-3
     - The flag rule of the loop gave no corner rule for block 0 at CTU column 0. At the left
       picture edge with the row above enabled, a corner taken from the line store's word ``c - 1``
       would spoil sample (0, 0) of modes 17 to 19.
     - medium
     - The lane already clears the corner of block 0 unless the token has both
       ``above_available`` and ``left_available``, and the directed CTUs passed before any change.
       The Lane signals section states the corner rule.
     - the directed draw of unit-recon_modes (every 4x4 position of CTUs in the first and last
       column and the first row, the row above on and off, modes 10 to 26)
   * - K2-4
     - The text listed the forward DST-VII pre-adds for both directions.
     - low
     - The Transforms section tables the first-cycle terms of every kernel in both directions, as
       the RTL forms them.
     - unit-loop4_xform, every pair in both directions against the C model
   * - K2-5
     - The First release section still said that no unit test draws MIP TUs, and K1-5 still said
       that the checker rule stays.
     - low
     - Both texts are brought up to date.
     - none (documents)
   * - E1-1
     - The verification plan gave no result for ``unit-mts_former`` and ``unit-inv_xform4``, and the
       11-stage sideband delay of the five-pair transform was not tied to the 13 cycles from the
       last beat to the first group that the 16x16 chain counts on.
     - low
     - Both tests and their results are in the verification plan, and the 13 cycles are broken
       down by stage. The tests count the coefficients and residuals that reach the clip limits.
     - unit-mts_former (every size, pair and bit depth, basis sign patterns, size changes under
       the ready rule, group order and the 13 cycles) and unit-inv_xform4 (every pair, 16-bit
       full-scale coefficients, residuals clipped at -4096 and 4095)
   * - E1-2
     - The area of the decide lanes assumed that DCT-VIII shares the sine products, which the built
       row pass does not, and the text gave no synthesis figure for the new transform units.
     - note
     - The estimate is restated at about 2.28 million cells for the five-pair transform. Synthesis
       of ``bly_mts_former`` with ``bly_xform_tree`` and ``bly_xform_sums`` as black boxes is the
       run that measures it.
     - not yet: see the synthesis paragraph of the verification plan
   * - E1-3
     - The text did not say where the final shift and clip of the five-pair column pass sit, which
       sets the hold register width and the stages behind the 13 cycles.
     - note
     - They sit in front of the output register, in 80 units, and the hold registers keep 27-bit
       sums.
     - unit-mts_former, with the latency of every group and full-scale TUs whose coefficients
       clip
   * - N1-1
     - The 23-cycle drain of a 4x4 TU, on which the counts of the 4x4 lane rest, was derived from
       the 16x16 and 8x8 figures with no run or checker behind it, and the chapter gave no result
       for the feed and level path.
     - gap
     - The Verification plan gives the draws and results of ``unit-trellis_feed`` and the
       synthesis of both units. The feed checker asserts every first quad and the level path
       checker every group at its count of the table, which is the last quad plus 23 plus two
       cycles per group.
     - unit-trellis_feed, all 48 4x4 TUs of every CTU, including those of engine 1 slot 1 beside
       16x16 candidate 2 on slot 0, with dependent quantization on and off
   * - N1-2
     - Prediction and transform units did not say which earlier TU a 4x4 TU waits for, and the
       chapter named the generator's check but not its rule.
     - note
     - Both texts are aligned, and the chapter states the rule. The rule now compares a TU with
       every earlier TU of its slot rather than the one before it, because the engine traces a
       slot's TUs one at a time in the order they started.
     - a copy of the generator with the 4x4 TUs of engine 1 slot 1 moved to engine 0 slot 1 fails
       with 4x4 TU 19 starting before 16x16 candidate 1 ends and waiting for its traceback (run by
       hand, not part of any target)
   * - H1-1
     - The lane reads the original store in every cycle in which a job issues. From 79 to 122 the
       MIP lane's 8x8 groups also make one job per cycle, so one store would see two reads in a
       cycle.
     - high
     - ``bly_search_mip_cost`` keeps an original store of its own, written with the lane's at
       counts 2 to 7.
     - unit-search with MIP on, every 8x8 MIP cost equal to the model's
   * - H1-2
     - The subtraction cycle moves every result one count later, and the text did not say when
       the step 2 and step 3 requests of block 20 read ``a1`` and ``a2``.
     - medium
     - The lane reads the angle two counts ahead and the block 20 register directly in the count
       before the request. ``a1`` is written at 181 and seen at 182 for the request at 183, and
       ``a2`` is written at 218 and seen at 219 for 220.
     - ``unit-search_lane`` and ``unit-search``, with the lists checker's assertions at 182 and
       219 on every CTU
   * - H1-3
     - The text did not say in which cycle a job takes its gather, and a 4x4 job that waits two
       cycles meets the instance's next 4x4 beat into the same gather.
     - low
     - The job registers its gathers at issue, and a write in that cycle lands after the read. The
       checker binds "taken before written again" at the issue cycle.
     - ``unit-search_lane``, with the lane checker's gather assertions and the longest wait per
       level reported
   * - H1-4
     - A 4x4 step 2 or step 3 job has four blocks with their own angles, so one block can be out
       of range while the others are not.
     - medium
     - A job has an empty flag per block, and the lists skip only that block's update.
     - ``unit-search_lane``, which fails unless mixed 4x4 jobs occur
   * - H1-5
     - The best angle of a block is right only if it comes from the updated list word, and it
       holds an older CTU's value until step 1 writes it.
     - medium
     - The angle is loaded from the first angle of every written regular word and block 20 list.
     - ``unit-search_lane`` from random initial state, with flat blocks, a reset in mid-slot
       followed by compared CTUs, and a failure unless ``a1`` and ``a2`` each fall on 2 and 34
   * - D2-1
     - Decide no longer reconstructs, but the Chroma choice of the Encoder algorithm still priced
       chroma by the reconstruction error. An 8-bit Cb block of 255 predicted at 250 whose
       reconstruction clips back to 255 has D = 0 and a nonzero ``Dt``, so a model written from that
       text and the hardware could choose different chroma modes.
     - high
     - The Chroma choice prices each component by ``Dt`` at ``n = 3`` with the shift of the
       Candidate price.
     - not yet at the top: decide prices chroma only once search offers more than one chroma mode.
       ``make unit-model`` prices chroma by the new rule
   * - D2-2
     - In the every-tool plan each level path keeps one TU sum, but on the 16x16 path the groups of
       candidates 0 and 1 alternate every cycle from count 276 to 289, and on the 8x8 path TUs 0 and
       1 from 218 to 221, so one accumulator mixes two TUs.
     - high
     - open, for the every-tool decide: two TU sums per path, chosen by the parity of the group's
       exit count, with the TU number carried along
     - not yet: the every-tool decide is not built
   * - D2-3
     - In the every-tool plan the coefficients ``C`` are read from the level RAM one cycle before a
       group leaves the engine and ``C'`` arrives six cycles after it, and the plan counts neither the
       flops that carry ``C`` nor a second read, which would meet the level reads at 275 to 288.
     - medium
     - open, for the every-tool decide. The decide of the DC subset parks the coefficients of every
       beat (48 x 256 bits) as they leave the forward transform
     - not yet: the every-tool decide is not built
   * - D2-4
     - The plan put the beat sum and the TU sum, 35 and 39 bits wide, in one count, against the rule
       that every add wider than 24 bits has its own register.
     - medium
     - The distortion sums the 16 lanes one tree level per register and accumulates the TU in a
       stage of its own, in 7 cycles, and ``COST_COUNT`` follows from that latency.
     - ``make unit-decide``, which measures the last TU at count 324 with dependent quantization and
       141 without
   * - D2-5
     - ``bly_inv_xform4`` is named in the every-tool plan, its unit test and the file lists, but
       decide no longer inverse-transforms and reconstruct uses its own 4x4 passes.
     - low
     - open: the module is taken out of decide's plan and stays unused until it is removed
     - elaboration of the top, which does not instance it
   * - X2-1
     - With the rebuilt transforms decide's schedule with dependent quantization breaks. Block 20's
       last coefficient beat is at 92 while feed 0 reads its first group at 80, and block 16 waits
       48 at the ``4 B - 3 B'`` ready rule, so its last coefficient lands at 120 against a first
       read at 97. Blocks 0, 1, 8 and 9 are also read before they are written, and the last TU
       would be measured past ``COST_COUNT``.
     - high
     - Decide's forward transform is built with ``FEEDS_INVERSE`` clear and applies ``2 B - B'``.
       The first reads of the feeds and ``LEVEL_READ_COUNT`` are derived from
       ``fwd_xform_latency`` and the beat read counts. With the MIP counts of W3 feed 0 reads
       first at 102 and ``LEVEL_READ_COUNT`` is 285, so ``COST_COUNT`` is 362 and the decision is
       final at 397.
     - ``make unit-decide``, whose checker asserts every first read against the coefficients
       written and every TU done at ``COST_COUNT``
   * - R3-1
     - The clear of the expected-bits registers had no count. Built into the count-23 shift,
       ``H(0)`` at count 18 would read ``G(W - 2) + G(W - 1)`` of the previous row (``T`` = 512 and
       both ``e`` = 16 give 4,096 and ``dqb(0)`` = 24), so a flat CTU 0 gets ``QP_BASE + 12``
       instead of ``QE(0)``, which is ``QP_BASE - 12`` here.
     - medium
     - Both registers are cleared at count 0 of the search slot of ``first_col``, which is a row of
       the count table, and the checker asserts that both are zero at count 18 of CTU 0.
     - ``make unit-sched``, scenario extremes: rows back to back, every even row ending in two
       noise CTUs far below their estimate and every odd row flat, with ``QP(0)`` of each row
       compared with the reference
   * - R3-2
     - Without the floor QP' 0 is a normal operating point. At 12 bits in 4:2:0 with bpp16 = 32 and
       ``QP_BASE`` = 56, three flat CTUs and then noise of about 4 LSB take the opening steps to 44,
       32 and 20 and ``QP(3)`` to 0. The levels then pass 432 records, the CTU falls back, and with
       ``dqb`` at -12 about five CTUs fall back in a row. A CTU just below 432 records can also miss
       the binarizer's deadline at count 431, a fallback that the model does not predict.
     - medium
     - Rate control holds every CTU at or above a load floor, a line of 6 QP' steps per octave of
       complexity set where the coder is expected to need 420 of its 440 cycles, lowered by a relief
       of up to 24 steps that CTU ``k - 3`` earns with its spare cycles, and the estimate is held 7
       steps above the relieved line. On the stimulus of ``rc_floor`` CTU 3 is coded at QP' 14 or 15
       in 388 to 401 cycles and no CTU falls back. A change from predictable content to noise can
       still cost up to three fallbacks for coder cycles, 2 of 22,986 CTUs on the fit set. The
       floor costs 3.6 points of slot fill with every tool. The case is described in Rate control,
       sections Load floor and Fallback bound
     - ``rc_floor`` at 256 and 640 wide: no fallback for coder cycles or bins, at most one per slice.
       ``make unit-sched``, scenario relief, with every relief from 0 to 24
   * - R3-3
     - The timing table of the architecture was stale for ``bly_rate_ctrl``, which gained the
       ``P`` table, the 10 x 9 product, two ``G`` registers and a count-20 chain of an add and two
       clamps.
     - low
     - ``bly_rate_ctrl`` registers the QP limits at count 19, so count 20 holds one add and one
       clamp. It was synthesized and timed again and its row updated. ``bly_seq`` did not change
     - ``make run-synth-bly_rate_ctrl`` and ``make run-sta-bly_rate_ctrl``, 3,408 cells and
       +566 ps
   * - R3-4
     - Rate control and the control chapter said that code reports its bits by code count 444,
       and the entropy coder chapter says 437 at the latest.
     - low
     - 437 is stated once, in the entropy coder chapter, and the other documents cite it. The
       checker asserts that ``code_rc_bits_valid`` comes no later than ``CODE_BITS_LAST_COUNT``
     - ``make unit-sched``, which reports at counts 5, 200 and 437. Every top-level test carries the
       checker
   * - R3-5
     - The fill shortfall was explained wrongly. With the flat slots at 100% the every-tool mean
       would still be about 91%, and gradient and noise lose further points. "The target cannot be
       met on them" rewrote a target, the chroma format of the measurement was not stated, and
       4:0:0 was not measured.
     - medium
     - Rate control gives the points that each image takes off the mean, the fallback CTUs per
       slot and the 4:0:0 figures, and the miss is a known issue in both formats. The cost of the
       opening steps is not separated
     - ``make measure-slot-fill`` and ``make measure-slot-fill-400``
   * - R3-6
     - The signs and ranges of the opening clamp were not given. ``R - 12`` can be negative (8
       bits, ``QP_BASE`` = 4, ``QE(0)`` = 30 gives ``clamp(30, -8, 16)``, and -8 in an unsigned
       7-bit width is 120), and a ``BASE_QP`` above ``QP_MAX`` of the frame's bit depth would put
       ``QP(0)`` more than 12 from ``R`` and fire the checker.
     - low
     - Rate control gives ``lo = max(R - 12, 0)`` and ``hi = min(R + 12, QP_MAX)`` and cites the
       configuration check, which already refuses a ``BASE_QP`` above ``QP_MAX`` of the frame's bit
       depth, including after a change of depth
     - ``make unit-sched``, scenario bases, with ``QP_BASE`` 0 to 11 and ``QP_MAX - 11`` to
       ``QP_MAX`` at every depth, each with a flat and a noise first CTU. The change of depth
       between frames that keeps ``BASE_QP`` is not yet covered
   * - R3-7
     - Nothing showed that ``F`` covers a fallback CTU at QP' 0 or that the reserve covers the
       widest QP delta, and from ``k = 3`` a QP can step from 0 to 75 between CTUs.
     - medium
     - Rate control cites the Bitstream specification. A fallback CTU carries no QP delta and its
       offsets take 9 bits at a step set by the bit depth alone, so ``F`` does not depend on the
       QP. The QP delta of a normal CTU is in its own bound, which the commit rule tests. No step
       limit is added
     - not yet. The 12-bit slice alternating complexity 0 and full-scale noise with its last CTUs
       forced to fall back does not exist
   * - R4-1
     - The binarizer's deadline at count 431 is still a fallback that the model does not predict, and
       the load floor now makes it reachable. Rate control gives 438 cycles (430 of the 432 records)
       for the largest normal CTU on the fit set. It says that ``rc_floor`` counts "every such CTU"
       as a time fallback but gives no record count for "such". The bound allows one fallback a
       slice for any reason while the model codes the stimulus with none, so it accepts exactly
       the RTL slice that differs from the model's. The sentence that kept R3-2 open was removed.
     - high
     - Make the deadline visible to the model. Either the Bitstream specification gives the record
       count up to which the binarizer always finishes by count 431 and the commit rule falls back
       above it, or the binarizer is scheduled to finish 432 records by count 431. The
       ``rc_floor`` bound then requires slices equal to the model. The deadline part of R3-2 stays
       open until then
     - ``rc_floor`` comparing every slice with the model, and a new directed top-level case with one
       CTU at 429 to 432 records, which must finish by count 431 or fall back as the model predicts
   * - R4-2
     - The relief brings R3-2 back where gradient turns into noise. At 12 bits in 4:2:0 with
       ``bpp16`` = 32, CTU ``k - 3`` is gradient coded on its load line in about 250 cycles, the
       figure Rate control gives, so ``rl(k) = floor(170 / 16) - 0 = 10``. CTU ``k`` is the
       ``rc_floor`` noise (``X`` = 1449, ``QN`` = 14), so ``QF(k)`` = 4, ``QEu(k) = max(-1, 11) =
       11`` and ``QP(k) = 11 + dqb(k)``. That is 4 to 7 for ``dqb`` of -7 to -4 after an
       underspending gradient, which is fit margin -58 to -55. The table gives up to 486 and 497
       cycles near there, and R3-2 recorded 514 to 559 at QP' 0 to 7. CTUs ``k + 1`` and ``k + 2``
       read the other gradient CTUs, so three of R3-2's six fallbacks remain. ``rc_floor`` starts
       from CTUs of complexity 0, which by the text never give relief, so the relief and the
       claim of at most three fallbacks are never tested. The relief also overshoots in steady
       content. The fit set has normal CTUs at 438 cycles and 2 coder-cycle fallbacks against
       the 420 the line is set for, and the table's envelope moves by up to 16 cycles a step in
       4:2:0 and 39 in 4:0:0, not the "about 10" that the divisor of 16 rests on.
     - medium
     - Cap ``rl`` at what the fit table allows without passing 440 (1 step in 4:2:0, where -49 gives
       431 and -50 gives 442) and refit with the relief in the loop until no normal CTU of the fit
       set passes 420. If the relief is kept as it is, state "at most three coder-cycle fallbacks
       per change of content" as a bound and keep R3-2 open for that case
     - A new ``rc_floor`` variant with a row of the 12-bit gradient picture, then the noise, checked
       against the stated bound and the model. A ``make unit-sched`` scenario drives ``C`` and the
       margins so that ``rl`` reaches 0, 24 and both clamps
   * - R4-3
     - The lift ignores the target. With ``rl`` = 0 in 4:2:0, ``QEc`` exceeds ``QL + 7`` only for
       ``L`` of 173 and above at 8 bits (189 at 10 bits, never at 12) at 16 sixteenths, and never at
       24 sixteenths and above. So ``QEu`` no longer depends on ``bpp16``. On the ``rc_floor``
       stimulus at 16 sixteenths the opening steps again give 44, 32 and 20, ``D(3) = 22 + 1 + 1
       - 720`` with ``s`` = 7 gives ``dqb(3)`` = -6 again, and ``QEc(3)`` = 6 loses to 21. CTU 3
       is therefore coded at QP' 15 and spends 975 bits against ``T`` = 256. CTUs 4 and 5 are set
       before that spend is reported. A bits model fitted to the document's own figures (975 bits
       at QP' 15, halving every 7 steps, bound 10% above the bits) reproduces its QP' 17 to 22 at
       32 sixteenths. At 16 sixteenths it gives four budget fallbacks in each 16-CTU and each
       40-CTU slice. The bound is stated only at 32 sixteenths.
     - medium
     - Scale the lift with the target as ``QEc`` does, ``QEu = max(QEc, QL + 7 - floor(7 x
       (L(bpp16) - 40) / 8))``, which gives 14 at 16 sixteenths and 4 at 48. The same bits model
       then gives at most one fallback a slice at 16 to 48 sixteenths. Check it on the C model and
       state the ``rc_floor`` bound at 16, 32 and 48 sixteenths and in 4:0:0
     - ``rc_floor`` at 16, 32 and 48 sixteenths in 4:2:0 and 4:0:0, and a ``make unit-sched``
       scenario that compares ``QEu`` at the three targets with the reference
   * - R4-4
     - The worked example and the bound cannot be rebuilt from the text. They need ``X(3)`` = 1449,
       ``C(0)`` = 13, ``U(0)`` = 22, 401 cycles and 975 bits. The stimulus gives no sample value for
       the flat CTUs, no noise generator or seed and no picture height. The bound says "up to 6
       LSB either way" and the fit set "amplitudes of 2 to 16 LSB", without saying whether an
       amplitude is a peak or a range or which amplitudes were coded, so the fit set of 22,986
       CTUs cannot be recounted. With random noise the bound also depends on a chosen seed.
     - medium
     - Define the stimulus once in the verification plan: flat value, noise from a named LFSR with
       polynomial and seed, range in LSB, 256x32 and 640x32, the amplitudes, depths and targets of
       the fit set. Mark ``U(0)``, ``C(0)``, the cycles and the bits as model results with the make
       target that produced them
     - ``rc_floor`` built from that definition. A ``make unit-sched`` case drives ``X``, ``C``,
       ``U`` and ``E`` of the example directly and expects ``QN(3)`` = 14, ``QF(3)`` = 14 and
       ``QP(3)`` = 15
   * - R4-5
     - The new assertion "``rc_qp_q`` is never below ``QF(k)``" has no window. ``QF(k)`` is formed at
       count 19 but ``rc_qp_q`` holds ``QP(k - 1)`` until count 20. Take CTUs 3 to 5 flat at
       QP' 0 (``QE`` 0, ``dqb`` -12, ``QF`` 0), then CTU 6 noise with ``QF(6)`` = 14 (relief 0
       from flat CTU 3). At count 20 the register holds 0 against 14, and the checker fires on a
       correct design.
     - low
     - Write it as "from search count 21 to 447 of CTU ``k``, ``rc_qp_q`` is at least ``QF(k)``",
       with ``QF(k)`` held by the checker
     - ``make unit-sched``, a scenario of flat CTUs at QP' 0 followed by a noise CTU
   * - R4-6
     - "Load margin" means two numbers that differ by ``A``. The fit and its table use ``QP -
       floor(3 x L / 4)`` (anchor -48), while the relief, the register and the worked example
       use ``QP - QN`` (92 for CTU 0). The relief also puts ``C`` (coder cycles) beside ``c``
       (depth code), and the cited section of the Bitstream specification uses ``G`` for groups,
       which is expected bits here.
     - low
     - Call the fit quantity the fit margin, or give the table in ``QP - QN``. Rename the coder
       cycles of rate control (``Y(j)``, for example)
     - none, text only
   * - E3-1
     - The unit test and the generator take the former's latency from ``bly_tools_pkg``
       (``MTS_FORMER_LEAD``, ``mts_former_latency``), the package the RTL is built against, and the
       stage checkers follow the generated table. Case: one more register before the group output
       and ``MTS_FORMER_LEAD`` raised to 12. ``unit-mts_former`` still passes (it expects 12 + B),
       the generator moves the 16x16 record to 373 and every checker follows, while the document
       still gives 12, 15 and 27 cycles, 372 and 75 cycles of margin. Nothing checks the large lane
       table as written.
     - medium
     - Hold the first group to the literal 12, 15 and 27 cycles of the specification in the unit
       test, and make the generator fail unless the former's latency is ``11 + B`` and the 16x16
       record lands at 372.
     - none yet. ``unit-mts_former`` once its expected latency is a literal
   * - E3-2
     - The breakdown of the latency adds up to ``12 + B``: five row stages, five column stages,
       the group store write and the output register are 12, plus ``B`` in the transpose stores. A
       4x4 TU leaves the store through the bypass in the cycle it arrives, so the text gives 13
       cycles where the formula and the figures give 12. The drain costs ``B - 1``, because it
       starts in the cycle of the last beat.
     - low
     - Say that the transpose stores add ``B - 1`` cycles and the other stages 12.
     - ``unit-mts_former``, 4x4 TUs at 12 cycles (see E3-1)
   * - E3-3
     - The datapath table of Decide lanes still gives the 16x16 chain as ending at 358 for the
       chosen lanes and about 358 for two lanes, while The 16x16 chain gives 372. A tester can
       take either figure.
     - low
     - Change both to 372 and about 372.
     - none, text only
   * - E3-4
     - The text says the former "is far smaller (section Verification plan), so the figures below
       are upper bounds". That section says that no cell count or slack of the former is known,
       and the 2.05 million cells are scaled from the first-release transforms. The claim has no
       measurement behind it.
     - low
     - Call the figures estimates until the synthesis run finishes, and drop the reference.
     - ``make run-synth-bly_mts_former``, not finished
   * - E3-5
     - ``bly_xform_sines`` is said to multiply the same input lane by the same magnitudes in both
       sets, which would give 327 products and not 372. Lane ``n`` of the DCT-VIII set needs the
       magnitudes of DST-VII column ``N - 1 - n`` (4-point lane 2: column 2 holds only 74, column 1
       holds 29, 55, 74 and 84). From the integer DST-VII tables we get 327 distinct products per
       lane for DST-VII alone and 372 for columns ``n`` and ``N - 1 - n`` together, so the count is
       right and the reason given is wrong.
     - low
     - Say that the DCT-VIII set reuses the lane's DST-VII products and adds 45 for the
       mirrored columns.
     - none, text only
   * - E3-6
     - The stimulus of ``unit-mts_former`` does not force the tight cases of the group store.
       (a) The TU after next writes a half in the cycle after the last read of that half: three
       8x8 or three 16x16 TUs back to back, or decide's 8x8 TU 1 writing at 150 into the half of
       16x16 candidate 2, last read at 149. (b) A TU completes in the cycle of the previous TU's
       last read: a 16x16 TU, a 4x4 TU 31 cycles later, then a 4x4 TU. With random sizes these
       come by chance, and no planted fault has been run on this version.
     - low
     - Add directed sequences for (a) and (b) with cover points counted in the result, and a
       planted copy that loads the framer counter one lower or keeps the half select, which must
       fail.
     - ``unit-mts_former``, directed part not yet written
   * - E3-7
     - No fault. We worked the large lane through ``11 + B`` and ``2 B - B'`` for all 21 TUs:
       last groups, choices, first quads with slot parity, last groups out of the engine and
       ``J``, 16x16 chain 74 to 372, 75 cycles to 447. We also checked 8x8 TU 0 at 151 after
       candidate 2 at 150, pair store reads at 1, 2 and 5 mod 8, 16x16 level path parity,
       8x8 slot spacing of at least 34 and ``k``, ``k + 2`` at least 8 apart, and engine 1 at
       160 with two busy TUs. The group store half and completion rules hold for any ``B`` and
       ``B'``, the bank maps put every column and group in 16 banks, and the store sizes come to
       24,576 and 40,960 bits.
     - none
     - none
     - the generator's checks and ``unit-trellis_feed`` at the table's counts
.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - M5-1
     - The Search and decide stages chapter, which the microarchitecture includes and which section
       Search and decide with every tool names as the schedule as built, still says that the MIP
       lane is not instanced and that its list stays empty. Its search table has no MIP row (table
       reads 28 to 395, last reduced sample 401, jobs 42 to 409, last MIP result 417) and puts the
       last Hadamard result at 253. Its checker list asserts that no luma list holds a MIP mode and
       that every first candidate decide predicts is a regular mode. Take a MIP-on CTU of a 12-bit
       checkerboard in which a MIP mode is among the three best. The documented search and decide
       checkers fire, while the other chapter's checker and unit-search expect that MIP mode.
     - high
     - Add the MIP rows to the search table and drop the sentence about the empty list. Limit
       both checker bullets to CTUs whose frame context has MIP off. Let the second-release decide
       paragraph take MIP first candidates.
     - unit-search, with each stage checker bullet traced to one assertion
   * - M5-2
     - Neither chapter says how a MIP list word is emptied at the start of a CTU. The regular list
       always gets planar as a block's first job, but with MIP off every MIP job is empty, and an
       empty result never reaches a list. Take CTU c with MIP on as the last CTU of frame A, and
       then CTU c + 1, whose token names frame B's context with MIP off. By the text, the MIP words
       still hold c's modes, so the merge at 421 + b hands MIP candidates to decide in a frame with
       MIP off. A reset in mid-pass leaves words behind in the same way.
     - medium
     - State the rule once: the first MIP job of each block in a CTU writes its word, with an
       empty list when the job is empty, or the lists unit clears both list sets at a named
       count. The checker asserts an empty MIP list at the readout with MIP off.
     - unit-search (every fifth CTU with MIP off), once the rule is written into the text
   * - M5-3
     - No test resets the MIP lane. unit-search has no reset, no random initial state, no 4:0:0,
       no row above turned off and no gaps. unit-search_lane has resets but runs with MIP off.
       Untested case: core_rst_warn at search count 300 of a MIP-on CTU, while a table row is held,
       a reduced-sample word is half written and list banks are mid-update, then a token in the
       first cycle after reset. Also untested: slices that may not predict from the row above, on
       rows 1 and 2, where block 20's top comes only from substitution at count 24.
     - medium
     - Add these to unit-search: resets at counts 30, 150, 405 and 419 of MIP-on CTUs with random
       initial state, rows with prediction from above off, one 4:0:0 frame and gaps between CTUs.
       The requirements ask for each reset in mid-traffic and an access right after it.
     - not yet
   * - M5-4
     - The margin at the readout is two cycles, not three. By the list rule, a read at t + 12 sees
       a write made at t + 11, which is why one block waits three cycles. So the merge read of
       block 0 at 421 sees writes up to 420. Move the last group's jobs three counts later (405 to
       412). Block 0's quadrant-0 job of the second transpose is written at 421 and misses the
       read. The old figure of six was five by the same rule.
     - low
     - Say two cycles to spare. Say whether a list read sees a write made in its own cycle, and
       assert that the last MIP list write is by 420.
     - search checker (final by 418), once the read rule is stated
   * - M5-5
     - Counts are given twice with different values. One sentence has block 20 substituted at 25
       and averaged at 26. Another has the gather substitute one block per count from 24 and
       average two cycles later, so block 20 is at 24. One sentence has one 4x4 job every two
       cycles. Another has a group's eight jobs in the eight cycles after its last reduced sample,
       so 402 to 409 are back to back. A tester cannot tell which count to assert.
     - low
     - Give one count per event: the k-th block of the work order is substituted at 24 + k,
       averaged at 26 + k and loaded at 27 + k. State that 4x4 jobs run eight back to back in
       every 16 cycles.
     - search checker, gather and job counts
   * - I5-1
     - With the chroma marker at 100 on a two-beat line 0 (``tlast`` 101), a two-beat line 1 (102,
       103) and the luma start of frame at 104, the chapter writes the held lines at 104 and 105 and
       counts ``LINE_SHORT`` at 108 and 109. The Interface specification took 104 as ``x`` for every
       held line and counted both at 108, with no rule for two events of one stream at one edge. A
       counter clear completing at 109 left 0 by the specification and 1 by the chapter, and a core
       reset with its warning at 109 counted two lines against one. Four one-beat lines at 100 to
       103 counted at 108 to 111 against 108 for all four.
     - medium
     - The Interface specification counts a chroma line at ``w + 4`` with ``w = max(x, w' + 1)``,
       where a held line takes the edge of the luma start of frame as ``x``, so held lines count in
       the order of their lines, one edge apart.
     - ``chroma_lead_lines`` (two and four held lines, counter read on every second edge from
       ``t + 6``). The clear at ``t + 5`` and the core reset with its warning at ``t + 5`` not yet
   * - I5-2
     - A line that is not held but ends while held lines wait is counted behind them. With the
       marker at 100 on a four-beat line 0 (held), a one-beat line 1 at 104 and the luma start of
       frame at 104, line 1 is written at 105 and counts at 109, where the specification and the
       chapter's phrase "a line that is not held counts at its own tlast as before" give 108. Four
       held one-beat lines and a one-beat line 4 at 104 give 112 against 108, and back-to-back
       frames with the next frame's line 0 behind three queued lines give 112 against 109.
     - medium
     - The rule of I5-1 covers the case, ``x`` being the line's own ``tlast``. The chapter's phrase
       still has to be limited to a line that ends while the queue is empty.
     - ``chroma_lead_lines`` (a second line ending at the luma marker), ``chroma_queue_join`` (lines
       ending at ``t``, ``t + 2`` and ``t + 3`` behind four held lines), ``chroma_queue_closed``
       (the next frame's line 0 behind three queued lines)
   * - I5-3
     - Unpaired held lines counted at other edges than the specification's ``m + CHROMA_LEAD + 4``.
       (a) The window of a marker at 100 runs out with one-beat lines at 100 to 103, and one-beat
       lines 4 and 5 follow at 104 and 105. The chapter counts ``NO_SOF_LINE`` at 108 to 113 in line
       order, the specification gave 108 for all held lines and 107 and 108 for lines 4 and 5.
       (b) Held lines at 100 and 101 are dropped by a new marker at 102 and count at 105 and 106,
       against 108. (c) In case (a) with a one-beat chroma line on every later edge, six
       ``NO_SOF_LINE`` events wait at 105 and five after each send, while the specification allows
       three waiting events of one kind and the chapter gives no depth.
     - medium
     - (a) and (b): the Interface specification counts a dropped held line from its drop edge
       plus 3 and every chroma ``NO_SOF_LINE`` one edge after the one before, in line order. (c) is
       open: the depth of the waiting chroma ``NO_SOF_LINE`` events, or a rule that keeps later
       lines at their own ``x + 3``, is not decided.
     - ``chroma_lead`` for one dropped line of two beats, by count only. ``chroma_window_drops``
       for (a) with four held lines, and with two held lines and a line that ends at ``m + 4``, and
       for (b). The depth of (c) not yet, because it is not decided
   * - I5-4
     - A luma start of frame that is granted at 102 but finds its first half still holding the
       previous frame's row, ready and not fetched, after a marker at 100 on a two-beat line 0. The
       chapter drops line 0 at 102 and counts ``NO_SOF_LINE``, ``OVERRUN`` and ``FRAME_SHORT`` at
       105. The specification paired the line with the new frame and counted ``LINE_SHORT`` at 106.
     - medium
     - The Interface specification lists the failed claim among the drops of held lines in Start
       of frame and pairing, in ``NO_SOF_LINE`` of Events, counters and interrupt, and in Errors
       under input faster than the encoder.
     - ``chroma_claim_overrun``
   * - I5-5
     - A closed frame's queued lines are written late into the half that the next frame has
       taken. Frame A pairs at 104 with four held one-beat lines, and the luma beat at 105 carries
       ``tuser`` and ``tlast``, so frame B opens in the half A freed. The chapter writes A's lines 1
       to 3 there at 105 to 107 while B's row 0 fills it, which its Row buffer rule counts as an
       overrun of B. The specification defines an overrun only by a stream beat, so B must be
       encoded. The write has no use, and the width and bit depth it is clipped with are not given.
     - medium
     - Open. The Interface specification counts such a line at ``w + 4`` as a line of its frame and
       defines no overrun for it. The chapter still writes it into the freed half, and whether it
       is only popped at its turn is not decided.
     - ``chroma_queue_closed`` for the counts of the queued lines as lines of the closed frame and
       for the next frame coded whole with no overrun. The write into the freed half not yet,
       because it is not decided
   * - I5-6
     - 4:0:0 and the lead window. (a) After a 4:0:0 frame, a 4:2:0 frame whose chroma marker leads
       by 2 cycles never pairs if every chroma beat, marker included, is discarded, and its chroma
       lines count ``NO_SOF_LINE`` with no row made ready. (b) Held lines of a 4:2:0 frame dropped by a
       4:0:0 grant count nothing by the chapter and ``NO_SOF_LINE`` by the specification.
     - medium
     - The Interface specification lets a marker pair in the lead window of a 4:2:0 frame whatever
       frame was opened last, and discards held lines without a count when a 4:0:0 frame drops them
       or the last frame opened is 4:0:0. The chapter's opening sentence on 4:0:0 still discards
       every chroma beat and has to take the same exception.
     - ``chroma_lead_pair`` for (b), ``chroma_lead`` for a window that runs out after a 4:0:0 frame.
       (a) not yet
   * - C1-1
     - A register warning in the second access cycle of a MIP table write. ``preset_n`` falls
       before edge 100 and rises before 104, the write has its setup in cycle 101 and its access
       cycles in 102 and 103, and ``rst_n`` falls before 104. The warning in cycle 103 holds the
       access with ``pready`` low, but the chapter gated the write strobe with the core gate only,
       so the word was written in the warning cycle. The access restarts after release and
       completes with ``pslverr`` under the core reset, which must change nothing. Without the core
       reset the word is written twice. The prepare strobe also read the table copies in a register
       warning that falls on the first access cycle.
     - medium
     - ``ctrl_mip_wr_valid`` is the AND of the second MIP flop, the ``pready`` flop and the core
       gate copy, so it is never high while ``pready`` is low. ``ctrl_mip_wr_prepare`` is gated by
       the core gate copy, which is also low in a register warning. The control chapter says so
       under Registers.
     - ``unit-ctrl`` (a register warning in each access cycle of a MIP write, with and without a
       core reset that covers the restarted access), the assertion ``a_mip_write_completes`` of the
       register file checker, and the ``bly_reg_file`` proof of ``make formal``
   * - SC-1
     - A stall of a payload beat wastes two reads, not one. With ``SLOT_BEATS`` = 20, a payload
       that fills the slot and ``m_slice_tready`` low in the cycle of beat 10 only, the word read in
       the cycle before the stall arrives while beat 10 is held, and the word read in the stall
       cycle arrives after the send flag has cleared. Neither is loaded. The chapter said at most
       one word goes unused.
     - low
     - The control chapter says that the words read in the stall cycle and in the cycle before it
       are never used. No checker bounds the unused reads of a slot.
     - text only. ``unit-sched`` ``cut`` stalls a payload beat and checks every transferred beat
   * - SC-2
     - Cases worked without a fault: back-to-back slots from the last-slot term with a payload that
       fills the slot (last read at beat ``SLOT_BEATS - 2``, no read in the switch cycle, new record
       in the first cycle of the next slot), a stalled last beat followed by a dropped slot, a closing
       beat transferred at the first edge of the next slot, a core reset in mid-slot under the
       third synchronizer stage, a warning in the cycle of ``sched_sbuf_slot_done``, the shortest
       slot with an empty payload, a stalled header beat and power-up from X.
     - none
     - none
     - ``unit-sched`` (``cut``, ``boundary``, ``frames``, ``reset``, ``readback``), the proofs
       ``bly_slot_sched_stream`` and ``bly_slot_sched_slots_bmc19``, which check the cycle of
       ``sched_sbuf_slot_done`` and that it never meets a read
   * - SF-1
     - Held chroma lines at a luma start of frame that takes a bank committed at ``t - 4``. Bank B
       (8 bit, or 4:0:0, or out of range) is committed at 100, chroma lines of one beat end at 100
       (marker) to 104 and the luma start of frame is at 104. The chapter wrote the head of the
       queue from the cycle of the luma start of frame, in which the registers still offer the
       active bank and the grant is not known, so line 0 was clipped with the wrong depth or
       written for a refused frame. Deferring the writes a cycle would have put five lines in a
       queue of four.
     - medium
     - The input decides on every beat in s1, the cycle after the edge at which it is transferred,
       and the sinks pack, clip and write from s2 on, so nothing of the beat of edge ``t`` is
       written before the grant. The pairing, the claim of the first half and the width and depth
       of the held lines come from the bank offered in s1, which is the one the registers take at
       the end of s1. The queue's timing and its bound are those of the chapter before the
       change, because the grant is still known in s1. The Input chapter says so under Frames and
       pairing.
     - ``unit-input``, which offers each frame's bank only from the edge of its start-of-frame beat
       on, so the beat's cycle offers the bank of the frame before (chroma markers 2, 4 and 6
       cycles ahead, a refused frame, every bit depth, with the real frame contexts), and the
       top-level tests ``chroma_lead_lines`` and ``chroma_lead_pair``
   * - SF-2
     - A one-beat first luma line of a frame that takes a bank committed at ``t - 4``, with a
       one-beat line 1 in the next cycle. The word of line 0 seemed due in the beat's cycle, before
       the depth and grant are known, and deferring it would meet line 1 on the single write port.
     - medium
     - As SF-1: the luma word of the beat of edge ``t`` is packed and clipped in s2 with the width
       and depth decided in s1, from the bank the frame takes, and written in s3. Each beat keeps
       its own pipeline slot, so line 1 follows one cycle behind, and the row-ready pulse keeps its
       two cycles.
     - ``unit-input`` as for SF-1, with short lines and widths that are not multiples of 16 at every
       depth. One-beat lines at ``t`` and ``t + 1`` not yet
   * - SF-3
     - A start of frame at the edge at which the ``preset_n`` warning starts is taken by the frame
       contexts in the warning cycle, while the Resets section said that no state passes between
       the reset domains in a warning cycle.
     - low
     - The Resets section names this case as the one exception.
     - ``apb_reset_sof`` (start of frame on each edge around the register reset)
   * - SF-4
     - The start of frame at the warning edges of ``rst_n`` after the third synchronizer stage: the
       control branch's text took edges 1 to 3 as numbered, this change refuses edge 3 and loses
       the event of edge 2.
     - medium
     - The Resets section gives the merged rule: edges 1 and 2 numbered, the ``CONFIG_ERROR`` or
       ``FRAME_DROP`` of edge 2 lost, edge 3 refused and not numbered, and a start of frame held
       through the reset transferred at the sixth edge after the rise. The input reads
       ``rst_warn_next`` of the third stage.
     - ``unit-ctrl`` (start of frame in each reset's warning cycle), the top-level tests
       ``core_reset-1``, ``core_reset-2`` and ``reset_traffic``
