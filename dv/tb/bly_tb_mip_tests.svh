// MIP TABLE CHECKS
// The testbench keeps its own image of the table as written and compares every copy with it.
localparam int MIP_ROW_BYTES_TB = bly_xform_pkg::MIP_ROW_BYTES;

logic [7:0] mip_written[4*MIP_TABLE_WORDS_TB];

function automatic void note_mip_word(int word, logic [31:0] data);
  for (int lane = 0; lane < 4; lane++) mip_written[4*word+lane] = data[8*lane+:8];
endfunction

function automatic void note_mip_table();
  for (int word = 0; word < MIP_TABLE_WORDS_TB; word++)
    note_mip_word(word, bly_tb_mip_table_word(word));
endfunction

task automatic check_mip_copies(string when);
  int mismatches[3] = '{0, 0, 0};
  foreach (mip_written[index]) begin
    int row = index / MIP_ROW_BYTES_TB;
    int lane = index % MIP_ROW_BYTES_TB;
    if (search_mip_monitor.rows[row][8*lane+:8] !== mip_written[index]) mismatches[0]++;
    if (decide_mip_monitor.rows[row][8*lane+:8] !== mip_written[index]) mismatches[1]++;
    if (recon_mip_monitor.rows[row][8*lane+:8] !== mip_written[index]) mismatches[2]++;
  end
  if (mismatches[0] + mismatches[1] + mismatches[2] != 0)
    report_error($sformatf(
                 "MIP table copies %s: %0d, %0d and %0d bytes of search, decide and reconstruct differ from the table written",
                 when,
                 mismatches[0],
                 mismatches[1],
                 mismatches[2]
                 ));
  else $display("BLY_TB MIP table copies %s: all three hold the table written", when);
endtask

