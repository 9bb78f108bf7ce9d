// PLANNED SLOTS
// Rows are placed in the order they become ready, across frames, with the row start rule of the
// specification. Slices are then matched against the planned slots by the frame number and row
// in their headers.
bly_tb_frame live_frames[$];  // granted frames with rows still to place
bly_tb_frame open_frame;  // last granted frame until it is closed
bly_tb_slot planned[$];  // placed slots not yet received
bit allow_drops = 0;  // slots may be dropped behind a long stall
longint unsigned ignore_before = '1;  // slices that start earlier belong to an abandoned frame

// the two rows started last
int rows_started = 0;
longint unsigned previous_row_start;
longint unsigned previous_period;
longint unsigned previous_slot_end[2];

// frame contexts: the frame in each entry and the cycle from which the entry is free
bly_tb_frame ctx_owner[2];
longint unsigned ctx_free_at[2];
localparam int RELEASE_MARGIN = 8;  // release and a start of frame this close may go either way

// MEASUREMENTS
int unsigned slices_checked = 0;
int unsigned slices_cut = 0;
int unsigned slices_dropped = 0;
int unsigned slices_ignored = 0;
int unsigned rows_late = 0;
longint worst_start_error = 0;
longint unsigned worst_latency = 0;
longint unsigned last_slice_end = 0;
int worst_latency_period = 1;
int unsigned ctus_checked = 0;
int unsigned decisions_checked = 0;
int unsigned fallbacks = 0;

// cover points of the test plan
int unsigned row_start_terms[4];  // rows whose start each term of the row start decided
int unsigned narrow_rows = 0;  // rows of fewer than R_MIN CTUs
int unsigned last_beat_stalls = 0;
int unsigned frames_closed_first_row = 0;
int unsigned frames_closed_later_row = 0;
int unsigned frames_closed_last_row = 0;
int unsigned apb_resets_mid_slot = 0;
int unsigned core_resets_mid_slot = 0;

// events as the testbench expects them to be counted
int unsigned frames_short = 0;
int unsigned frames_dropped = 0;
int unsigned frames_refused = 0;  // out-of-range configuration

// FRAME NUMBERS
// Every start of frame accepted while the encoder is enabled is numbered, refused ones included.
bit enabled = 0;
int next_frame_number = 0;
int number_before_reset = 0;

// A core reset abandons every frame in flight and every planned slot.
function automatic void core_restart(longint unsigned reset_cycle);
  rows_started = 0;
  live_frames.delete();
  planned.delete();
  ctx_owner[0]   = null;
  ctx_owner[1]   = null;
  ctx_free_at[0] = 0;
  ctx_free_at[1] = 0;
  ignore_before  = reset_cycle;
endfunction

function automatic longint unsigned later(longint unsigned a, longint signed b);
  return b > longint'(a) ? longint'(b) : a;
endfunction

