// TEST CONTROL
string test_name = "smoke";
string cases = "dv/tests/cases";
int seed = 1;
longint unsigned max_cycles = 2_000_000;
int images[string];

// The watchdog ends a run that stops making progress, which counts as a failure.
initial begin
  void'($value$plusargs("max_cycles=%d", max_cycles));
  wait (cycle >= max_cycles);
  report_error($sformatf("watchdog: %0d cycles", max_cycles), ERROR_WATCHDOG);
  finish_test();
end

function automatic int image(string name);
  if (!images.exists(name)) begin
    images[name] = bly_tb_image_load({cases, "/", name, ".pgm"});
    if (images[name] < 0) report_error($sformatf("cannot load image %s", name));
  end
  return images[name];
endfunction

// a frame cut out of a library image at the requested size and depth
function automatic bly_tb_frame make_frame(string name, string source, int width, int height,
                                           int depth = 8, int x0 = 0, int y0 = 0);
  int view = bly_tb_image_view(image(source), width, height, x0, y0, depth);
  bly_tb_frame frame = new(name, view, width, height);
  frame.depth = depth;
  return frame;
endfunction

task automatic at_cycle(longint unsigned edge_cycle);
  @(negedge clk);
  while (cycle < edge_cycle) @(negedge clk);
endtask

// RESETS
// Each reset is held for six cycles, more than the four the specification asks for.
task automatic reset_both();
  rst_n = 0;
  preset_n = 0;
  repeat (6) @(negedge clk);
  rst_n = 1;
  preset_n = 1;
  repeat (8) @(negedge clk);
  core_restart(cycle);
  open_frame = null;
  enabled = 0;
  next_frame_number = 0;
endtask