// words written with every bit inverted when asked, so a new load differs from the last one
task automatic load_mip_words(int first, int last, bit invert);
  for (int word = first; word <= last; word++) begin
    logic [31:0] data = bly_tb_mip_table_word(word);
    if (invert) data = ~data;
    apb.write(REG_MIP_TABLE + 16'(4 * word), data);
    note_mip_word(word, data);
  end
endtask

// Writes refused while the encoder is enabled, while a frame is still in flight after ENABLE is
// cleared, and while the core is in reset. The copies keep the table and the frames are coded.
task automatic test_mip_refused();
  bly_tb_frame frame = make_frame("mip-enabled", "texture_256x64_10", 128, 32, 10);
  longint unsigned reset_cycle;
  logic [31:0] value;
  note_mip_table();
  check_mip_copies("after the load");

  frame.mip_en = 1;
  configure(frame);
  launch(frame);
  repeat (frame.line_period * 4) @(negedge clk);
  apb.write(REG_MIP_TABLE, 32'h5A5A_5A5A, 1);
  apb.write(REG_MIP_TABLE + 16'h100C, 32'h5A5A_5A5A, 1);
  apb.check(REG_STATUS, 32'h1, 32'h1);
  apb.write(REG_CTRL, 0);
  enabled = 0;
  repeat (frame.line_period * 4) @(negedge clk);
  apb.read(REG_STATUS, value);
  if (value[0] !== 1'b1) report_error("STATUS.BUSY low while the frame is in flight");
  apb.write(REG_MIP_TABLE + 16'h0804, 32'hA5A5_A5A5, 1);
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  apb.check(REG_STATUS, 32'h0, 32'h1);
  check_mip_copies("after writes refused while enabled and busy");

  reset_cycle = cycle;
  rst_n = 0;
  repeat (8) @(negedge clk);
  apb.write(REG_MIP_TABLE + 16'h13FC, 32'h0F0F_0F0F, 1);
  rst_n = 1;
  core_restart(reset_cycle + RESET_EDGES);
  repeat (8) @(negedge clk);
  check_mip_copies("after a write refused in core reset");

  // The same words are accepted once the encoder is idle and out of reset.
  load_mip_words(0, MIP_TABLE_WORDS_TB - 1, 1);
  check_mip_copies("after a complete load while idle");
  load_mip_words(0, MIP_TABLE_WORDS_TB - 1, 0);
  check_mip_copies("after reloading");

  frame = make_frame("mip-after", "texture_256x64_10", 128, 32, 10, 16, 0);
  frame.mip_en = 1;
  configure(frame);
  run_and_drain(frame);
endtask

// A table write whose access completes on the edge of a start of frame. With ENABLE set the
// write is refused and the frame is coded. With ENABLE clear the start of frame is not taken and
// the write is accepted.
task automatic test_mip_sof();
  int met_enabled = 0;
  int met_disabled = 0;
  note_mip_table();
  for (int delta = -2; delta <= 2; delta++) begin
    bly_tb_frame frame = make_frame($sformatf("sof-enabled-%0d", delta + 2), "gradient_256x64_10",
                                    96, 32);
    int word = 37 * (delta + 3);
    frame.mip_en = 1;
    configure(frame);
    frame.sof_at = cycle + 40;
    fork
      launch(frame);
      write_at(frame.sof_at + longint'(delta), REG_MIP_TABLE + 16'(4 * word), 32'hC3C3_C3C3,
               1, "MIP write against a start of frame while enabled");
    join
    if (apb.completed_at == frame.sof_cycle) met_enabled++;
    wait_sent(frame);
    drain(4 * offset_min(96) + 4 * row_period(96));
  end
  check_mip_copies("after writes against a start of frame while enabled");

  apb.write(REG_CTRL, 0);
  enabled = 0;
  for (int delta = -2; delta <= 2; delta++) begin
    bly_tb_frame frame = make_frame($sformatf("sof-disabled-%0d", delta + 2), "gradient_256x64_10",
                                    96, 32);
    int word = 41 * (delta + 3);
    frame.grant_expected = 0;
    frame.sof_at = cycle + 40;
    fork
      launch(frame);
      write_at(frame.sof_at + longint'(delta), REG_MIP_TABLE + 16'(4 * word),
               ~bly_tb_mip_table_word(word), 0, "MIP write against a start of frame while disabled");
    join
    note_mip_word(word, ~bly_tb_mip_table_word(word));
    if (apb.completed_at == frame.sof_cycle) met_disabled++;
    wait_sent(frame);
    repeat (64) @(negedge clk);
  end
  if (met_enabled == 0 || met_disabled == 0)
    report_error($sformatf("no MIP write completed on a start of frame edge (%0d enabled, %0d disabled)",
                           met_enabled, met_disabled));
  check_mip_copies("after writes against a start of frame while disabled");
  load_mip_words(0, MIP_TABLE_WORDS_TB - 1, 0);
  check_mip_copies("after reloading");

  begin
    bly_tb_frame frame = make_frame("sof-after", "gradient_256x64_10", 96, 32, 8, 8, 8);
    frame.mip_en = 1;
    configure(frame);
    run_and_drain(frame);
  end
endtask

// A register reset in the middle of a table load. Writes completed before it are kept, the
// access held across it completes after release without an error, and the load then finishes.
task automatic test_mip_preset();
  bly_tb_frame frame;
  note_mip_table();
  for (int round = 0; round < 3; round++) begin
    int cut = $urandom_range(MIP_TABLE_WORDS_TB - 100, 100);
    load_mip_words(0, cut, 1);
    fork
      pulse_apb_reset($urandom_range(12, 4));
      begin
        repeat ($urandom_range(2, 0)) @(negedge clk);
        load_mip_words(cut + 1, cut + 8, 1);
      end
    join
    load_mip_words(cut + 9, MIP_TABLE_WORDS_TB - 1, 1);
    check_mip_copies($sformatf("after a register reset at word %0d", cut));
    load_mip_words(0, MIP_TABLE_WORDS_TB - 1, 0);
    check_mip_copies("after reloading");
  end

  frame = make_frame("mip-after-preset", "texture_256x64_10", 128, 32, 10);
  frame.mip_en = 1;
  configure(frame);
  run_and_drain(frame);
endtask

initial begin
  wait (test_started);
  if (test_name == "mip_refused") begin
    test_mip_refused();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mip_sof") begin
    test_mip_sof();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mip_preset") begin
    test_mip_preset();
    finish_test();
  end
end