function automatic void place_row(bly_tb_frame frame, int row);
  bly_tb_slot slot = new();
  longint unsigned terms[4];
  int deciding = 0;
  slot.frame = frame;
  slot.row = row;
  slot.ready = frame.row_ready(row);
  terms[0] = slot.ready + ROW_START_DELAY;
  terms[1] = 0;
  terms[2] = 0;
  terms[3] = 0;
  if (rows_started >= 1) begin
    terms[1] = previous_row_start + previous_period;
    terms[2] = later(0, longint'(previous_slot_end[0]) - frame.slot_offset);
  end
  if (rows_started >= 2)
    terms[3] = later(0, longint'(previous_slot_end[1]) - SLICE_BUFFER_SLOTS * SLOT_CYCLES);
  slot.row_start = terms[0];
  for (int i = 1; i < 4; i++)
    if (terms[i] > slot.row_start) begin
      slot.row_start = terms[i];
      deciding = i;
    end
  row_start_terms[deciding]++;
  if (frame.ctu_columns() < R_MIN) narrow_rows++;
  slot.late = slot.row_start != slot.ready + ROW_START_DELAY;
  if (slot.late) rows_late++;
  slot.slot_start = slot.row_start + frame.slot_offset;
  slot.slot_end   = slot.slot_start + slot_beats(frame.width, frame.bpp16);
  rows_started++;
  previous_row_start = slot.row_start;
  previous_period = row_period(frame.width);
  previous_slot_end[1] = previous_slot_end[0];
  previous_slot_end[0] = slot.slot_end;
  planned.push_back(slot);
  frame.rows_planned++;
  if (frame.ctx >= 0 && slot.slot_end > ctx_free_at[frame.ctx])
    ctx_free_at[frame.ctx] = slot.slot_end;
endfunction

// rows that became ready since the last call, oldest frame first
function automatic void place_ready_rows();
  while (live_frames.size() != 0) begin
    bly_tb_frame frame = live_frames[0];
    while (frame.rows_planned < frame.rows_expected && frame.row_ready(
        frame.rows_planned
    ) != 0)
    place_row(frame, frame.rows_planned);
    if (frame.rows_planned == frame.ctu_rows() && !frame.closed) begin
      frames_closed_last_row++;
      frame.closed = 1;
      frame.closed_cycle = frame.row_ready(frame.rows_planned - 1);
      if (open_frame == frame) open_frame = null;
    end
    if (frame.rows_planned < frame.rows_expected) break;
    void'(live_frames.pop_front());
  end
endfunction

// A start of frame closes the open frame, whose unready rows give no slice.
function automatic void close_frame(bly_tb_frame frame, longint unsigned at);
  int rows = 0;
  if (frame.closed) return;
  while (rows < frame.ctu_rows() && frame.row_ready(rows) != 0) rows++;
  if (rows == 0) frames_closed_first_row++;
  else frames_closed_later_row++;
  frame.rows_expected = rows;
  frame.closed = 1;
  frames_short++;
  frame.closed_cycle = at;
  place_ready_rows();
  if (frame.ctx >= 0 && at > ctx_free_at[frame.ctx]) ctx_free_at[frame.ctx] = at;
  foreach (live_frames[i])
  if (live_frames[i] == frame && frame.rows_planned >= frame.rows_expected) begin
    live_frames.delete(i);
    break;
  end
endfunction

// 1 when a context entry is certainly free at the start of frame, 0 when none is, -1 when a
// release falls too close to call
function automatic int context_free(longint unsigned at);
  int result = 0;
  for (int c = 0; c < 2; c++) begin
    bit owner_open = ctx_owner[c] != null && !ctx_owner[c].closed;
    if (owner_open) continue;
    if (ctx_owner[c] == null || ctx_free_at[c] + RELEASE_MARGIN < at) return 1;
    if (ctx_free_at[c] < at + RELEASE_MARGIN) result = -1;
  end
  return result;
endfunction

// SLICE CHECK
task automatic check_slice(bly_tb_slice slice);
  bly_tb_slot slot;
  int match;
  bly_tb_frame frame;
  int row;
  int beats;
  int compare_bytes;
  int mismatches = 0;
  int first_mismatch = -1;
  int first_expected = 0;
  longint start_error;
  longint unsigned last_pixel;

  if (slice.start_cycle < ignore_before) begin
    slices_ignored++;
    return;
  end
  if (slice.discarded) begin
    report_error($sformatf("slice starting in cycle %0d was never closed", slice.start_cycle),
                 ERROR_TIMING);
    return;
  end

  // The slice is matched to its planned slot by its header. Slots planned before it that never
  // came are drops where a test allows them and missing slices otherwise.
  place_ready_rows();
  match = slice.beats.size() < 3 && planned.size() != 0 ? 0 : -1;
  foreach (planned[i])
    if (match < 0 && slice.header_frame_number() == planned[i].frame.frame_number &&
        slice.header_row() == planned[i].row)
      match = i;
  if (match < 0) begin
    report_error($sformatf(
                 "unexpected slice starting in cycle %0d (frame %0d row %0d)",
                 slice.start_cycle,
                 slice.header_frame_number(),
                 slice.header_row()
                 ), ERROR_TIMING);
    return;
  end
  repeat (match) begin
    slot = planned.pop_front();
    if (slot.frame.encoding >= 0) bly_tb_slice_skip(slot.frame.encoding, slot.row);
    if (allow_drops && slot.slot_start < slice.start_cycle) slices_dropped++;
    else
      report_error($sformatf(
                   "%s row %0d: no slice, the next one is frame %0d row %0d in cycle %0d",
                   slot.frame.name,
                   slot.row,
                   slice.header_frame_number(),
                   slice.header_row(),
                   slice.start_cycle
                   ), ERROR_TIMING);
  end
  slot  = planned.pop_front();
  frame = slot.frame;
  row   = slot.row;
  slices_checked++;
  if (slices_checked > 1 && slice.start_cycle <= last_slice_end)
    report_error($sformatf(
                 "%s row %0d: slot starts in cycle %0d, before the last one ended in %0d",
                 frame.name,
                 row,
                 slice.start_cycle,
                 last_slice_end
                 ), ERROR_TIMING);
  last_slice_end = slice.end_cycle;

  // slot timing
  start_error = longint'(slice.start_cycle) - longint'(slot.slot_start);
  if ((start_error < 0 ? -start_error : start_error) > worst_start_error)
    worst_start_error = start_error < 0 ? -start_error : start_error;
  if (start_error != 0)
    report_error($sformatf(
                 "%s row %0d: slot starts in cycle %0d, expected %0d",
                 frame.name,
                 row,
                 slice.start_cycle,
                 slot.slot_start
                 ), ERROR_TIMING);

  // length, markers and cut
  beats = slot_beats(frame.width, frame.bpp16);
  if (slice.cut) begin
    slices_cut++;
    compare_bytes = (slice.beats.size() - 1) * 8;
    if (slice.stall_cycles == 0)
      report_error($sformatf("%s row %0d: cut flag without a stall", frame.name, row),
                   ERROR_TIMING);
    if (slice.beats[$] != 0)
      report_error($sformatf(
                   "%s row %0d: closing beat carries 0x%016h", frame.name, row, slice.beats[$]),
                   ERROR_TIMING);
    if (slice.beats.size() > beats)
      report_error($sformatf(
                   "%s row %0d: cut slice of %0d beats in a slot of %0d",
                   frame.name,
                   row,
                   slice.beats.size(),
                   beats
                   ), ERROR_TIMING);
  end else begin
    compare_bytes = slice.byte_count();
    if (slice.stall_cycles != 0) last_beat_stalls++;
    if (slice.beats.size() != beats)
      report_error($sformatf(
                   "%s row %0d: %0d beats, expected %0d", frame.name, row, slice.beats.size(), beats
                   ), ERROR_TIMING);
    if (slice.stall_cycles == 0 && slice.gap_cycles != 0)
      report_error($sformatf(
                   "%s row %0d: %0d idle cycles inside the slot", frame.name, row, slice.gap_cycles
                   ), ERROR_TIMING);
    if (slice.stall_cycles == 0 && slice.end_cycle != slot.slot_end - 1)
      report_error($sformatf(
                   "%s row %0d: last beat in cycle %0d, expected %0d",
                   frame.name,
                   row,
                   slice.end_cycle,
                   slot.slot_end - 1
                   ), ERROR_TIMING);
  end

  // latency from the row's last input pixel to the slice's last beat
  last_pixel = frame.luma_end[(row+1)*CTU_SIZE-1<frame.height?(row+1)*CTU_SIZE-1 : frame.height-1];
  if (!slice.cut && slice.stall_cycles == 0 && slice.end_cycle - last_pixel > worst_latency) begin
    worst_latency = slice.end_cycle - last_pixel;
    worst_latency_period = frame.line_period;
  end

  // Bytes are compared with the model, except the late flag, which depends on input timing that
  // the model never sees. The payload length and slice QP follow the decisions of the rows before,
  // so they count with the payload, and every other header byte must match whatever was decided.
  if (frame.encoding < 0) begin
    report_error($sformatf("%s row %0d: no model result to compare with", frame.name, row));
    return;
  end
  if (bly_tb_model_slice_bytes(frame.encoding, row) != beats * 8)
    report_error($sformatf(
                 "%s row %0d: model slice has %0d bytes, slot %0d",
                 frame.name,
                 row,
                 bly_tb_model_slice_bytes(
                     frame.encoding, row
                 ),
                 beats * 8
                 ));
  compare_payload(slice, slot, compare_bytes);

  // decode of the slice as sent
  if (slice.cut) bly_tb_slice_skip(frame.encoding, row);
  else begin
    int status;
    bly_tb_slice_clear();
    foreach (slice.beats[i]) bly_tb_slice_push(slice.beats[i]);
    status = bly_tb_slice_decode(frame.encoding, row);
    if (status != 0)
      report_error($sformatf(
                   "%s row %0d: decoder rejected the slice (%0d, %s)",
                   frame.name,
                   row,
                   status,
                   decoder_status_text(
                       status
                   )
                   ), decoder_status_class(status));
    else if (bly_tb_slice_mismatches(frame.encoding, row) != 0)
      report_error($sformatf(
                   "%s row %0d: %0d decoded samples differ from the observed reconstruction",
                   frame.name,
                   row,
                   bly_tb_slice_mismatches(
                       frame.encoding, row
                   )
                   ), ERROR_DECODER);
  end
endtask

function automatic bit decision_byte(int index);
  return index >= HEADER_PAYLOAD_LENGTH && index <= HEADER_SLICE_QP || index >= HEADER_BYTES;
endfunction

// Header bytes and decision bytes are counted apart, each with its first difference.
function automatic void compare_payload(bly_tb_slice slice, bly_tb_slot slot, int compare_bytes);
  int mismatches[2] = '{0, 0};
  int first[2] = '{-1, -1};
  int first_expected[2];
  string parts[2] = '{"header", "payload"};
  for (int i = 0; i < compare_bytes; i++) begin
    int expected = bly_tb_model_slice_byte(slot.frame.encoding, slot.row, i);
    int part = int'(decision_byte(i));
    if (i == HEADER_SLICE_FLAGS) expected = expected | int'(slot.late);
    if (int'(slice.get_byte(i)) == expected) continue;
    if (first[part] < 0) begin
      first[part] = i;
      first_expected[part] = expected;
    end
    mismatches[part]++;
  end
  for (int part = 0; part < 2; part++)
    if (mismatches[part] != 0)
      report_error($sformatf(
                   "%s row %0d: %0d %s bytes differ from the model, first at byte %0d (0x%02h, expected 0x%02h)",
                   slot.frame.name,
                   slot.row,
                   mismatches[part],
                   parts[part],
                   first[part],
                   slice.get_byte(
                       first[part]
                   ),
                   first_expected[part]
                   ), part == 0 ? ERROR_HEADER : ERROR_DECISIONS);
endfunction

// The decoder's own checks of the budget, the context-coded bins, the coder cycles and the commit
// rule are the budget class.
function automatic bly_tb_error_e decoder_status_class(int status);
  case (status)
    DECODER_LENGTH, DECODER_BIN_LIMIT, DECODER_CYCLES, DECODER_COMMIT: return ERROR_BUDGET;
    default: return ERROR_DECODER;
  endcase
endfunction

function automatic string decoder_status_text(int status);
  case (status)
    -2: return "short slice";
    -3: return "sync word";
    -4: return "header field";
    DECODER_LENGTH: return "payload length over the budget, the slot or the coded bits";
    -6: return "syntax";
    -7: return "MIP CU without a table";
    -8: return "nonzero padding";
    DECODER_BIN_LIMIT: return "CTU over 768 context-coded bins";
    DECODER_CYCLES: return "CTU over C_MAX coder cycles";
    DECODER_COMMIT: return "CTU breaks the commit rule";
    -12: return "slice QP unlike its first CTU";
    -100: return "no decoder in this build";
    default: return "unknown status";
  endcase
endfunction

// RECONSTRUCTION CHECK
task automatic check_ctu(bly_tb_ctu ctu);
  bly_tb_frame frame = ctx_frame[ctu.token.ctx];
  int mismatches = 0;
  int x0 = int'(ctu.token.col) * CTU_SIZE;
  int y0 = int'(ctu.token.row) * CTU_SIZE;
  string first_mismatch = "";
  if (ctu.cycle < ignore_before) return;
  if (frame == null || frame.encoding < 0) begin
    report_error(
        $sformatf(
        "CTU (%0d, %0d) of context %0d has no frame", ctu.token.col, ctu.token.row, ctu.token.ctx
        ));
    return;
  end
  ctus_checked++;
  if (ctu.fallback) fallbacks++;
  frame.fallback_seen[int'(ctu.token.row)*frame.ctu_columns()+int'(ctu.token.col)] = ctu.fallback;
  foreach (ctu.luma[i]) begin
    int x = x0 + i % CTU_SIZE;
    int y = y0 + i / CTU_SIZE;
    bly_tb_observe(frame.encoding, COMPONENT_LUMA, x, y, int'(ctu.luma[i]));
    note_sample(frame, COMPONENT_LUMA, x, y, int'(ctu.luma[i]), mismatches, first_mismatch);
  end
  if (frame.chroma_420) begin
    for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) begin
      int x = x0 / 2 + i % CTU_CHROMA_SIZE;
      int y = y0 / 2 + i / CTU_CHROMA_SIZE;
      bly_tb_observe(frame.encoding, COMPONENT_CB, x, y, int'(ctu.cb[i]));
      bly_tb_observe(frame.encoding, COMPONENT_CR, x, y, int'(ctu.cr[i]));
      note_sample(frame, COMPONENT_CB, x, y, int'(ctu.cb[i]), mismatches, first_mismatch);
      note_sample(frame, COMPONENT_CR, x, y, int'(ctu.cr[i]), mismatches, first_mismatch);
    end
  end
  if (mismatches != 0) begin
    int row = int'(ctu.token.row);
    int col = int'(ctu.token.col);
    report_error($sformatf(
                 "%s CTU (%0d, %0d), QP' %0d, partition 0x%0h: %0d reconstructed samples differ from the model, first %s",
                 frame.name,
                 col,
                 row,
                 bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_QP),
                 bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_PARTITION),
                 mismatches,
                 first_mismatch
                 ), ERROR_DECISIONS);
  end
endtask

// The first differing sample is named with its 4x4 block in z-order, so that a failure can be
// traced to its TU from the model's partition.
function automatic void note_sample(bly_tb_frame frame, int component, int x, int y, int seen,
                                    ref int mismatches, ref string first_mismatch);
  int expected = bly_tb_model_recon(frame.encoding, component, x, y);
  int size = component == COMPONENT_LUMA ? CTU_SIZE : CTU_CHROMA_SIZE;
  int block_x = (x % size) / 4;
  int block_y = (y % size) / 4;
  int block = (block_x & 1) | (block_y & 1) << 1 | (block_x & 2) << 1 | (block_y & 2) << 2;
  if (seen == expected) return;
  if (mismatches == 0)
    first_mismatch = $sformatf(
        "%s (%0d, %0d) in block %0d: %0d, expected %0d",
        component == COMPONENT_LUMA ? "luma" : component == COMPONENT_CB ? "Cb" : "Cr",
        x,
        y,
        block,
        seen,
        expected
    );
  mismatches++;
endfunction

// DECISION CHECK
// The partition and QP' that decide hands to reconstruct must be the model's. A CTU that the
// model lets fall back is skipped, because its decision is never coded.
task automatic check_decision(bly_tb_decision decision);
  bly_tb_frame frame = ctx_frame[decision.token.ctx];
  int row = int'(decision.token.row);
  int col = int'(decision.token.col);
  int partition;
  int qp;
  if (decision.cycle < ignore_before || frame == null || frame.encoding < 0) return;
  if (bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_FALLBACK) != 0) return;
  partition = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_PARTITION);
  qp = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_QP);
  decisions_checked++;
  if (decision.partition != partition || decision.qp != qp)
    report_error($sformatf(
                 "%s CTU (%0d, %0d): decide gives partition 0x%0h at QP' %0d, the model 0x%0h at %0d",
                 frame.name,
                 col,
                 row,
                 decision.partition,
                 decision.qp,
                 partition,
                 qp
                 ), ERROR_DECISIONS);
endtask

initial begin
  forever begin
    @(negedge clk);
    place_ready_rows();
    while (observed_decisions.size() != 0) check_decision(observed_decisions.pop_front());
    while (observed_ctus.size() != 0) check_ctu(observed_ctus.pop_front());
    while (serializer.slices.size() != 0) check_slice(serializer.slices.pop_front());
  end
end

// ERROR LIMIT
// The run stops in the time step of the error that reaches the limit.
initial begin
  wait (fatal_count >= ERROR_LIMIT);
  $display("BLY_TB FAIL stopped after %0d errors: %s", fatal_count, error_classes());
  $fatal(1, "too many errors");
end

// ENABLE AT THE START OF FRAME
// A start of frame is decided from ENABLE as it stands at its marked beat, so the frame is
// numbered there. Its grant is seen one edge later.
always @(posedge clk)
  if (s_luma_tvalid && s_luma_tready && s_luma_tuser && isp.current != null) begin
    isp.current.enabled_at_sof = enabled;
    isp.current.number_at_sof = enabled ? next_frame_number : number_before_reset;
    if (enabled) next_frame_number++;
  end

// FRAME LAUNCH
// +model_tools sets the tool set of the model's decisions for every frame, so the whole suite can
// be run against decisions that use tools the stages do not run yet.
int model_tools = MODEL_TOOLS_STAGES;
initial void'($value$plusargs("model_tools=%d", model_tools));

// The model codes a frame once its start of frame is granted, because the header carries the
// capture time sampled with that beat.
task automatic launch(bly_tb_frame frame);
  int expected;
  if (model_tools != MODEL_TOOLS_STAGES) frame.tools = model_tools;
  fork
    isp.send(frame);
  join_none
  if (!frame.send_sof || !frame.send_luma) return;
  while (frame.sof_cycle == 0) @(negedge clk);
  @(negedge clk);

  if (open_frame != null) close_frame(open_frame, frame.sof_cycle);
  open_frame = null;
  // A start of frame on the edge that a register reset reaches may still be taken, with the
  // number it had before the reset.
  if (!frame.enabled_at_sof && !(frame.granted && frame.grant_expected == -1)) begin
    $display("BLY_TB frame %s: start of frame in cycle %0d while disabled", frame.name,
             frame.sof_cycle);
    if (frame.grant_expected == 1 || frame.granted)
      report_error($sformatf(
                   "%s: start of frame %s while the encoder is disabled",
                   frame.name,
                   string'(frame.granted ? "taken" : "expected")
                   ));
    return;
  end
  frame.frame_number = frame.number_at_sof;

  expected = frame.grant_expected;
  if (expected == -2) expected = config_legal(frame) ? context_free(frame.sof_cycle) : 0;
  $display("BLY_TB frame %s: number %0d, start of frame in cycle %0d %s, context %0d",
           frame.describe(), frame.frame_number, frame.sof_cycle,
           string'(frame.granted ? "taken" : "refused"), frame.ctx);
  if (expected >= 0 && frame.granted != expected[0])
    report_error($sformatf(
                 "%s: start of frame %s, expected %s",
                 frame.name,
                 string'(frame.granted ? "taken" : "refused"),
                 string'(expected != 0 ? "taken" : "refused")
                 ));
  // Both entries in use is checked before the range of the configuration.
  if (!frame.granted) begin
    if (!config_legal(frame) && context_free(frame.sof_cycle) != 0) frames_refused++;
    else frames_dropped++;
    return;
  end

  // The encoder replicates the last sample of a short line, so the model gets the line as sent.
  if (frame.broken_line >= 0 && frame.broken_beats < 0)
    bly_tb_image_cut_line(frame.image, frame.broken_line, 2 * frame.line_beats(frame.broken_line, 0
                          ));
  if (frame.chroma_short_line >= 0 && frame.chroma_420)
    bly_tb_image_cut_chroma_line(frame.image, frame.chroma_short_line, frame.chroma_short_beats);

  ctx_owner[frame.ctx] = frame;
  ctx_free_at[frame.ctx] = frame.sof_cycle;
  frame.encoding = bly_tb_model_encode(
      frame.image,
      frame.width,
      frame.height,
      frame.depth,
      int'(frame.chroma_420),
      frame.bpp16,
      frame.slot_offset,
      int'(frame.mip_en),
      int'(frame.mts_en),
      int'(frame.dq_en),
      int'(frame.inter_row_en),
      frame.base_qp,
      frame.frame_number,
      frame.capture_ns,
      frame.tools
  );
  if (frame.encoding < 0)
    report_error($sformatf("%s: model could not code the frame (%0d)", frame.name, frame.encoding));
  open_frame = frame;
  live_frames.push_back(frame);
endtask

task automatic wait_sent(bly_tb_frame frame);
  while (!frame.sent) @(negedge clk);
endtask

// every placed slot received, with a margin for the last one
task automatic drain(longint unsigned limit);
  longint unsigned stop = cycle + limit;
  do begin
    @(negedge clk);
    place_ready_rows();
  end while ((planned.size() != 0 || live_frames.size() != 0 || isp.busy) && cycle < stop);
  repeat (64) @(negedge clk);
  while (allow_drops && planned.size() != 0 && planned[0].slot_end + 64 < cycle) begin
    void'(planned.pop_front());
    slices_dropped++;
  end
  while (planned.size() != 0 && planned[0].slot_end + 64 < cycle) begin
    report_error($sformatf(
                 "%s row %0d: no slice by cycle %0d", planned[0].frame.name, planned[0].row, cycle
                 ), ERROR_TIMING);
    void'(planned.pop_front());
  end
  if (planned.size() != 0)
    report_error($sformatf(
                 "%s row %0d: slot planned for cycle %0d not reached after %0d cycles",
                 planned[0].frame.name,
                 planned[0].row,
                 planned[0].slot_start,
                 limit
                 ), ERROR_TIMING);
  if (live_frames.size() != 0)
    report_error($sformatf(
                 "%s: rows %0d to %0d never became ready",
                 live_frames[0].name,
                 live_frames[0].rows_planned,
                 live_frames[0].rows_expected - 1
                 ), ERROR_TIMING);
endtask