// The fitted test weights go to the encoder over APB and to the model and decoder directly.
task automatic load_mip_table();
  string path = {cases, "/mip_weights.txt"};
  int words = bly_tb_mip_table_load(path);
  if (words != MIP_TABLE_WORDS_TB)
    report_error($sformatf("%s gave %0d of %0d table words", path, words, MIP_TABLE_WORDS_TB));
  for (int i = 0; i < MIP_TABLE_WORDS_TB; i++)
    apb.write(REG_MIP_TABLE + 16'(4 * i), bly_tb_mip_table_word(i));
endtask

function automatic bit stages_busy();
  return fetch_probe.busy_run != 0 || search_probe.busy_run != 0 || decide_probe.busy_run != 0 ||
      recon_probe.busy_run != 0 || code_probe.busy_run != 0;
endfunction

task automatic pulse_core_reset(int cycles = 6);
  if (stages_busy()) core_resets_mid_slot++;
  rst_n = 0;
  repeat (cycles) @(negedge clk);
  rst_n = 1;
endtask

// Called at a falling edge. The reset is held for whole cycles and released at a falling edge.
task automatic pulse_apb_reset(int cycles = 6);
  longint unsigned fall = cycle;
  if (stages_busy()) apb_resets_mid_slot++;
  preset_n = 0;
  repeat (RESET_EDGES) @(posedge clk);
  enabled = 0;
  number_before_reset = next_frame_number;
  next_frame_number = 0;
  at_cycle(fall + longint'(cycles));
  preset_n = 1;
endtask

// REGISTERS
task automatic write_config(bly_tb_frame frame);
  apb.write(REG_CFG_SIZE, frame.cfg_size());
  apb.write(REG_CFG_FORMAT, frame.cfg_format());
  apb.write(REG_CFG_RATE, frame.cfg_rate());
  apb.write(REG_CFG_OFFSET, frame.cfg_offset());
endtask

task automatic commit(bit enable = 1);
  apb.write(REG_CTRL, (enable ? CTRL_ENABLE : 0) | CTRL_COMMIT);
  enabled = enable;
endtask

task automatic configure(bly_tb_frame frame);
  write_config(frame);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
endtask

task automatic expect_config(bly_tb_frame frame);
  apb.check(REG_CFG_SIZE, frame.cfg_size());
  apb.check(REG_CFG_FORMAT, frame.cfg_format());
  apb.check(REG_CFG_RATE, frame.cfg_rate());
  apb.check(REG_CFG_OFFSET, frame.cfg_offset());
endtask

task automatic expect_counter(bly_tb_event_e event_bit, int expected);
  logic [31:0] value;
  apb.read(counter_address(event_bit), value);
  if (value != expected)
    report_error($sformatf("counter %s reads %0d, expected %0d", event_bit.name(), value, expected
                 ));
endtask

// IRQ_STATUS bits that must be set, and among the others those that must be clear
task automatic expect_flagged(logic [31:0] set_bits, logic [31:0] clear_bits = 0);
  logic [31:0] value;
  apb.read(REG_IRQ_STATUS, value);
  if ((value & set_bits) != set_bits || (value & clear_bits) != 0)
    report_error($sformatf(
                 "IRQ_STATUS 0x%08h, expected bits 0x%08h set and 0x%08h clear",
                 value,
                 set_bits,
                 clear_bits
                 ));
endtask

task automatic clear_counters();
  for (int i = 0; i <= int'(EVENT_FRAME_DONE); i++)
    apb.write(counter_address(bly_tb_event_e'(i)), 0);
  apb.write(REG_IRQ_STATUS, '1);
endtask

// RUNNING FRAMES
task automatic run(bly_tb_frame frame);
  launch(frame);
  wait_sent(frame);
endtask

task automatic run_and_drain(bly_tb_frame frame);
  run(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  cover_modes(frame);
endtask

// END OF TEST
task automatic finish_test();
  fetch_probe.print();
  search_probe.print();
  decide_probe.print();
  recon_probe.print();
  code_probe.print();
  $display("BLY_TB MEASURE slot start error: worst %0d cycles over %0d slices", worst_start_error,
           slices_checked);
  if (worst_latency != 0)
    $display(
        "BLY_TB MEASURE latency from last input pixel to last beat: %0d cycles, %0.2f line times of %0d cycles",
        worst_latency,
        real'(worst_latency) / real'(worst_latency_period),
        worst_latency_period
    );
  $display(
      "BLY_TB MEASURE slices %0d checked, %0d cut, %0d dropped, %0d ignored, %0d late rows; CTUs %0d observed, %0d fallback, %0d decisions checked",
      slices_checked, slices_cut, slices_dropped, slices_ignored, rows_late, ctus_checked,
      fallbacks, decisions_checked);
  $display(
      "BLY_TB MEASURE rows started by each term: ready %0d, period %0d, last slot %0d, slice buffer %0d; %0d rows below R_MIN",
      row_start_terms[0], row_start_terms[1], row_start_terms[2], row_start_terms[3], narrow_rows);
  $display(
      "BLY_TB MEASURE starts of frame: %0d refused for configuration, %0d refused for want of a context; frames closed: %0d in the first row, %0d in a later row, %0d by the last row",
      frames_refused, frames_dropped, frames_closed_first_row, frames_closed_later_row,
      frames_closed_last_row);
  $display(
      "BLY_TB MEASURE stalls on the last beat %0d; resets in mid-slot: core %0d, register %0d",
      last_beat_stalls, core_resets_mid_slot, apb_resets_mid_slot);
  $display(
      "BLY_TB state at cycle %0d: ISP %s, %0d slots planned, %0d frames with rows to come, APB %s",
      cycle, string'(isp.busy ? "sending" : "idle"), planned.size(), live_frames.size(),
      string'(apb.busy ? "busy" : "idle"));
  if (serializer.orphan_beats != 0)
    report_error($sformatf("%0d beats outside a slice", serializer.orphan_beats));
  if (isp.stall_cycles != 0)
    report_error($sformatf("input stalled for %0d cycles outside reset", isp.stall_cycles));
  if (serializer.slice_count == 0 && test_name != "registers") report_error("no slice was seen");
  if (error_count == 0) $display("BLY_TB PASS %s seed %0d", test_name, seed);
  else $display("BLY_TB FAIL %s seed %0d: %s", test_name, seed, error_classes());
  $finish;
endtask

// TESTS
// Plain frames of the image library, tready high.
task automatic test_smoke();
  bly_tb_frame frame = make_frame("smoke-0", "gradient_256x64_10", 128, 32, 8);
  configure(frame);
  run_and_drain(frame);
  frame = make_frame("smoke-1", "gradient_256x64_10", 128, 32, 8, 16, 8);
  run_and_drain(frame);
  expect_counter(EVENT_SLICE_SENT, 4);
  expect_counter(EVENT_FRAME_DONE, 2);
  expect_counter(EVENT_SLICE_CUT, 0);
endtask

// Every library image at its own size, each with a different format.
task automatic test_images();
  string names[] = '{
      "flat_64x32_8",
      "gradient_256x64_10",
      "edges_192x64_12",
      "texture_256x64_10",
      "text_200x40_8",
      "noise_128x32_12"
  };
  int depths[] = '{8, 10, 12, 10, 8, 12};
  foreach (names[i]) begin
    int source = image(names[i]);
    bly_tb_frame frame = make_frame(
        names[i], names[i], bly_tb_image_width(source), bly_tb_image_height(source), depths[i]
    );
    frame.chroma_420 = i != 4;
    frame.bpp16 = 16 + 8 * (i % 5);
    frame.base_qp = 22 + 4 * i;
    frame.slot_offset = offset_min(frame.width) + 100 * i;
    configure(frame);
    run_and_drain(frame);
  end
endtask

// MIP, MTS and the dependent quantizer on 12-bit content.
task automatic test_tools();
  bly_tb_frame frame = make_frame("tools", "texture_256x64_10", 128, 32, 12);
  frame.mip_en  = 1;
  frame.mts_en  = 1;
  frame.dq_en   = 1;
  frame.bpp16   = 48;
  frame.base_qp = 50;
  frame.tools   = MODEL_TOOLS_ALL;
  configure(frame);
  run_and_drain(frame);
  if (model_ctus(frame, MODEL_CTU_FALLBACK) == frame.ctu_rows() * frame.ctu_columns())
    report_error("stimulus: every CTU falls back in the model");
endtask

// Random formats, line timing and tready drops on a fixed seed.
task automatic test_random();
  string sources[] = '{
      "gradient_256x64_10",
      "edges_192x64_12",
      "texture_256x64_10",
      "text_200x40_8",
      "noise_128x32_12"
  };
  allow_drops = 1;
  serializer.drop_percent = 0;
  for (int i = 0; i < 4; i++) begin
    int width = 2 * $urandom_range(200, 32);
    int height = 2 * $urandom_range(40, 8);
    int depth = 8 + 2 * $urandom_range(2);
    bly_tb_frame frame = make_frame(
        $sformatf(
            "random-%0d", i
        ),
        sources[$urandom_range(
            4
        )],
        width,
        height,
        depth,
        $urandom_range(
            255
        ),
        $urandom_range(
            63)
    );
    frame.chroma_420 = $urandom_range(3) != 0;
    frame.bpp16 = $urandom_range(48, 16);
    frame.base_qp = $urandom_range(51 + 6 * (depth - 8));
    frame.inter_row_en = $urandom_range(1);
    frame.slot_offset = $urandom_range(offset_max(width, frame.bpp16), offset_min(width));
    frame.line_period = input_line_period(width) + $urandom_range(400);
    frame.gap_percent = $urandom_range(1) ? 0 : 5;
    serializer.drop_percent = i == 3 ? 1 : 0;
    configure(frame);
    run_and_drain(frame);
  end
endtask

// 3840 wide at the 4K30 line time: three rows of 12-bit noise at the smallest offset.
task automatic test_latency_4k();
  bly_tb_frame frame = new("latency", bly_tb_image_noise(3840, 48, 12, seed), 3840, 48);
  frame.depth = 12;
  frame.bpp16 = 48;
  frame.line_period = LINE_PERIOD_4K30;
  configure(frame);
  run_and_drain(frame);
  if (worst_latency > 32 * LINE_PERIOD_4K30)
    report_error($sformatf("latency %0d cycles is over 32 line times", worst_latency));
endtask

// Corner cases of the requirements. Text-like content at a low QP with no row above favours
// fully split CTUs at the left edge with no neighbors, and 12-bit noise at 1 bpp and QP' 0 uses up
// the reserve, so the last CTUs of each slice fall back.
task automatic test_corners();
  logic [31:0] fallbacks;
  bly_tb_frame frame = make_frame("corner-split", "text_200x40_8", 64, 32, 8);
  frame.inter_row_en = 0;
  frame.bpp16 = 48;
  frame.base_qp = 20;
  configure(frame);
  run_and_drain(frame);
  apb.read(counter_address(EVENT_FALLBACK), fallbacks);
  if (fallbacks >= 8) report_error("every CTU of the split frame fell back");

  frame = new("corner-noise", bly_tb_image_noise(200, 32, 12, seed), 200, 32);
  frame.depth = 12;
  frame.bpp16 = 16;
  frame.base_qp = 0;
  frame.slot_offset = offset_min(200);
  configure(frame);
  run_and_drain(frame);
  apb.read(counter_address(EVENT_FALLBACK), fallbacks);
  if (fallbacks == 0) report_error("no CTU fell back on 12-bit noise at 1 bpp");
  expect_flagged(1 << EVENT_FALLBACK);
endtask

// The same frames at input row periods of P, P + 160 and two others give identical slices.
task automatic test_row_period();
  int periods[] = '{0, 10, 3, 37};
  foreach (periods[i]) begin
    bly_tb_frame frame = make_frame($sformatf("period-%0d", i), "texture_256x64_10", 256, 48, 10);
    frame.line_period = row_period(256) / CTU_SIZE + periods[i];
    if (i == 0) configure(frame);
    run(frame);
  end
  drain(8 * row_period(256) + 4 * offset_min(256));
endtask

// Short frames back to back with changed settings, each slice checked against its own frame.
// Frame 1 stops two lines into its second row. Frame 2's start of frame then closes it while the
// last slot of frame 0, about two row periods after its ready edge, is still to come, so both
// entries are in use and frame 2 is dropped.
task automatic test_short_frames();
  bly_tb_frame frames[4];
  foreach (frames[i]) begin
    frames[i] = make_frame($sformatf("short-%0d", i), "edges_192x64_12", 160 + 32 * i, 64,
                           i % 2 ? 12 : 8, 8 * i, 0);
    frames[i].bpp16 = 20 + 8 * i;
    frames[i].line_period = input_line_period(frames[i].width);
    frames[i].luma_lines = i == 3 ? 64 : i == 0 ? 36 : i == 1 ? 18 : 28;
    frames[i].slot_offset = offset_max(frames[i].width, frames[i].bpp16) - 16;
    write_config(frames[i]);
    commit();
    repeat (COMMIT_SETTLE + 2) @(negedge clk);
    run(frames[i]);
  end
  drain(4 * offset_min(256) + 8 * row_period(256));
  if (frames_dropped == 0) report_error("no start of frame found both contexts in use");
  expect_counter(EVENT_FRAME_SHORT, frames_short);
  expect_counter(EVENT_FRAME_DROP, frames_dropped);
  expect_flagged(1 << EVENT_FRAME_SHORT | 1 << EVENT_FRAME_DROP);
endtask

// Two frames cut in their first row, hours apart, then normal frames.
task automatic test_first_row_cut();
  bly_tb_frame frame;
  for (int i = 0; i < 2; i++) begin
    frame = make_frame($sformatf("cut-%0d", i), "gradient_256x64_10", 128, 32);
    frame.luma_lines = 9;
    frame.luma_cut_beats = 20;
    if (i == 0) configure(frame);
    run(frame);
    repeat (2000) @(negedge clk);
    time_base.jump(64'd7_200_000_000_000);
  end
  for (int i = 0; i < 2; i++) begin
    frame = make_frame($sformatf("normal-%0d", i), "gradient_256x64_10", 128, 32);
    run_and_drain(frame);
  end
  expect_counter(EVENT_FRAME_SHORT, 2);
  expect_counter(EVENT_FRAME_DROP, 0);
  expect_counter(EVENT_FRAME_DONE, 4);
  expect_counter(EVENT_SLICE_SENT, 4);
endtask

// A core reset in mid-slot: the open slice is abandoned, registers, counters and the active
// configuration survive, and a start of frame offered in the first cycle after the reset is
// coded without a new commit.
task automatic test_core_reset();
  bly_tb_frame frame = make_frame("before", "texture_256x64_10", 256, 48, 10);
  logic [31:0] sent;
  logic [31:0] number;
  longint unsigned reset_cycle;
  configure(frame);
  launch(frame);
  while (serializer.open_slice == null) @(negedge clk);
  repeat ($urandom_range(slot_beats(256, frame.bpp16) - 2, 1)) @(negedge clk);
  apb.read(counter_address(EVENT_SLICE_SENT), sent);
  apb.read(REG_FRAME_NUMBER, number);
  reset_cycle = cycle;
  isp.abort   = 1;
  pulse_core_reset($urandom_range(12, 4));
  core_restart(reset_cycle + RESET_EDGES);
  open_frame = null;
  fork
    apb.check(REG_ID, ID_VALUE);
  join_none
  wait_sent(frame);

  frame = make_frame("after", "texture_256x64_10", 256, 48, 10, 32, 16);
  launch(frame);
  expect_config(frame);
  apb.check(REG_FRAME_NUMBER, number + 1);
  apb.check(counter_address(EVENT_SLICE_SENT), sent);
  wait_sent(frame);
  drain(4 * offset_min(256) + 4 * row_period(256));
  frame = make_frame("after-2", "texture_256x64_10", 256, 48, 10, 64, 0);
  run_and_drain(frame);
  if (serializer.resyncs != 1)
    report_error($sformatf("%0d open slices discarded, expected 1", serializer.resyncs));
  $display("BLY_TB core reset at cycle %0d", reset_cycle);
endtask

// A register reset alone: the frame in flight finishes with its latched configuration, the
// registers return to their reset values and the core waits until it is enabled again.
task automatic test_apb_reset();
  bly_tb_frame frame = make_frame("in-flight", "edges_192x64_12", 192, 64, 12);
  bly_tb_frame refused;
  configure(frame);
  launch(frame);
  repeat (frame.line_period * 20) @(negedge clk);
  pulse_apb_reset($urandom_range(10, 4));
  fork
    apb.check(REG_ID, ID_VALUE);
  join_none
  wait_sent(frame);
  apb.check(REG_CFG_SIZE, CFG_SIZE_RESET);
  apb.check(REG_CFG_FORMAT, CFG_FORMAT_RESET);
  apb.check(REG_CFG_RATE, CFG_RATE_RESET);
  apb.check(REG_CFG_OFFSET, CFG_OFFSET_RESET);
  apb.check(REG_CTRL, 0);
  apb.check(REG_FRAME_NUMBER, 0);
  refused = make_frame("refused", "edges_192x64_12", 192, 64, 12);
  refused.grant_expected = 0;
  run(refused);
  drain(8 * offset_min(192));
  frame = make_frame("re-enabled", "edges_192x64_12", 192, 64, 12, 16, 16);
  configure(frame);
  run_and_drain(frame);
  apb.check(REG_FRAME_NUMBER, 1);
endtask

// A register reset placed around the edge at which a start of frame is accepted. The frame may
// be taken or refused, but what is taken must be whole and later frames must be coded.
task automatic test_apb_reset_sof();
  for (int delta = -5; delta <= 2; delta++) begin
    bly_tb_frame frame = make_frame($sformatf("sof-%0d", delta + 5), "gradient_256x64_10", 96, 32);
    bly_tb_frame after;
    configure(frame);
    frame.grant_expected = -1;
    frame.sof_at = cycle + 40;
    fork
      launch(frame);
      begin
        at_cycle(frame.sof_at + longint'(delta) - RESET_EDGES + 1);
        pulse_apb_reset();
      end
    join
    wait_sent(frame);
    drain(4 * offset_min(96) + 4 * row_period(96));
    after = make_frame($sformatf("after-%0d", delta + 5), "gradient_256x64_10", 96, 32, 8, 8, 8);
    configure(after);
    run_and_drain(after);
  end
endtask

// Both resets in mid-frame, then frames that use MIP: the table written before the resets must
// still be whole. A table write while the core is in reset is refused.
task automatic test_reset_mip_table();
  bly_tb_frame frame = make_frame("mip-before", "texture_256x64_10", 128, 32, 10);
  longint unsigned reset_cycle;
  frame.mip_en = 1;
  configure(frame);
  run_and_drain(frame);

  frame = make_frame("core-reset", "texture_256x64_10", 128, 32, 10, 16, 0);
  frame.mip_en = 1;
  launch(frame);
  repeat ($urandom_range(3000, 200)) @(negedge clk);
  reset_cycle = cycle;
  isp.abort = 1;
  rst_n = 0;
  repeat (20) @(negedge clk);
  apb.write(REG_MIP_TABLE, 32'hDEAD_BEEF, 1);
  repeat (20) @(negedge clk);
  rst_n = 1;
  core_restart(reset_cycle + RESET_EDGES);
  open_frame = null;
  wait_sent(frame);
  repeat (16) @(negedge clk);

  frame = make_frame("apb-reset", "texture_256x64_10", 128, 32, 10, 32, 0);
  frame.mip_en = 1;
  launch(frame);
  repeat ($urandom_range(3000, 200)) @(negedge clk);
  pulse_apb_reset($urandom_range(12, 4));
  wait_sent(frame);
  drain(4 * offset_min(128) + 4 * row_period(128));

  frame = make_frame("mip-after", "texture_256x64_10", 128, 32, 10, 48, 0);
  frame.mip_en = 1;
  configure(frame);
  run_and_drain(frame);
endtask

// Shadow writes after a commit: the frame gets all of A, B waits for its own commit.
task automatic test_shadow_commit();
  bly_tb_frame a = make_frame("config-a", "texture_256x64_10", 128, 32, 10);
  bly_tb_frame b = make_frame("config-b", "texture_256x64_10", 192, 48, 10);
  bly_tb_frame next;
  a.bpp16 = 24;
  b.bpp16 = 40;
  b.slot_offset = offset_min(192) + 777;
  write_config(a);
  commit();
  a.sof_at = cycle + 40;
  fork
    launch(a);
    begin
      apb.write(REG_CFG_SIZE, b.cfg_size());
      at_cycle(a.sof_at + 3);
      apb.write(REG_CFG_FORMAT, b.cfg_format());
      apb.write(REG_CFG_RATE, b.cfg_rate());
      apb.write(REG_CFG_OFFSET, b.cfg_offset());
    end
  join
  wait_sent(a);
  drain(4 * offset_min(128) + 4 * row_period(128));

  // without a commit the next frame reuses A
  next = make_frame("config-a-again", "texture_256x64_10", 128, 32, 10, 16, 0);
  next.bpp16 = 24;
  run_and_drain(next);

  // A commit completing at t + 1 of a start of frame at t does not touch that frame, which takes
  // the bank that was pending before, and it is taken by the frame after it. One at t would
  // already replace the pending bank that the start of frame takes.
  commit();
  next = make_frame("commit-at-sof", "texture_256x64_10", 192, 48, 10);
  next.bpp16 = 40;
  next.slot_offset = b.slot_offset;
  write_config(a);
  next.sof_at = cycle + 30;
  fork
    begin
      at_cycle(next.sof_at);
      commit();
    end
    run(next);
  join
  drain(4 * offset_min(192) + 4 * row_period(192));
  next = make_frame("committed-a", "texture_256x64_10", 128, 32, 10, 0, 16);
  next.bpp16 = 24;
  run_and_drain(next);

  // a commit inside the settling time is taken by the frame after it
  write_config(b);
  next = make_frame("commit-settling", "texture_256x64_10", 128, 32, 10, 8, 8);
  next.bpp16 = 24;
  next.sof_at = cycle + 30;
  fork
    begin
      at_cycle(next.sof_at - COMMIT_SETTLE + 1);
      commit();
    end
    run(next);
  join
  drain(4 * offset_min(192) + 4 * row_period(192));

  // a commit in the last cycle of a frame does not touch that frame
  next = make_frame("committed-b", "texture_256x64_10", 192, 48, 10, 24, 0);
  next.bpp16 = 40;
  next.slot_offset = b.slot_offset;
  write_config(a);
  next.sof_at = cycle + 30;
  fork
    begin
      at_cycle(next.sof_at + longint'(next.height - 1) * next.line_period + next.width / 2 - 2);
      commit();
    end
    run(next);
  join
  drain(4 * offset_min(192) + 4 * row_period(192));
  next = make_frame("committed-a-last", "texture_256x64_10", 128, 32, 10, 0, 0);
  next.bpp16 = 24;
  run_and_drain(next);

  // a commit completing four edges before the start of frame is taken by that frame
  write_config(b);
  next = make_frame("commit-four-before", "texture_256x64_10", 192, 48, 10, 8, 0);
  next.bpp16 = 40;
  next.slot_offset = b.slot_offset;
  next.sof_at = cycle + 30;
  fork
    begin
      at_cycle(next.sof_at - COMMIT_SETTLE);
      commit();
      if (apb.completed_at != next.sof_at - COMMIT_SETTLE + 1)
        report_error($sformatf("stimulus: commit completed at edge %0d, planned %0d",
                               apb.completed_at, next.sof_at - COMMIT_SETTLE + 1));
    end
    run(next);
  join
  drain(4 * offset_min(192) + 4 * row_period(192));
endtask

// Chroma of a short frame ends inside a line, and the next frame's chroma must not move.
task automatic test_chroma_short();
  bly_tb_frame cut = make_frame("chroma-cut", "edges_192x64_12", 192, 64, 10);
  bly_tb_frame next;
  cut.luma_lines = 40;
  cut.chroma_cut_beats = 30;
  configure(cut);
  run(cut);
  next = make_frame("after-chroma-cut", "edges_192x64_12", 192, 64, 10, 40, 8);
  run_and_drain(next);
  next = make_frame("after-chroma-cut-2", "texture_256x64_10", 192, 64, 10);
  run_and_drain(next);
  expect_counter(EVENT_FRAME_SHORT, 1);
endtask

// tready stalls on the beat with tlast, on the beat before it and in the middle of a slot.
task automatic test_stall_last_beat();
  bly_tb_frame frame = make_frame("stall", "gradient_256x64_10", 128, 64);
  configure(frame);
  serializer.drop_slice  = 1;
  serializer.drop_beat   = -1;
  serializer.drop_length = 5;
  run_and_drain(frame);
  expect_counter(EVENT_LAST_BEAT_STALL, 1);
  expect_counter(EVENT_SLICE_CUT, 0);
  if (slices_cut != 0) report_error("a stall on the last beat cut the slice");

  serializer.drop_slice = 5;
  serializer.drop_beat = slot_beats(128, frame.bpp16) - 2;
  serializer.drop_length = 3;
  frame = make_frame("stall-before-last", "gradient_256x64_10", 128, 64, 8, 8, 0);
  run_and_drain(frame);
  serializer.drop_slice = 10;
  serializer.drop_beat = 7;
  frame = make_frame("stall-middle", "gradient_256x64_10", 128, 64, 8, 16, 0);
  run_and_drain(frame);
  expect_counter(EVENT_SLICE_CUT, 2);
  expect_counter(EVENT_LAST_BEAT_STALL, 1);
  expect_counter(EVENT_SLICE_DROP, 0);
  if (slices_cut != 2) report_error($sformatf("%0d slices cut, expected 2", slices_cut));
  expect_flagged(1 << EVENT_SLICE_CUT | 1 << EVENT_LAST_BEAT_STALL, 1 << EVENT_SLICE_DROP);
endtask

// A stall that lasts into the next slot drops that slot whole.
task automatic test_slot_drop();
  bly_tb_frame frame = make_frame("drop", "gradient_256x64_10", 128, 48);
  allow_drops = 1;
  configure(frame);
  serializer.drop_slice  = 0;
  serializer.drop_beat   = 10;
  serializer.drop_length = row_period(128) * 3 / 2;
  run_and_drain(frame);
  expect_counter(EVENT_SLICE_CUT, 1);
  expect_counter(EVENT_SLICE_DROP, 1);
  if (slices_dropped != 1) report_error($sformatf("%0d slots dropped, expected 1", slices_dropped));
  expect_flagged(1 << EVENT_SLICE_CUT | 1 << EVENT_SLICE_DROP, 1 << EVENT_LAST_BEAT_STALL);
endtask

// A wide frame followed one line later by a narrow one at its smallest offset.
task automatic test_width_change();
  bly_tb_frame wide = make_frame("wide", "texture_256x64_10", 1024, 16, 10);
  bly_tb_frame narrow = make_frame("narrow", "texture_256x64_10", 64, 16, 10);
  wide.bpp16 = 48;
  wide.line_period = 600;
  configure(wide);
  run(wide);
  narrow.line_period = input_line_period(64);
  write_config(narrow);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  run(narrow);
  drain(4 * offset_min(1024) + 8 * row_period(1024));
  if (rows_late == 0) report_error("no row was late after the width change");
endtask

// Broken lines, a long frame, lines without a start of frame and a refused configuration.
task automatic test_input_errors();
  bly_tb_frame frame = make_frame("short-line", "text_200x40_8", 200, 40);
  bly_tb_frame stray;
  frame.broken_line  = 5;
  frame.broken_beats = -30;
  configure(frame);
  run_and_drain(frame);
  frame = make_frame("long-line", "text_200x40_8", 200, 40);
  frame.broken_line = 17;
  frame.broken_beats = 12;
  run_and_drain(frame);
  frame = make_frame("long-frame", "text_200x40_8", 200, 40);
  frame.luma_lines = 46;
  run_and_drain(frame);
  stray = make_frame("no-sof", "text_200x40_8", 200, 40);
  stray.send_sof = 0;
  stray.luma_lines = 4;
  run(stray);
  frame = make_frame("bad-offset", "text_200x40_8", 200, 40);
  frame.slot_offset = offset_min(200) - 1;
  frame.grant_expected = 0;
  configure(frame);
  run(frame);
  frame = make_frame("good-again", "text_200x40_8", 200, 40);
  configure(frame);
  run_and_drain(frame);
  expect_counter(EVENT_LINE_SHORT, 1);
  expect_counter(EVENT_LINE_LONG, 1);
  // Lines after a complete frame count as extra until the next start of frame: six luma and three
  // chroma lines of the long frame, then the four luma and two chroma lines sent without a marker.
  expect_counter(EVENT_EXTRA_LINE, 15);
  // The refused frame opens nothing, so its 40 luma and 20 chroma lines have no frame.
  expect_counter(EVENT_NO_SOF_LINE, 60);
  expect_counter(EVENT_CONFIG_ERROR, 1);
  expect_flagged(1 << EVENT_LINE_SHORT | 1 << EVENT_LINE_LONG | 1 << EVENT_NO_SOF_LINE |
                 1 << EVENT_EXTRA_LINE | 1 << EVENT_CONFIG_ERROR,
                 1 << EVENT_OVERRUN | 1 << EVENT_FRAME_DROP);
endtask

// Register map, access errors, counters and the interrupt.
task automatic test_registers();
  logic [31:0] value;
  apb.check(REG_ID, ID_VALUE);
  apb.check(REG_CTRL, 0);
  apb.check(REG_CFG_SIZE, CFG_SIZE_RESET);
  apb.check(REG_CFG_FORMAT, CFG_FORMAT_RESET);
  apb.check(REG_CFG_RATE, CFG_RATE_RESET);
  apb.check(REG_CFG_OFFSET, CFG_OFFSET_RESET);
  apb.check(REG_FRAME_NUMBER, 0);
  apb.write(REG_CFG_SIZE, 32'h0040_0100, 0, 4'b0001);
  apb.check(REG_CFG_SIZE, 32'h02D0_0500);
  apb.write(REG_CFG_SIZE, 32'h0040_0100, 0, 4'b0100);
  apb.check(REG_CFG_SIZE, 32'h0240_0500);
  apb.write(REG_ID, 0, 1);
  apb.write(REG_STATUS, 0, 1);
  apb.read(16'h0006, value, 1);
  apb.read(16'h0200, value, 1);
  apb.read(REG_MIP_TABLE, value, 1);
  apb.write(REG_MIP_TABLE, 32'h0102_0304, 0);
  apb.write(REG_MIP_TABLE + 4, 32'h0102_0304, 1, 4'b0011);
  apb.write(REG_CTRL, CTRL_ENABLE);
  apb.write(REG_MIP_TABLE + 8, 32'h0102_0304, 1);
  apb.write(REG_CTRL, 0);
  apb.write(REG_IRQ_ENABLE, 32'h7FFF);
  apb.check(REG_IRQ_ENABLE, 32'h7FFF);
  if (irq !== 1'b0) report_error("irq high with no status bit set");
  pulse_core_reset();
  repeat (10) @(negedge clk);
  apb.check(REG_IRQ_ENABLE, 32'h7FFF);
  pulse_apb_reset();
  repeat (10) @(negedge clk);
  apb.check(REG_IRQ_ENABLE, 0);
  if (irq !== 1'b0) report_error("irq high after the register reset");
endtask


// A one-row 1024-wide frame at its largest offset, then a two-row 256-wide frame at its smallest
// offset. The last-slot term starts the narrow frame's first row, and the slice buffer term its
// second row, 64 cycles after the row period would.
// The narrow lines come at two cycles a beat. Its start of frame is placed, counted from the
// wide row's ready edge, halfway between two bounds: its row 1 must not begin before the wide
// row has been fetched from the half it reuses, and row 1 must be ready before the slice buffer
// term, four slots before the wide slot ends.
task automatic test_row_start();
  bly_tb_frame wide = make_frame("wide-late-slot", "texture_256x64_10", 1024, 16, 10);
  bly_tb_frame narrow = make_frame("narrow-early-slot", "texture_256x64_10", 256, 32, 10, 32, 16);
  longint fetched;
  longint wide_slot_end;
  longint earliest;
  longint latest;
  wide.bpp16 = 16;
  wide.slot_offset = offset_max(1024, wide.bpp16);
  narrow.line_period = narrow.width;
  fetched = ROW_START_DELAY + row_period(1024);
  wide_slot_end = ROW_START_DELAY + wide.slot_offset + slot_beats(1024, wide.bpp16);
  earliest = fetched - 16 * longint'(narrow.line_period);
  latest = wide_slot_end - SLICE_BUFFER_SLOTS * SLOT_CYCLES - ROW_START_DELAY -
      32 * longint'(narrow.line_period);
  if (latest < earliest + 2 * SLOT_CYCLES)
    report_error($sformatf("stimulus: no room for the narrow frame, %0d to %0d", earliest, latest));
  configure(wide);
  launch(wide);
  write_config(narrow);
  commit();
  wait_sent(wide);
  narrow.sof_at = wide.row_ready(0) + longint'((earliest + latest) / 2);
  run(narrow);
  drain(4 * longint'(wide.slot_offset) + 4 * row_period(1024));
  if (row_start_terms[2] == 0) report_error("stimulus: no row was started by the last slot term");
  if (row_start_terms[3] == 0) report_error("stimulus: no row was started by the slice buffer term");
  expect_counter(EVENT_OVERRUN, 0);
  expect_counter(EVENT_FRAME_SHORT, 0);
endtask

// TOOLS OF THE FULL DECISION
// These frames are compared with the model's decisions with every tool available, which the
// stages do not make yet.

// CTUs of a frame for which the model reports a fact, in one column or in all of them
function automatic int model_ctus(bly_tb_frame frame, int field, int column = -1);
  int count = 0;
  if (frame.encoding < 0) return 0;
  for (int row = 0; row < frame.rows_expected; row++)
    for (int col = 0; col < frame.ctu_columns(); col++)
      if ((column < 0 || col == column) && bly_tb_model_ctu(frame.encoding, row, col, field) == 1)
        count++;
  return count;
endfunction

// one frame at each depth and format with the given tools
task automatic run_tool_frames(string name, bit mip, bit mts, bit dq);
  string sources[] = '{"texture_256x64_10", "edges_192x64_12", "gradient_256x64_10"};
  int depths[] = '{8, 10, 12};
  for (int format = 0; format < 2; format++)
    foreach (depths[i]) begin
      bly_tb_frame frame = make_frame($sformatf("%s-%0d-%s", name, depths[i], format ? "400" : "420"),
                                      sources[i], 96, 32, depths[i], 16 * i, 8 * format);
      frame.chroma_420 = format == 0;
      frame.mip_en = mip;
      frame.mts_en = mts;
      frame.dq_en = dq;
      frame.bpp16 = 24 + 8 * i;
      frame.base_qp = 26 + 6 * i + 4 * format;
      frame.tools = MODEL_TOOLS_ALL;
      configure(frame);
      run_and_drain(frame);
    end
endtask

// Dependent quantization alone at every depth and format.
task automatic test_dq();
  run_tool_frames("dq", 0, 0, 1);
endtask

// Dependent quantization with MIP and MTS at every depth and format.
task automatic test_dq_tools();
  run_tool_frames("dq-mip-mts", 1, 1, 1);
endtask

// MIP with the table loaded over APB before the first frame, alone and with MTS.
task automatic test_mip();
  run_tool_frames("mip", 1, 0, 0);
  begin
    bly_tb_frame frame = make_frame("mip-mts", "texture_256x64_10", 128, 32, 10, 64, 0);
    frame.mip_en = 1;
    frame.mts_en = 1;
    frame.tools = MODEL_TOOLS_ALL;
    configure(frame);
    run_and_drain(frame);
  end
endtask

// Random run-time modes with every tool on. Heights are drawn against a budget of CTU slots so
// that a 3840-wide frame stays within a CI run, and the second frame has a width that is not a
// multiple of 16.
task automatic test_random_tools();
  string sources[] = '{
      "gradient_256x64_10",
      "edges_192x64_12",
      "texture_256x64_10",
      "text_200x40_8",
      "noise_128x32_12"
  };
  for (int i = 0; i < 3; i++) begin
    int width = i == 0 ? 2 * $urandom_range(1920, 32) : 2 * $urandom_range(300, 32);
    int columns;
    int rows;
    int height;
    int depth = 8 + 2 * $urandom_range(2);
    bly_tb_frame frame;
    if (i == 1 && width % 16 == 0) width -= 2 * $urandom_range(7, 1);
    columns = ctu_count(width);
    rows = 240 / (columns > R_MIN ? columns : R_MIN);
    rows = rows < 1 ? 1 : rows > 135 ? 135 : rows;
    height = 2 * $urandom_range(8 * rows, 8);
    frame = make_frame($sformatf("random-tools-%0d", i), sources[$urandom_range(4)], width, height,
                       depth, $urandom_range(255), $urandom_range(63));
    frame.chroma_420 = $urandom_range(2) != 0;
    frame.bpp16 = $urandom_range(48, 16);
    frame.base_qp = $urandom_range(51 + 6 * (depth - 8));
    frame.inter_row_en = $urandom_range(1);
    frame.mip_en = 1;
    frame.mts_en = 1;
    frame.dq_en = 1;
    frame.tools = MODEL_TOOLS_ALL;
    frame.slot_offset = $urandom_range(offset_max(width, frame.bpp16), offset_min(width));
    frame.line_period = input_line_period(width) + $urandom_range(400);
    configure(frame);
    run_and_drain(frame);
  end
endtask

// Corner cases with every tool on, each checked on the model's decisions to reach its case:
// 12-bit full-scale detail that the model codes as a 16x16 CU with DST-VII, a fully 4x4-split
// CTU in the left column with no row above, and white noise whose slices spend their reserve
// before the last CTU.
task automatic test_corners_tools();
  bly_tb_frame frame;
  int last;
  bit spent = 0;

  frame = new("corner-dst7", bly_tb_image_pattern(64, 32, 12, 2, seed), 64, 32);
  frame.depth = 12;
  frame.inter_row_en = 0;
  frame.mip_en = 1;
  frame.mts_en = 1;
  frame.dq_en = 1;
  frame.bpp16 = 48;
  frame.base_qp = 75;
  frame.tools = MODEL_TOOLS_ALL;
  configure(frame);
  run_and_drain(frame);
  if (model_ctus(frame, MODEL_CTU_DST7_16) == 0)
    report_error("stimulus: the model codes no 16x16 CU with DST-VII");

  frame = make_frame("corner-split-tools", "text_200x40_8", 64, 32, 8);
  frame.inter_row_en = 0;
  frame.mip_en = 1;
  frame.mts_en = 1;
  frame.dq_en = 1;
  frame.bpp16 = 48;
  frame.base_qp = 30;
  frame.tools = MODEL_TOOLS_ALL;
  configure(frame);
  run_and_drain(frame);
  if (model_ctus(frame, MODEL_CTU_FULL_SPLIT, 0) == 0)
    report_error("stimulus: no CTU of the left column is split to 4x4 in the model");

  frame = new("corner-noise-tools", bly_tb_image_noise(200, 32, 12, seed), 200, 32);
  frame.depth = 12;
  frame.mip_en = 1;
  frame.mts_en = 1;
  frame.dq_en = 1;
  frame.bpp16 = 16;
  frame.base_qp = 65;
  frame.tools = MODEL_TOOLS_ALL;
  configure(frame);
  run_and_drain(frame);
  last = frame.ctu_columns() - 1;
  for (int row = 0; row < frame.rows_expected; row++)
    if (bly_tb_model_ctu(frame.encoding, row, last, MODEL_CTU_FALLBACK) == 1 &&
        bly_tb_model_ctu(frame.encoding, row, 0, MODEL_CTU_FALLBACK) == 0)
      spent = 1;
  if (!spent) report_error("stimulus: no slice of the model spends its reserve before its last CTU");
endtask

// TOOLS AT THE EDGES
// Masks of CU facts gathered over the normally coded CTUs of a frame, from a first row on and in
// one column or all of them.
function automatic int model_mask(bly_tb_frame frame, int field, int first_row = 0,
                                  int column = -1);
  int mask = 0;
  if (frame.encoding < 0) return 0;
  for (int row = first_row; row < frame.rows_expected; row++)
    for (int col = 0; col < frame.ctu_columns(); col++)
      if (column < 0 || col == column) mask |= bly_tb_model_ctu(frame.encoding, row, col, field);
  return mask;
endfunction

function automatic bly_tb_frame tool_frame(string name, string source, int width, int height,
                                           int depth, int base_qp, bit inter_row_en);
  bly_tb_frame frame = make_frame(name, source, width, height, depth);
  frame.inter_row_en = inter_row_en;
  frame.mip_en = 1;
  frame.mts_en = 1;
  frame.dq_en = 1;
  frame.bpp16 = BPP16_MAX;
  frame.base_qp = base_qp;
  frame.tools = MODEL_TOOLS_ALL;
  return frame;
endfunction

// Text with no row above, whose first CTU has no neighbour at all. The model splits it to 4x4
// everywhere and predicts some of its 4x4 CUs by MIP, in 4:2:0 and in 4:0:0.
task automatic test_mip_corner();
  for (int format = 0; format < 2; format++) begin
    bly_tb_frame frame = tool_frame($sformatf("mip-corner-%s", format ? "400" : "420"),
                                    "text_200x40_8", 64, 32, 8, 30, 0);
    frame.chroma_420 = format == 0;
    configure(frame);
    run_and_drain(frame);
    if (bly_tb_model_ctu(frame.encoding, 0, 0, MODEL_CTU_FULL_SPLIT) != 1 ||
        (bly_tb_model_ctu(frame.encoding, 0, 0, MODEL_CTU_MIP_SIZES) & 1) == 0)
      report_error({"stimulus: the first CTU of ", frame.name,
                    " is not split to 4x4 with a MIP CU in the model"});
  end
endtask

// MIP CUs of all three sizes between the two frames, with the row above on and off.
task automatic test_mip_sizes();
  int sizes = 0;
  bly_tb_frame frame = tool_frame("mip-sizes-texture", "texture_256x64_10", 128, 64, 10, 40, 1);
  frame.bpp16 = 32;
  configure(frame);
  run_and_drain(frame);
  sizes |= model_mask(frame, MODEL_CTU_MIP_SIZES);

  frame = tool_frame("mip-sizes-edges", "edges_192x64_12", 192, 64, 12, 40, 0);
  configure(frame);
  run_and_drain(frame);
  sizes |= model_mask(frame, MODEL_CTU_MIP_SIZES);
  if (sizes != 7) report_error($sformatf("stimulus: MIP CU sizes %b in the model, not all three", sizes));
endtask

// Every slice starts with no row above, so the CUs of rows 1 and on predict from substituted
// references on their top edge. Below the first row the model codes angular CUs of all three
// sizes, angles from every step of the search, and angular CUs in the left column.
task automatic test_angular_edges();
  int sizes;
  int steps;
  int left;
  bly_tb_frame frame = tool_frame("angular-edges", "texture_256x64_10", 128, 64, 10, 40, 0);
  frame.bpp16 = 32;
  configure(frame);
  run_and_drain(frame);
  sizes = model_mask(frame, MODEL_CTU_ANGULAR_SIZES, 1);
  steps = model_mask(frame, MODEL_CTU_ANGLE_STEPS, 1);
  left  = model_mask(frame, MODEL_CTU_ANGULAR_SIZES, 1, 0);
  if (sizes != 7 || steps != 7 || left == 0)
    report_error($sformatf("stimulus: angular CUs below the first row have sizes %b and steps %b, %0s in the left column",
                           sizes, steps, left != 0 ? "some" : "none"));
endtask

// Each of the five MTS pairs carries a nonzero level in a luma CU of each 12-bit frame, once with
// each quantizer.
task automatic test_mts_pairs_12();
  for (int dq = 0; dq < 2; dq++) begin
    bly_tb_frame frame = tool_frame($sformatf("mts-pairs-12-%s", dq ? "dq" : "scalar"),
                                    "edges_192x64_12", dq ? 64 : 192, dq ? 32 : 64, 12, 40, 0);
    int pairs;
    frame.dq_en = dq;
    configure(frame);
    run_and_drain(frame);
    pairs = model_mask(frame, MODEL_CTU_MTS_PAIRS);
    if (pairs != 5'h1f)
      report_error($sformatf("stimulus: MTS pairs %b with nonzero levels in %s", pairs, frame.name));
  end
endtask

// SECOND-RELEASE SEARCH
// Frames built for the mode search, compared with the model's decisions of the stages' own tool
// set. The model's trace must show planar, DC and the angle groups around modes 2, 18 and 34 at
// every CU size, angular CUs in the first row of slices and a chroma mode other than DC, so that a
// search or decide that keeps to DC fails either here or on the slices. The image places each of
// these CUs as the model's own prediction from a textured boundary, so every seed holds them.

localparam int MODE_CLASS_PLANAR = 0;
localparam int MODE_CLASS_DC = 1;
localparam int MODE_CLASS_ANGLE_2 = 2;  // groups of five around modes 2, 10, 18, 26 and 34
localparam int MODE_CLASS_ANGLE_18 = 4;
localparam int MODE_CLASS_ANGLE_34 = 6;
localparam int MODE_CLASS_ANGULAR = 24'h7C7C7C;  // every angle group at every size

function automatic string mode_class_name(int mode_class);
  case (mode_class)
    MODE_CLASS_PLANAR: return "planar";
    MODE_CLASS_DC: return "DC";
    7: return "MIP";
    default: return $sformatf("angle group %0d", 8 * (mode_class - 2) + 2);
  endcase
endfunction

function automatic string chroma_mode_name(int mode);
  string names[] = '{"planar", "DC", "horizontal", "vertical", "DM"};
  return mode >= 0 && mode < 5 ? names[mode] : "none";
endfunction

// Luma mode classes of the model's normally coded CTUs in rows first_row to last_row, as
// MODEL_CTU_MODE_CLASSES encodes them.
function automatic int model_mode_classes(bly_tb_frame frame, int first_row, int last_row);
  int mask = 0;
  if (frame.encoding < 0) return 0;
  for (int row = first_row; row <= last_row && row < frame.rows_expected; row++)
    for (int col = 0; col < frame.ctu_columns(); col++) begin
      int classes = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_MODE_CLASSES);
      if (classes > 0) mask |= classes;
    end
  return mask;
endfunction

function automatic int model_chroma_modes(bly_tb_frame frame);
  int mask = 0;
  if (frame.encoding < 0 || !frame.chroma_420) return 0;
  for (int row = 0; row < frame.rows_expected; row++)
    for (int col = 0; col < frame.ctu_columns(); col++) begin
      int mode = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_CHROMA_MODE);
      if (mode >= 0 && mode < 5) mask |= 1 << mode;
    end
  return mask;
endfunction

// The cover points of the test plan read these lines from the logs of passing tests.
function automatic void cover_modes(bly_tb_frame frame);
  int classes = model_mode_classes(frame, 0, frame.rows_expected - 1);
  int chroma = model_chroma_modes(frame);
  int cu_sizes = model_mask(frame, MODEL_CTU_CU_SIZES);
  int mts_sizes = model_mask(frame, MODEL_CTU_MTS_SIZES);
  int mip_kinds = model_mask(frame, MODEL_CTU_MIP_KINDS);
  string sizes[] = '{"4x4", "8x8", "16x16"};
  foreach (sizes[size]) begin
    if (cu_sizes[size]) $display("BLY_TB cover CU %s", sizes[size]);
    for (int mode_class = 0; mode_class < 8; mode_class++)
      if (classes[8*size+mode_class])
        $display("BLY_TB cover luma %s %s", sizes[size], mode_class_name(mode_class));
    for (int pair = 0; pair < 5; pair++)
      if (frame.mts_en && mts_sizes[5*size+pair])
        $display("BLY_TB cover MTS %s pair %0d", sizes[size], pair);
    if (mip_kinds[2*size]) $display("BLY_TB cover MIP %s plain", sizes[size]);
    if (mip_kinds[2*size+1]) $display("BLY_TB cover MIP %s transposed", sizes[size]);
  end
  for (int mode = 0; mode < 5; mode++)
    if (chroma[mode]) $display("BLY_TB cover chroma %s", chroma_mode_name(mode));
  if ((model_mode_classes(frame, 0, frame.inter_row_en ? 0 : frame.rows_expected - 1) &
       MODE_CLASS_ANGULAR) != 0)
    $display("BLY_TB cover angular CU with no row above");
endfunction

// Two frames at the depth of +depth, one 4:2:0 and one 4:0:0, with widths that are not
// multiples of 16, the row above and dependent quantization each on in one of them. The 16x16 CU
// near mode 34 needs the row above, and the other classes are placed in both frames.
task automatic test_search_modes();
  int depth = 8;
  int classes = 0;
  int first_row = 0;
  int chroma = 0;
  int widths[] = '{200, 232, 168};
  int index;
  void'($value$plusargs("depth=%d", depth));
  index = (depth - 8) / 2;
  for (int format = 0; format < 2; format++) begin
    int width = widths[(index+format)%3];
    int height = format ? 40 : 48;
    bit inter_row_en = (index + format) % 2 == 0;
    int image = bly_tb_image_modes(width, height, depth, int'(inter_row_en), seed);
    bly_tb_frame frame = new($sformatf("search-modes-%0d-%s", depth, format ? "400" : "420"), image,
                             width, height);
    frame.depth = depth;
    frame.chroma_420 = format == 0;
    frame.inter_row_en = inter_row_en;
    frame.dq_en = !frame.inter_row_en;
    frame.bpp16 = depth == 12 && format == 0 ? 40 : 32;
    frame.base_qp = 32 + 12 * index;
    configure(frame);
    run_and_drain(frame);
    classes |= model_mode_classes(frame, 0, frame.rows_expected - 1);
    first_row |= model_mode_classes(frame, 0, frame.inter_row_en ? 0 : frame.rows_expected - 1);
    chroma |= model_chroma_modes(frame);
  end

  for (int size = 0; size < 3; size++) begin
    int wanted[] = '{MODE_CLASS_PLANAR, MODE_CLASS_DC, MODE_CLASS_ANGLE_2, MODE_CLASS_ANGLE_18,
                     MODE_CLASS_ANGLE_34};
    foreach (wanted[i])
      if (!classes[8*size+wanted[i]])
        report_error($sformatf("modes: no %0dx%0d CU of class %s in the model's decisions",
                               4 << size, 4 << size, mode_class_name(wanted[i])));
  end
  if ((first_row & MODE_CLASS_ANGULAR) == 0)
    report_error("modes: no angular CU in a row with no row above in the model's decisions");
  if ((chroma & ~(1 << 1)) == 0)
    report_error($sformatf("modes: chroma modes %05b in the model's decisions, none but DC", chroma));
endtask

// DEPENDENT QUANTIZATION IN THE STAGES
// These frames are compared with the model's decisions of the stages' own DC and DCT-II with
// the dependent quantizer, whatever the stages' default tool set is.

// lowest and highest QP' that the model gives the CTUs of a frame
function automatic void model_qp_range(bly_tb_frame frame, output int lowest, output int highest);
  lowest  = 1 << 30;
  highest = -1;
  if (frame.encoding < 0) return;
  for (int row = 0; row < frame.rows_expected; row++)
  for (int col = 0; col < frame.ctu_columns(); col++) begin
    int qp = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_QP);
    if (qp < lowest) lowest = qp;
    if (qp > highest) highest = qp;
  end
endfunction

// highest QP' of a normally coded CTU in the model, -1 if there is none
function automatic int model_coded_qp_high(bly_tb_frame frame);
  int highest = -1;
  if (frame.encoding < 0) return -1;
  for (int row = 0; row < frame.rows_expected; row++)
  for (int col = 0; col < frame.ctu_columns(); col++)
    if (bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_FALLBACK) == 0 &&
        bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_QP) > highest)
      highest = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_QP);
  return highest;
endfunction

function automatic void dq_frame(bly_tb_frame frame, int bpp16, int base_qp);
  frame.dq_en   = 1;
  frame.tools   = MODEL_TOOLS_STAGES;
  frame.bpp16   = bpp16;
  frame.base_qp = base_qp;
endfunction

task automatic expect_coded(bly_tb_frame frame);
  int ctus = frame.rows_expected * frame.ctu_columns();
  if (frame.encoding >= 0 && model_ctus(frame, MODEL_CTU_FALLBACK) == ctus)
    report_error($sformatf("stimulus: every CTU of %s falls back in the model", frame.name));
endtask

// Every depth and format, at the lowest QP' with 48 sixteenths and at the highest with 16, on
// widths that are not multiples of 16. The sources at the lowest QP' are picked so that the model
// codes CTUs normally at QP' 0, which textured content would spend in fallback. At the highest
// the complexity estimate alone stays 3 below QP_MAX, so the rate-control pattern opens each
// slice with three noise CTUs and then codes a tile CTU normally at QP_MAX. The high frames are
// five CTUs wide, because a wider budget lets a second noise CTU be coded and the tile fall back.
task automatic test_dq_depths();
  string sources[] = '{
      "gradient_256x64_10",
      "",
      "",
      "gradient_256x64_10",
      "flat_64x32_8",
      ""
  };
  int widths[] = '{88, 72, 72, 88, 72, 72};
  int x0[] = '{0, 16, 32, 48, 0, 0};
  int y0[] = '{0, 8, 0, 16, 0, 0};
  foreach (sources[i]) begin
    int depth = 8 + 2 * (i / 2);
    int qp_max = QP_MAX_8BIT + 6 * (depth - 8);
    bit lowest = i == 0 || i == 3 || i == 4;
    string name = $sformatf("dq-%0d-%s-%s", depth, i % 2 ? "400" : "420", lowest ? "low" : "top");
    int qp_low;
    int qp_high;
    int coded_high;
    bly_tb_frame frame;
    if (lowest) begin
      frame = make_frame(name, sources[i], widths[i], 32, depth, x0[i], y0[i]);
    end else begin
      frame = new(name, bly_tb_image_pattern(widths[i], 32, depth, 3, seed), widths[i], 32);
      frame.depth = depth;
    end
    frame.chroma_420 = i % 2 == 0;
    dq_frame(frame, lowest ? BPP16_MAX : BPP16_MIN, lowest ? 0 : qp_max);
    configure(frame);
    run_and_drain(frame);
    expect_coded(frame);
    model_qp_range(frame, qp_low, qp_high);
    coded_high = model_coded_qp_high(frame);
    $display("BLY_TB frame %s: QP' %0d to %0d in the model, %0d on a normal CTU", frame.name,
             qp_low, qp_high, coded_high);
    if (lowest && qp_low != 0)
      report_error($sformatf("stimulus: %s never reaches QP' 0", frame.name));
    if (!lowest && qp_high != qp_max)
      report_error($sformatf("stimulus: %s never reaches QP' %0d", frame.name, qp_max));
    if (!lowest && coded_high != qp_max)
      report_error($sformatf("stimulus: %s codes no CTU normally at QP' %0d", frame.name, qp_max));
  end
endtask

// 12-bit white noise at a QP' where the model codes some CTUs and lets others fall back, then
// text with no row above, whose left CTU the model splits to 4x4 everywhere.
task automatic test_dq_corners();
  bly_tb_frame frame = new("dq-noise", bly_tb_image_noise(104, 32, 12, seed), 104, 32);
  frame.depth = 12;
  dq_frame(frame, BPP16_MAX, 65);
  configure(frame);
  run_and_drain(frame);
  expect_coded(frame);

  frame = make_frame("dq-split", "text_200x40_8", 64, 32, 8);
  frame.inter_row_en = 0;
  dq_frame(frame, BPP16_MAX, 36);
  configure(frame);
  run_and_drain(frame);
  if (model_ctus(frame, MODEL_CTU_FULL_SPLIT, 0) == 0)
    report_error("stimulus: no CTU of the left column is split to 4x4 in the model");
endtask

// dq_en is cleared and set again by a write of CFG_FORMAT alone while the frame before is still
// in the stages. Then a core reset in mid-slot with dq_en set, after which the next frame must be
// coded with the active configuration, dependent quantization included.
task automatic test_dq_switch();
  bly_tb_frame frame;
  longint unsigned reset_cycle;
  for (int i = 0; i < 3; i++) begin
    frame =
        make_frame($sformatf("dq-switch-%0d", i), "texture_256x64_10", 128, 32, 10, 40 * i, 8 * i);
    dq_frame(frame, 32, 38);
    frame.dq_en = i != 1;
    frame.grant_expected = 1;
    if (i == 0) write_config(frame);
    else apb.write(REG_CFG_FORMAT, frame.cfg_format());
    commit();
    repeat (COMMIT_SETTLE + 2) @(negedge clk);
    run(frame);
  end
  drain(4 * offset_min(128) + 4 * row_period(128));

  frame = make_frame("dq-reset", "edges_192x64_12", 128, 48, 12);
  dq_frame(frame, 32, 50);
  configure(frame);
  launch(frame);
  while (serializer.open_slice == null) @(negedge clk);
  repeat ($urandom_range(slot_beats(128, frame.bpp16) - 2, 1)) @(negedge clk);
  reset_cycle = cycle;
  isp.abort   = 1;
  pulse_core_reset($urandom_range(12, 4));
  core_restart(reset_cycle + RESET_EDGES);
  open_frame = null;
  wait_sent(frame);

  frame = make_frame("dq-after-reset", "edges_192x64_12", 128, 48, 12, 32, 16);
  dq_frame(frame, 32, 50);
  run_and_drain(frame);
  if (serializer.resyncs != 1)
    report_error($sformatf("%0d open slices discarded, expected 1", serializer.resyncs));
  $display("BLY_TB core reset at cycle %0d", reset_cycle);
endtask

// CHROMA LEAD WINDOW
// A chroma marker may lead the luma marker by up to CHROMA_LEAD cycles. Here the first chroma
// line has two beats, so it ends while its marker waits in that window. With no luma marker the
// lines have no frame and each counts as NO_SOF_LINE after a 4:2:0 frame, while after a 4:0:0
// frame the chroma stream is discarded without any count. When the luma marker follows, a 4:2:0
// frame pairs with the chroma, so the line is short and no NO_SOF_LINE, and a 4:0:0 frame
// discards it. +lead_cycles and +lead_beats (0 for a whole line) vary the case.
int lead_cycles = CHROMA_LEAD;
int lead_beats = 2;

function automatic bly_tb_frame lead_frame(string name, bit chroma_420, bit luma, int x0);
  bly_tb_frame frame = make_frame(name, "edges_192x64_12", 128, 32, 10, x0, 0);
  void'($value$plusargs("lead_cycles=%d", lead_cycles));
  void'($value$plusargs("lead_beats=%d", lead_beats));
  frame.chroma_420 = chroma_420;
  frame.send_chroma = 1;
  frame.send_luma = luma;
  frame.chroma_lead = lead_cycles;
  frame.chroma_delay = 0;
  frame.chroma_short_line = lead_beats > 0 ? 0 : -1;
  frame.chroma_short_beats = lead_beats;
  if (!luma) frame.luma_lines = 8;
  return frame;
endfunction

task automatic test_chroma_lead();
  bly_tb_frame frame = make_frame("before-420", "edges_192x64_12", 128, 32, 10);
  configure(frame);
  run_and_drain(frame);
  frame = lead_frame("chroma-alone-after-420", 1, 0, 16);
  run(frame);
  repeat (400) @(negedge clk);
  expect_counter(EVENT_NO_SOF_LINE, 4);

  frame = make_frame("before-400", "edges_192x64_12", 128, 32, 10, 32, 0);
  frame.chroma_420 = 0;
  configure(frame);
  run_and_drain(frame);
  frame = lead_frame("chroma-alone-after-400", 0, 0, 48);
  run(frame);
  repeat (400) @(negedge clk);
  expect_counter(EVENT_NO_SOF_LINE, 4);
  expect_counter(EVENT_FRAME_SHORT, 0);
  expect_counter(EVENT_FRAME_DONE, 2);
endtask

task automatic test_chroma_lead_pair();
  bly_tb_frame frame = lead_frame("lead-420", 1, 1, 0);
  configure(frame);
  run_and_drain(frame);
  expect_counter(EVENT_LINE_SHORT, lead_beats > 0 ? 1 : 0);
  expect_counter(EVENT_NO_SOF_LINE, 0);
  expect_counter(EVENT_FRAME_SHORT, 0);

  frame = lead_frame("lead-400", 0, 1, 32);
  configure(frame);
  run_and_drain(frame);
  expect_counter(EVENT_NO_SOF_LINE, 0);
  expect_counter(EVENT_FRAME_SHORT, 0);
  expect_counter(EVENT_CONFIG_ERROR, 0);
  expect_counter(EVENT_FRAME_DROP, 0);
  expect_counter(EVENT_FRAME_DONE, 2);
endtask

// RATE CONTROL AT THE LOAD FLOOR
// Three flat CTUs open every slice and uniform noise of up to 6 LSB either way follows, a standard
// deviation near 4 LSB, at 12 bits in 4:2:0 with 32 sixteenths and QP_BASE 56. Without the load
// floor the opening steps took QP(3) to 0, where the noise needs more than 440 coder cycles. No CTU
// may fall back for coder cycles or context-coded bins, every slice keeps at most one CTU in
// fallback, and no CTU may miss the binarizer's deadline.
//
// The fallback kind is not seen at the ports, only the commit flag and the FALLBACK counter. The
// model predicts every fallback of the commit rule and none caused by time, so a CTU that the
// encoder lets fall back while the model codes it normally is counted as a time fallback.
localparam int FLOOR_FLAT_COLUMNS = 3;
localparam int FLOOR_NOISE_AMPLITUDE = 6;
localparam int COMMIT_CYCLE_LIMIT = 440;  // limits of the commit rule
localparam int COMMIT_BIN_LIMIT = 768;
localparam int FLOOR_LOAD_LEAST = 360;  // coder cycles of CTU 3 that keep the case near its slot

function automatic string fallback_reason(bly_tb_frame frame, int row, int col);
  if (bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_CODER_CYCLES) > COMMIT_CYCLE_LIMIT)
    return "coder cycles";
  if (bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_CONTEXT_BINS) > COMMIT_BIN_LIMIT)
    return "context bins";
  return "budget";
endfunction

task automatic check_floor_row(bly_tb_frame frame, int row, ref int model_total);
  int columns = frame.ctu_columns();
  int model_count = 0;
  int seen_count = 0;
  int time_count = 0;
  int qp_low = 1 << 30;
  int qp_high = -1;
  int kept_cycles = 0;
  string model_list = "";
  for (int col = 0; col < columns; col++) begin
    int index = row * columns + col;
    int qp = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_QP);
    int cycles = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_CODER_CYCLES);
    bit model_fallback = bly_tb_model_ctu(frame.encoding, row, col, MODEL_CTU_FALLBACK) != 0;
    if (qp < qp_low) qp_low = qp;
    if (qp > qp_high) qp_high = qp;
    if (model_fallback) begin
      model_count++;
      if (fallback_reason(frame, row, col) != "budget")
        report_error($sformatf("%s CTU (%0d, %0d): falls back for %s at QP' %0d", frame.name, col,
                               row, fallback_reason(frame, row, col), qp));
      model_list = {model_list, $sformatf(" %0d (QP' %0d, %0d cycles, %s)", col, qp, cycles,
                                          fallback_reason(frame, row, col))};
    end else if (cycles > kept_cycles) kept_cycles = cycles;
    if (!frame.fallback_seen.exists(index)) begin
      report_error($sformatf("%s CTU (%0d, %0d): no commit observed", frame.name, col, row));
      continue;
    end
    if (frame.fallback_seen[index]) seen_count++;
    if (frame.fallback_seen[index] && !model_fallback) begin
      time_count++;
      report_error($sformatf(
                   "%s CTU (%0d, %0d): time fallback at QP' %0d, the model codes it in %0d cycles",
                   frame.name,
                   col,
                   row,
                   qp,
                   cycles
                   ));
    end
    if (!frame.fallback_seen[index] && model_fallback)
      report_error($sformatf("%s CTU (%0d, %0d): coded normally, the model lets it fall back",
                             frame.name, col, row));
  end
  model_total += model_count;
  $display(
      "BLY_TB MEASURE %s row %0d: QP' %0d to %0d, %0d model fallbacks at CTUs%s, %0d seen, %0d by time, kept CTUs up to %0d coder cycles",
      frame.name, row, qp_low, qp_high, model_count, model_count != 0 ? model_list : " none",
      seen_count, time_count, kept_cycles);
  if (bly_tb_model_ctu(frame.encoding, row, FLOOR_FLAT_COLUMNS, MODEL_CTU_CODER_CYCLES) <
      FLOOR_LOAD_LEAST)
    report_error($sformatf(
                 "stimulus: %s row %0d loads the coder with %0d cycles at CTU %0d, under %0d",
                 frame.name,
                 row,
                 bly_tb_model_ctu(frame.encoding, row, FLOOR_FLAT_COLUMNS, MODEL_CTU_CODER_CYCLES),
                 FLOOR_FLAT_COLUMNS,
                 FLOOR_LOAD_LEAST
                 ));
  if (seen_count > 1)
    report_error($sformatf("%s row %0d: %0d CTUs fall back, at most one may", frame.name, row,
                           seen_count));
endtask

task automatic test_rc_floor();
  int widths[] = '{256, 640};
  foreach (widths[i]) begin
    int model_total = 0;
    bly_tb_frame frame = new(
        $sformatf("rc-floor-%0d", widths[i]),
        bly_tb_image_flat_noise(widths[i], 32, 12, FLOOR_FLAT_COLUMNS, FLOOR_NOISE_AMPLITUDE, seed),
        widths[i],
        32
    );
    frame.depth = 12;
    frame.bpp16 = 32;
    frame.base_qp = 56;
    apb.write(counter_address(EVENT_FALLBACK), 0);
    configure(frame);
    run_and_drain(frame);
    if (frame.encoding < 0) continue;
    for (int row = 0; row < frame.rows_expected; row++) check_floor_row(frame, row, model_total);
    expect_counter(EVENT_FALLBACK, model_total);
  end
endtask

// TEST SELECTION
// Each test has its own initial block, which keeps the generated coroutines small enough to
// compile in reasonable time.
bit test_started = 0;

initial begin
  void'($value$plusargs("test=%s", test_name));
  void'($value$plusargs("cases=%s", cases));
  void'($value$plusargs("seed=%d", seed));
  void'($urandom(seed));
  $display("BLY_TB test %s seed %0d", test_name, seed);
  reset_both();
  load_mip_table();
  test_started = 1;
end

initial begin
  wait (test_started);
  if (test_name == "smoke") begin
    test_smoke();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "images") begin
    test_images();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "tools") begin
    test_tools();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "random") begin
    test_random();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "latency_4k") begin
    test_latency_4k();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "corners") begin
    test_corners();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "row_period") begin
    test_row_period();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "short_frames") begin
    test_short_frames();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "first_row_cut") begin
    test_first_row_cut();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "core_reset") begin
    test_core_reset();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "apb_reset") begin
    test_apb_reset();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "apb_reset_sof") begin
    test_apb_reset_sof();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "shadow_commit") begin
    test_shadow_commit();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "chroma_short") begin
    test_chroma_short();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "stall_last_beat") begin
    test_stall_last_beat();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "slot_drop") begin
    test_slot_drop();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "width_change") begin
    test_width_change();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "input_errors") begin
    test_input_errors();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset_mip_table") begin
    test_reset_mip_table();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "registers") begin
    test_registers();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "row_start") begin
    test_row_start();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "dq") begin
    test_dq();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "dq_tools") begin
    test_dq_tools();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mip") begin
    test_mip();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "random_tools") begin
    test_random_tools();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "corners_tools") begin
    test_corners_tools();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "chroma_lead") begin
    test_chroma_lead();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "chroma_lead_pair") begin
    test_chroma_lead_pair();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "dq_depths") begin
    test_dq_depths();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "dq_corners") begin
    test_dq_corners();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "dq_switch") begin
    test_dq_switch();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mip_corner") begin
    test_mip_corner();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mip_sizes") begin
    test_mip_sizes();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "angular_edges") begin
    test_angular_edges();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mts_pairs_12") begin
    test_mts_pairs_12();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "search_modes") begin
    test_search_modes();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "rc_floor") begin
    test_rc_floor();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "decide_worst") begin
    test_decide_worst();
    finish_test();
  end
