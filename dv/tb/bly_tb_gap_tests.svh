// SLOT LOOKUP
task automatic wait_slot(bly_tb_frame frame, int row, output bly_tb_slot slot);
  slot = null;
  while (slot == null) begin
    @(negedge clk);
    place_ready_rows();
    foreach (planned[i]) if (planned[i].frame == frame && planned[i].row == row) slot = planned[i];
  end
endtask

// TUSER INSIDE A LINE
// Frame A stops after some beats of luma line y, and the marker of frame B comes two edges after
// the last of them, so the marked beat falls inside line y of A. B is a whole frame from that beat
// on. Chroma of A holds only whole lines: y is odd, so its chroma line is already complete, or y
// is 0 and A sends no chroma at all.
task automatic test_tuser_midline();
  int cut_lines[] = '{0, 37, 63};
  int cut_beats[] = '{10, 20, 30};
  int rows_kept[] = '{0, 2, 3};
  int slices_expected = 0;
  int fallbacks_expected = 0;
  logic [31:0] value;
  bly_tb_frame coded[$];

  apb.write(REG_IRQ_ENABLE, 1 << EVENT_FRAME_SHORT);
  foreach (cut_lines[i]) begin
    bly_tb_frame cut = make_frame($sformatf("cut-in-line-%0d", cut_lines[i]), "texture_256x64_10",
                                  128, 64, 10, 32 * i, 0);
    bly_tb_frame restart = make_frame($sformatf("restart-%0d", i), "texture_256x64_10", 128, 64,
                                      10, 32 * i + 16, 0);
    longint unsigned t;
    int done_before;
    int short_before;
    cut.luma_lines = cut_lines[i] + 1;
    cut.luma_cut_beats = cut_beats[i];
    if (cut_lines[i] == 0) cut.chroma_cut_beats = 0;
    restart.grant_expected = 1;
    if (i == 0) configure(cut);
    apb.read(counter_address(EVENT_FRAME_DONE), value);
    done_before = int'(value);
    apb.read(counter_address(EVENT_FRAME_SHORT), value);
    short_before = int'(value);
    apb.write(REG_IRQ_STATUS, 1 << EVENT_FRAME_SHORT);

    cut.sof_at = cycle + 40;
    t = cut.sof_at + cut.line_start(cut_lines[i]) + longint'(cut_beats[i] - 1) + 2;
    restart.sof_at = t;
    launch(cut);
    fork
      launch(restart);
      case (i)
        // A was closed in its first row, so its entry is released at t + 3 and counted at t + 4.
        0: begin
          read_at(t + 3, REG_STATUS, STATUS_LEGAL | 32'hD, '1, "STATUS before the release of A");
          read_at(t + 5, REG_STATUS, STATUS_LEGAL | 32'h9, '1, "STATUS after the release of A");
          read_at(t + 7, counter_address(EVENT_FRAME_DONE), done_before + 1, '1,
                  "FRAME_DONE after the release of A");
          read_at(t + 9, counter_address(EVENT_FRAME_SHORT), short_before + 1, '1,
                  "FRAME_SHORT after the restart");
        end
        1: begin
          read_at(t + 4, counter_address(EVENT_FRAME_SHORT), short_before, '1,
                  "FRAME_SHORT one edge after its K");
          read_at(t + 6, counter_address(EVENT_FRAME_SHORT), short_before + 1, '1,
                  "FRAME_SHORT three edges after its K");
        end
        default: begin
          read_at(t + 5, REG_IRQ_STATUS, 1 << EVENT_FRAME_SHORT, 1 << EVENT_FRAME_SHORT,
                  "IRQ_STATUS.FRAME_SHORT two edges after its K");
          read_at(t + 7, counter_address(EVENT_FRAME_SHORT), short_before + 1, '1,
                  "FRAME_SHORT after the restart");
        end
      endcase
    join
    if (restart.sof_cycle != t)
      report_error($sformatf("stimulus: marker of %s accepted at edge %0d, planned %0d",
                             restart.name, restart.sof_cycle, t));
    if (cut.rows_expected != rows_kept[i])
      report_error($sformatf("stimulus: %s has %0d rows ready at the restart, planned %0d",
                             cut.name, cut.rows_expected, rows_kept[i]));
    if (!restart.granted) report_error($sformatf("%s: the marker inside a line opened no frame",
                                                 restart.name));
    wait_sent(restart);
    drain(4 * longint'(restart.slot_offset) + 4 * row_period(restart.width));
    if (irq !== 1'b1) report_error($sformatf("irq low after the restart in line %0d", cut_lines[i]));
    slices_expected += rows_kept[i] + restart.ctu_rows();
    coded.push_back(cut);
    coded.push_back(restart);
  end

  // COUNTERS AND STATUS BITS
  // The dropped partial lines raise no line event, so only the three short frames are errors.
  foreach (coded[i]) fallbacks_expected += model_ctus(coded[i], MODEL_CTU_FALLBACK);
  if (slices_checked != slices_expected)
    report_error($sformatf("%0d slices checked, expected %0d", slices_checked, slices_expected));
  expect_counter(EVENT_FRAME_SHORT, 3);
  expect_counter(EVENT_LINE_SHORT, 0);
  expect_counter(EVENT_LINE_LONG, 0);
  expect_counter(EVENT_NO_SOF_LINE, 0);
  expect_counter(EVENT_EXTRA_LINE, 0);
  expect_counter(EVENT_OVERRUN, 0);
  expect_counter(EVENT_CONFIG_ERROR, 0);
  expect_counter(EVENT_FRAME_DROP, 0);
  expect_counter(EVENT_ROW_LATE, rows_late);
  expect_counter(EVENT_FALLBACK, fallbacks_expected);
  expect_counter(EVENT_SLICE_SENT, slices_expected);
  expect_counter(EVENT_SLICE_CUT, 0);
  expect_counter(EVENT_SLICE_DROP, 0);
  expect_counter(EVENT_LAST_BEAT_STALL, 0);
  expect_counter(EVENT_FRAME_DONE, 6);
  apb.check(REG_FRAME_NUMBER, 6);
  expect_flagged(1 << EVENT_FRAME_SHORT | 1 << EVENT_SLICE_SENT | 1 << EVENT_FRAME_DONE,
                 1 << EVENT_LINE_SHORT | 1 << EVENT_LINE_LONG | 1 << EVENT_NO_SOF_LINE |
                 1 << EVENT_EXTRA_LINE | 1 << EVENT_OVERRUN | 1 << EVENT_CONFIG_ERROR |
                 1 << EVENT_FRAME_DROP | 1 << EVENT_SLICE_CUT | 1 << EVENT_SLICE_DROP |
                 1 << EVENT_LAST_BEAT_STALL);
  apb.write(REG_IRQ_ENABLE, 1 << EVENT_LINE_SHORT | 1 << EVENT_NO_SOF_LINE);
  @(negedge clk);
  if (irq !== 1'b0) report_error("irq high with only the line events enabled");
  print_counters("after three restarts inside a line");
endtask

// REGISTER GAPS
// Rules of the register map that the other register tests leave out: STATUS after both resets
// from the first access, the wait state of a refused MIP write, the fill counters and LAST_SLICE
// against a slot start, and one event raised by both streams at one edge.
task automatic test_registers_gaps();
  logic [31:0] value;
  bit slave_error;
  longint unsigned fall;
  longint unsigned x;
  int sent_before;
  logic [3:0] strobes[] = '{4'b0111, 4'b1000, 4'b0000};
  bly_tb_slot slot;
  bly_tb_frame fill;
  bly_tb_frame frame;
  bly_tb_frame line;

  // BOTH RESETS
  // rst_n and preset_n rise together. The first access completes at the sixth edge, and STATUS
  // reads its reset value of 0 until SHADOW_VALID is seen at the tenth.
  at_cycle(cycle + 4);
  fall = cycle;
  rst_n = 0;
  preset_n = 0;
  at_cycle(fall + 6);
  rst_n = 1;
  preset_n = 1;
  core_restart(fall + longint'(RESET_EDGES));
  open_frame = null;
  enabled = 0;
  next_frame_number = 0;
  read_at(fall + 5 + FIRST_TRANSFER_EDGE, REG_STATUS, 0, '1, "sixth edge after both resets");
  read_at(fall + 7 + FIRST_TRANSFER_EDGE, REG_STATUS, 0, '1, "eighth edge after both resets");
  read_at(fall + 9 + FIRST_TRANSFER_EDGE, REG_STATUS, STATUS_LEGAL, '1,
          "tenth edge after both resets");
  check_reset_values("both resets released together");
  $display("BLY_TB cover access in the first cycle after both resets");

  // REFUSED MIP WRITES KEEP THE WAIT STATE
  // The data written is the word already in the table, so a write taken by mistake changes
  // nothing that later frames use.
  foreach (strobes[i]) begin
    apb_at(cycle + 2, 1, REG_MIP_TABLE + 16'h4, bly_tb_mip_table_word(1), value, slave_error,
           strobes[i]);
    if (!slave_error)
      report_error($sformatf("MIP write with pstrb %04b taken", strobes[i]));
  end
  apb.write(REG_CTRL, CTRL_ENABLE);
  apb_at(cycle + 2, 1, REG_MIP_TABLE + 16'h4, bly_tb_mip_table_word(1), value, slave_error);
  if (!slave_error) report_error("MIP write taken with ENABLE set");
  apb.write(REG_CTRL, 0);
  apb_at(cycle + 2, 1, REG_MIP_TABLE + 16'h4, bly_tb_mip_table_word(1), value, slave_error);
  if (slave_error) report_error("MIP write refused while idle");

  // FILL COUNTERS AGAINST THE SLOT START
  // The fill counters add at K = slot_start + 1. A clear at K - 1 or K leaves the slot's amount,
  // and one at K + 1 leaves zero.
  fill = make_frame("fill-edges", "gradient_256x64_10", 64, 64);
  frame = fill;
  configure(frame);
  launch(frame);
  for (int row = 0; row < 3; row++) begin
    wait_slot(frame, row, slot);
    write_at(slot.slot_start + longint'(row), REG_CNT_PAYLOAD_BYTES, 0, 0,
             "payload counter clear near K");
    read_at(slot.slot_start + 4, REG_CNT_PAYLOAD_BYTES, row < 2 ? model_payload(frame, row) : 0,
            '1, $sformatf("payload counter after a clear at K %0d", row - 1));
  end
  wait_slot(frame, 3, slot);
  write_at(slot.slot_start + 1, REG_CNT_BUDGET_BYTES, 0, 0, "budget counter clear at K");
  read_at(slot.slot_start + 4, REG_CNT_BUDGET_BYTES,
          frame.bpp16 * ctu_count(frame.width) * CTU_SIZE / 8, '1,
          "budget counter after a clear at K");
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));

  // LAST_SLICE AND SLICE_SENT AGAINST THE SLOT START
  // LAST_SLICE changes at slot_start and SLICE_SENT at slot_start + 1, each seen two edges later.
  apb.write(counter_address(EVENT_SLICE_SENT), 0);
  frame = make_frame("slot-edges", "gradient_256x64_10", 64, 64, 8, 16, 0);
  launch(frame);
  wait_slot(frame, 0, slot);
  read_at(slot.slot_start + 1, REG_LAST_SLICE, (3 << 16) | model_payload(fill, 3), '1,
          "LAST_SLICE one edge after slot_start");
  wait_slot(frame, 1, slot);
  read_at(slot.slot_start + 2, REG_LAST_SLICE, (1 << 16) | model_payload(frame, 1), '1,
          "LAST_SLICE two edges after slot_start");
  wait_slot(frame, 2, slot);
  read_at(slot.slot_start + 2, counter_address(EVENT_SLICE_SENT), 2, '1,
          "SLICE_SENT one edge after its K");
  wait_slot(frame, 3, slot);
  read_at(slot.slot_start + 3, counter_address(EVENT_SLICE_SENT), 4, '1,
          "SLICE_SENT two edges after its K");
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));

  // ONE EVENT FROM BOTH STREAMS AT ONE EDGE
  // A luma and a chroma line with no marker end on the same edge x after a frame closed by its
  // last row, so both are extra lines. The first is counted at K = x + 3 and the second at K + 1.
  apb.write(counter_address(EVENT_EXTRA_LINE), 0);
  apb.read(counter_address(EVENT_SLICE_SENT), value);
  sent_before = int'(value);
  for (int index = 0; index < 2; index++) begin
    line = make_frame($sformatf("extra-both-%0d", index), "gradient_256x64_10", 64, 16);
    line.send_sof = 0;
    line.luma_lines = 1;
    line.chroma_delay = 0;
    line.sof_at = cycle + 20;
    x = line.sof_at + 31;
    fork
      run(line);
      read_at(x + 5 + longint'(index), counter_address(EVENT_EXTRA_LINE), index == 0 ? 1 : 4, '1,
              index == 0 ? "EXTRA_LINE two edges after K" : "EXTRA_LINE two edges after K + 1");
    join
    if (line.luma_end[0] != x || line.chroma_end[0] != x)
      report_error($sformatf("stimulus: %s ended at edges %0d and %0d, planned %0d", line.name,
                             line.luma_end[0], line.chroma_end[0], x));
    repeat (8) @(negedge clk);
  end
  expect_counter(EVENT_EXTRA_LINE, 4);
  expect_counter(EVENT_NO_SOF_LINE, 0);
  expect_counter(EVENT_SLICE_SENT, sent_before);
  expect_flagged(1 << EVENT_EXTRA_LINE, 1 << EVENT_NO_SOF_LINE);
  print_counters("at the end");
endtask

// RESETS IN MID-TRAFFIC
// preset_n alone with a slice on the bus and an access held through it, then rst_n alone with a
// slice on the bus and an access completing on every second edge of the reset.
task automatic test_reset_traffic();
  bly_tb_frame frame = make_frame("register-reset-in-slot", "gradient_256x64_10", 256, 48, 10);
  logic [31:0] value;
  logic [31:0] sent;
  logic [31:0] done;
  logic [31:0] number;
  bit slave_error;
  longint unsigned fall;
  int unsigned markers;

  // REGISTER RESET
  // The slice on the bus and the rest of the frame go on with the latched configuration, and
  // the counters count only what follows the release.
  configure(frame);
  apb.write(REG_IRQ_ENABLE, EVENT_FIELDS);
  launch(frame);
  while (serializer.open_slice == null) @(negedge clk);
  repeat (20) @(negedge clk);
  markers = serializer.slice_count;
  if (stages_busy()) apb_resets_mid_slot++;
  fall = cycle;
  preset_n = 0;
  fork
    begin
      at_cycle(fall + 6);
      preset_n = 1;
    end
    begin
      at_cycle(fall + 3);
      apb.access(0, REG_IRQ_ENABLE, 0, 0, value, slave_error);
      if (apb.completed_at != fall + 5 + FIRST_TRANSFER_EDGE || slave_error || value != 0)
        report_error($sformatf(
                     "read held by the register reset in mid-slot completed at edge %0d (pslverr %0b, data 0x%08h), expected edge %0d with 0",
                     apb.completed_at,
                     slave_error,
                     value,
                     fall + 5 + FIRST_TRANSFER_EDGE
                     ));
    end
  join
  enabled = 0;
  number_before_reset = next_frame_number;
  next_frame_number = 0;
  if (serializer.open_slice == null || serializer.slice_count != markers)
    report_error("the slice on the bus did not go on through the register reset");
  if (irq !== 1'b0) report_error("irq high after the register reset");
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  expect_counter(EVENT_SLICE_SENT, int'(serializer.slice_count - markers));
  expect_counter(EVENT_FRAME_DONE, 1);
  expect_counter(EVENT_SLICE_CUT, 0);
  expect_counter(EVENT_SLICE_DROP, 0);
  expect_counter(EVENT_LAST_BEAT_STALL, 0);
  apb.check(REG_FRAME_NUMBER, 0);
  apb.check(REG_CTRL, 0);
  apb.check(REG_IRQ_ENABLE, 0);
  apb.check(REG_IRQ_STATUS, 1 << EVENT_SLICE_SENT | 1 << EVENT_FRAME_DONE,
            EVENT_FIELDS & ~(32'(1) << EVENT_FALLBACK | 32'(1) << EVENT_ROW_LATE));
  if (irq !== 1'b0) report_error("irq high with IRQ_ENABLE at its reset value");
  $display("BLY_TB cover register reset with a slice on the bus");

  // CORE RESET
  // Accesses complete on every second edge of the reset with no wait state. The slice on the
  // bus is abandoned without a closing beat, nothing of it is counted, and the registers and
  // counters keep their values.
  frame = make_frame("core-reset-in-slot", "gradient_256x64_10", 256, 48, 10, 16, 0);
  configure(frame);
  apb.write(REG_IRQ_ENABLE, 1 << EVENT_SLICE_SENT);
  launch(frame);
  while (serializer.open_slice == null) @(negedge clk);
  repeat (20) @(negedge clk);
  apb.read(counter_address(EVENT_SLICE_SENT), sent);
  apb.read(counter_address(EVENT_FRAME_DONE), done);
  apb.read(REG_FRAME_NUMBER, number);
  if (serializer.open_slice == null) report_error("stimulus: no slice on the bus at the core reset");
  if (stages_busy()) core_resets_mid_slot++;
  isp.abort = 1;
  at_cycle(cycle + 1);
  fall = cycle;
  rst_n = 0;
  fork
    begin
      at_cycle(fall + 6);
      rst_n = 1;
    end
    for (int step = 0; step < 8; step++) begin
      if (step % 2 == 0)
        read_at(fall + 1 + 2 * step, REG_CFG_SIZE, frame.cfg_size(), '1, "read through rst_n");
      else
        write_at(fall + 1 + 2 * step, REG_CFG_RATE, frame.cfg_rate(), 0, "write through rst_n");
    end
    repeat (18) begin
      @(negedge clk);
      if (irq !== 1'b1) report_error($sformatf("irq fell in cycle %0d of the core reset", cycle));
    end
  join
  core_restart(fall + longint'(RESET_EDGES));
  open_frame = null;
  wait_sent(frame);
  repeat (64) @(negedge clk);
  expect_counter(EVENT_SLICE_SENT, int'(sent));
  expect_counter(EVENT_FRAME_DONE, int'(done));
  expect_counter(EVENT_SLICE_CUT, 0);
  expect_counter(EVENT_SLICE_DROP, 0);
  expect_counter(EVENT_LAST_BEAT_STALL, 0);
  apb.check(REG_FRAME_NUMBER, number);
  apb.check(REG_STATUS, STATUS_LEGAL, '1);

  frame = make_frame("after-core-reset", "gradient_256x64_10", 256, 48, 10, 32, 8);
  run_and_drain(frame);
  if (serializer.resyncs != 1)
    report_error($sformatf("%0d open slices discarded, expected 1", serializer.resyncs));
  expect_counter(EVENT_FRAME_DONE, int'(done) + 1);
  apb.check(REG_FRAME_NUMBER, number + 1);
  print_counters("at the end");
endtask

// CHROMA BEHIND LUMA
// Chroma line 15 is 3,000 beats too long, so row 1 is not ready when the first beat of luma line
// 48 reaches the half that row 1 holds. That beat overruns and closes the frame with row 0 coded.
// The long chroma line ends after the overrun, so it counts as a line with no frame.
task automatic test_overrun_chroma();
  bly_tb_frame frame = make_frame("chroma-behind", "texture_256x64_10", 64, 64, 10);
  longint unsigned overrun_edge;
  int no_frame_lines;
  frame.chroma_short_line = 15;
  frame.chroma_short_beats = frame.width / 2 + 3000;
  configure(frame);
  apb.write(REG_IRQ_ENABLE, 1 << EVENT_OVERRUN);
  frame.sof_at = cycle + 40;
  overrun_edge = frame.sof_at + frame.line_start(48);
  launch(frame);
  fork
    begin
      read_at(overrun_edge + 3, counter_address(EVENT_OVERRUN), 0, '1, "OVERRUN before its K");
      read_at(overrun_edge + 5, counter_address(EVENT_OVERRUN), 1, '1, "OVERRUN two edges after K");
    end
    begin
      at_cycle(overrun_edge + 1);
      close_frame(frame, overrun_edge);
      open_frame = null;
    end
  join
  wait_sent(frame);
  if (frame.chroma_end[15] <= overrun_edge || frame.luma_end[47] >= overrun_edge)
    report_error($sformatf(
                 "stimulus: chroma line 15 ended at edge %0d and luma line 47 at %0d, overrun planned at %0d",
                 frame.chroma_end[15],
                 frame.luma_end[47],
                 overrun_edge
                 ));
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  if (frame.rows_expected != 1)
    report_error($sformatf("%0d rows ready before the overrun, expected 1", frame.rows_expected));
  no_frame_lines = lines_after(frame, overrun_edge);
  expect_counter(EVENT_OVERRUN, 1);
  expect_counter(EVENT_FRAME_SHORT, 1);
  expect_counter(EVENT_LINE_LONG, 0);
  expect_counter(EVENT_NO_SOF_LINE, no_frame_lines);
  expect_counter(EVENT_SLICE_SENT, 1);
  expect_counter(EVENT_FRAME_DONE, 1);
  expect_counter(EVENT_ROW_LATE, rows_late);
  if (irq !== 1'b1) report_error("irq low after the chroma overrun");
  print_counters("after the chroma overrun");

  frame = make_frame("resync", "texture_256x64_10", 64, 64, 10, 16, 0);
  run_and_drain(frame);
  expect_counter(EVENT_OVERRUN, 1);
  expect_counter(EVENT_SLICE_SENT, 5);
  expect_counter(EVENT_FRAME_DONE, 2);
  if (slices_checked != 5) report_error($sformatf("%0d slices checked, expected 5", slices_checked));
endtask

// TEST SELECTION
initial begin
  wait (test_started);
  if (test_name == "overrun_chroma") begin
    test_overrun_chroma();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "tuser_midline") begin
    test_tuser_midline();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "registers_gaps") begin
    test_registers_gaps();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "reset_traffic") begin
    test_reset_traffic();
    finish_test();
  end
end
