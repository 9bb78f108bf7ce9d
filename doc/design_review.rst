Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and saw only the
requirements and the plan. They worked concrete cases through it and reported faults they could
show. A second reading of the plan against the requirements added cases D1 to D5. The move of
the CTU-sized arrays into RAM was read the same way, against the requirements and the
microarchitecture only, before its RTL was written, and gave cases S1 to S14. The MIP table copies
and their write path were read the same way and gave cases W1 to W9. Each finding
below was fixed in the plan or the specification. The last column names the test or run that
covers it, or says that it does not exist yet.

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
     - not yet: the trellis is not built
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
     - MIP in search runs at 128 MACs per cycle, fed first 48 weights per cycle and after W1 one
       64-byte row held for up to 16 cycles.
     - unit-pred runs the search MIP lane alone. It is not yet instanced in search.
   * - A9
     - Decide's 63 MIP candidates need 6,144 weight reads, 512 cycles at 12 per cycle.
     - high
     - Decide's table copy reads 64 weights per cycle.
     - unit-pred runs ``bly_mip`` on a ``bly_mip_table``. Decide has its copy but predicts DC only.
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
     - unit-ec worst-case runs, which finish the largest kept CTU by count 393
   * - D9
     - The generic pipelined predictor, transforms and quantizers take 42 cycles from a 4x4 block's
       issue to its reconstruction, against 20 for the z-order loop.
     - high
     - Reconstruct has a dedicated 4x4 loop of 18 cycles for DC and DCT-II. With the trellis it
       needs two cycles more than the window, which is open.
     - unit-recon, which fails a run if any block takes more than 20 cycles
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
     - The lane reads 16x16 at counts 24 to 71, 8x8 at 72 to 135 and 4x4 from 136 to 391.
     - unit-pred checks the order, the 80 reads, the 368 output cycles and the latency of the
       lane. The search checker does not yet assert it, because the lane is not in search.
   * - W3
     - Decide's 96 MIP row reads delay ``bly_pred`` by one cycle per row, so in an all-MIP CTU the
       16x16 predictions end at 95 and the trellis runs pass the cost deadline.
     - high
     - Stated in the decide schedule. The schedule must be restated, or ``bly_mip`` must read the
       next block's rows while the current one streams, before decide predicts MIP.
     - not yet: decide predicts DC only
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