end

initial begin
  static
  string
  known[] = '{
      "smoke",
      "images",
      "tools",
      "random",
      "latency_4k",
      "corners",
      "row_period",
      "short_frames",
      "first_row_cut",
      "core_reset",
      "apb_reset",
      "apb_reset_sof",
      "shadow_commit",
      "commit_last_cycle",
      "chroma_short",
      "stall_last_beat",
      "slot_drop",
      "width_change",
      "input_errors",
      "reset_mip_table",
      "registers",
      "registers_full",
      "registers_edges",
      "overrun",
      "overrun_skew",
      "row_start",
      "dq",
      "dq_tools",
      "mip",
      "random_tools",
      "corners_tools",
      "chroma_lead",
      "chroma_lead_pair",
      "mip_refused",
      "mip_sof",
      "mip_preset",
      "dq_depths",
      "dq_corners",
      "dq_switch",
      "mip_corner",
      "mip_sizes",
      "angular_edges",
      "mts_pairs_12",
      "search_modes",
      "rc_floor",
      "tuser_midline",
      "registers_gaps",
      "reset_traffic",
      "overrun_chroma",
      "decide_worst",
      "search_mip",
      "search_mip_schedule",
      "input_high_bits",
      "chroma_lead_lines",
      "chroma_queue_join",
      "chroma_queue_closed",
      "chroma_window_drops",
      "chroma_claim_overrun",
      "frame_done_pair",
      "latency_offset_max",
      "mts_rate"
  };
  wait (test_started);
  if (!(test_name inside {known})) begin
    report_error({"unknown test ", test_name});
    finish_test();
  end
end
