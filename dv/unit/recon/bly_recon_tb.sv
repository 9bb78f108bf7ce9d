module bly_recon_tb;
  import bly_pkg::*;
  import bly_recon_pkg::BLOCK4_CYCLES;

  localparam int ABOVE_SAMPLES = 3 * CTU_SIZE + 6 * CTU_CHROMA_SIZE;
  localparam int RECON_SAMPLES = CTU_LUMA_SAMPLES + 2 * CTU_CHROMA_SAMPLES;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  // DUT
  logic                                      clk = 1'b0;
  logic                                      rst_n;
  bly_slot_t                                 slot;
  bly_frame_ctx_t   [                   1:0] frame_ctx;
  bly_ctu_samples_t                          entry;
  bly_above_t                                above;
  bly_decision_t                             decision;
  logic                                      commit_valid;
  bly_commit_t                               commit;
  logic                                      level_valid;
  bly_level_row_t                            level_row;
  logic                                      tu_valid;
  bly_tu_desc_t                              tu;
  logic                                      fallback_valid;
  bly_fallback_t                             fallback;
  logic                                      bottom_valid;
  logic             [         CTU_COL_W-1:0] bottom_col;
  bly_bottom_t                               bottom;
  logic                                      obs_valid;
  bly_token_t                                obs_token;
  logic                                      obs_fallback;
  bly_sample_t      [  CTU_LUMA_SAMPLES-1:0] obs_luma;
  bly_sample_t      [CTU_CHROMA_SAMPLES-1:0] obs_cb;
  bly_sample_t      [CTU_CHROMA_SAMPLES-1:0] obs_cr;

  always #1 clk = !clk;

  bly_recon_stage dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .seq_recon_slot         (slot),
      .ctrl_all_frame_ctx     (frame_ctx),
      .ctubuf_recon_entry     (entry),
      .nbr_recon_above        (above),
      .decide_recon_decision  (decision),
      .ec_recon_commit_valid  (commit_valid),
      .ec_recon_commit        (commit),
      .recon_ec_level_valid   (level_valid),
      .recon_ec_level_row     (level_row),
      .recon_ec_tu_valid      (tu_valid),
      .recon_ec_tu            (tu),
      .recon_ec_fallback_valid(fallback_valid),
      .recon_ec_fallback      (fallback),
      .recon_nbr_bottom_valid (bottom_valid),
      .recon_nbr_bottom_col   (bottom_col),
      .recon_nbr_bottom       (bottom),
      .recon_obs_valid        (obs_valid),
      .recon_obs_token        (obs_token),
      .recon_obs_fallback     (obs_fallback),
      .recon_obs_luma         (obs_luma),
      .recon_obs_cb           (obs_cb),
      .recon_obs_cr           (obs_cr)
  );

  // VECTORS
  int             file;
  int             passed = 0;
  int             failed = 0;
  int             errors;
  int             cycle = 0;
  int unsigned    header          [                16];
  int unsigned    luma            [  CTU_LUMA_SAMPLES];
  int unsigned    cb              [CTU_CHROMA_SAMPLES];
  int unsigned    cr              [CTU_CHROMA_SAMPLES];
  int unsigned    above_samples   [     ABOVE_SAMPLES];
  int unsigned    offsets         [  FALLBACK_OFFSETS];
  int unsigned    recon           [     RECON_SAMPLES];
  bly_level_row_t expected_rows   [int];
  bly_tu_desc_t   expected_tus    [                 $];
  int             rows_seen;
  bly_token_t     token;
  logic           chroma_420;
  logic           commit_fallback;

  function automatic int unsigned read_value();
    int unsigned value;
    if ($fscanf(file, "%h", value) != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  function automatic int row_key(bly_comp_e comp, logic [3:0] y, logic [3:0] x0);
    return int'(comp) * 256 + int'(y) * 16 + int'(x0);
  endfunction

  task automatic read_ctu();
    int count;
    foreach (header[i]) header[i] = read_value();
    foreach (luma[i]) luma[i] = read_value();
    foreach (cb[i]) cb[i] = read_value();
    foreach (cr[i]) cr[i] = read_value();
    foreach (above_samples[i]) above_samples[i] = read_value();
    expected_rows.delete();
    count = int'(read_value());
    for (int n = 0; n < count; n++) begin
      bly_level_row_t row;
      row              = '0;
      row.comp         = bly_comp_e'(read_value());
      row.y            = 4'(read_value());
      row.x0           = 4'(read_value());
      row.log2_size_m2 = 2'(read_value());
      for (int u = 0; u < CTU_SIZE; u++) row.level[u] = LEVEL_W'(read_value());
      expected_rows[row_key(row.comp, row.y, row.x0)] = row;
    end
    expected_tus.delete();
    count = int'(read_value());
    for (int n = 0; n < count; n++) begin
      bly_tu_desc_t notice;
      notice.comp         = bly_comp_e'(read_value());
      notice.x0           = 4'(read_value());
      notice.y0           = 4'(read_value());
      notice.log2_size_m2 = 2'(read_value());
      notice.mts          = 3'(read_value());
      expected_tus.push_back(notice);
    end
    foreach (offsets[i]) offsets[i] = read_value();
    foreach (recon[i]) recon[i] = read_value();
  endtask

  // STIMULUS OF ONE CTU
  task automatic load_inputs();
    token                           = '0;
    token.ctx                       = header[1][0];
    token.row                       = CTU_ROW_W'(header[2]);
    token.col                       = CTU_COL_W'(header[3]);
    token.qp                        = QP_W'(header[4]);
    token.ctu_buf                   = 2'(header[3]);
    token.first_col                 = header[5][0];
    token.last_col                  = header[6][0];
    token.above_available           = header[7][0];
    token.left_available            = header[8][0];
    chroma_420                      = header[10][0];
    commit_fallback                 = header[14][0];
    frame_ctx[token.ctx].depth      = bly_depth_e'(header[9]);
    frame_ctx[token.ctx].chroma_420 = chroma_420;
    decision                        = '0;
    decision.split16                = header[11][0];
    decision.split8                 = 4'(header[12]);
    for (int b = 0; b < CTU_SIZE; b++) decision.luma_mode[b].index = MODE_DC;
    decision.chroma_mode = bly_chroma_mode_e'(header[13]);
    decision.qp          = token.qp;
    for (int i = 0; i < CTU_LUMA_SAMPLES; i++) entry.luma[i] = SAMPLE_W'(luma[i]);
    for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) begin
      entry.cb[i] = SAMPLE_W'(cb[i]);
      entry.cr[i] = SAMPLE_W'(cr[i]);
    end
  endtask

  task automatic drive_above(logic real_data);
    for (int i = 0; i < 3 * CTU_SIZE; i++) begin
      above.luma[i] = real_data ? SAMPLE_W'(above_samples[i]) : SAMPLE_W'($urandom);
    end
    for (int i = 0; i < 3 * CTU_CHROMA_SIZE; i++) begin
      above.cb[i] = real_data ? SAMPLE_W'(above_samples[3*CTU_SIZE+i]) : SAMPLE_W'($urandom);
      above.cr[i] = real_data ? SAMPLE_W'(above_samples[3*CTU_SIZE+3*CTU_CHROMA_SIZE+i])
                              : SAMPLE_W'($urandom);
    end
  endtask

  // CHECKS OF ONE CTU
  task automatic fail(string message);
    errors++;
    if (errors <= 8) $display("row %0d col %0d: %s", token.row, token.col, message);
  endtask

  task automatic check_outputs(int count);
    if (level_valid) begin
      int key;
      key = row_key(level_row.comp, level_row.y, level_row.x0);
      if (!expected_rows.exists(key)) begin
        fail($sformatf(
             "unexpected level row comp %0d y %0d x0 %0d", level_row.comp, level_row.y, level_row.x0
             ));
      end else begin
        if (level_row != expected_rows[key]) begin
          fail($sformatf(
               "level row comp %0d y %0d x0 %0d is %h, expected %h",
               level_row.comp,
               level_row.y,
               level_row.x0,
               level_row.level,
               expected_rows[key].level
               ));
        end
        expected_rows.delete(key);
        rows_seen++;
      end
    end
    if (tu_valid) begin
      if (expected_tus.size() == 0) fail("unexpected TU notice");
      else begin
        if (tu != expected_tus[0]) begin
          fail($sformatf("TU notice %p, expected %p", tu, expected_tus[0]));
        end
        void'(expected_tus.pop_front());
      end
    end
    if (fallback_valid) begin
      if (count != 32) fail($sformatf("fallback record at count %0d", count));
      for (int i = 0; i < FALLBACK_OFFSETS; i++) begin
        if (fallback.offset[i] != FALLBACK_OFFSET_W'(offsets[i])) begin
          fail($sformatf(
               "fallback offset %0d is %0d, expected %0d",
               i,
               $signed(
                   fallback.offset[i]
               ),
               $signed(
                   FALLBACK_OFFSET_W'(offsets[i])
               )
               ));
        end
      end
    end
    if (bottom_valid) begin
      if (bottom_col != token.col) fail("bottom row column");
      for (int x = 0; x < CTU_SIZE; x++) begin
        if (bottom.luma[x] != SAMPLE_W'(recon[(CTU_SIZE-1)*CTU_SIZE+x])) fail("bottom luma");
      end
      for (int x = 0; x < CTU_CHROMA_SIZE && chroma_420; x++) begin
        if (bottom.cb[x] != SAMPLE_W'(recon[CTU_LUMA_SAMPLES+(CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x]))
          fail("bottom cb");
        if (bottom.cr[x] != SAMPLE_W'(recon[CTU_LUMA_SAMPLES+CTU_CHROMA_SAMPLES+
                                            (CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x]))
          fail("bottom cr");
      end
    end
    if (obs_valid) begin
      if (count != COMMIT_COUNT + 1) fail($sformatf("observation at count %0d", count));
      if (obs_token != token) fail("observation token");
      if (obs_fallback != commit_fallback) fail("observation fallback flag");
      for (int i = 0; i < CTU_LUMA_SAMPLES; i++) begin
        if (obs_luma[i] != SAMPLE_W'(recon[i])) begin
          fail(
              $sformatf(
              "luma %0d,%0d is %0d, expected %0d", i % CTU_SIZE, i / CTU_SIZE, obs_luma[i], recon[i]
              ));
        end
      end
      if (chroma_420) begin
        for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) begin
          if (obs_cb[i] != SAMPLE_W'(recon[CTU_LUMA_SAMPLES+i])) begin
            fail($sformatf(
                 "cb %0d,%0d is %0d, expected %0d",
                 i % CTU_CHROMA_SIZE,
                 i / CTU_CHROMA_SIZE,
                 obs_cb[i],
                 recon[CTU_LUMA_SAMPLES+i]
                 ));
          end
          if (obs_cr[i] != SAMPLE_W'(recon[CTU_LUMA_SAMPLES+CTU_CHROMA_SAMPLES+i])) begin
            fail($sformatf(
                 "cr %0d,%0d is %0d, expected %0d",
                 i % CTU_CHROMA_SIZE,
                 i / CTU_CHROMA_SIZE,
                 obs_cr[i],
                 recon[CTU_LUMA_SAMPLES+CTU_CHROMA_SAMPLES+i]
                 ));
          end
        end
      end
    end
  endtask

  task automatic idle_slots(int slots);
    for (int n = 0; n < slots * SLOT_CYCLES; n++) begin
      @(negedge clk);
      slot         = '0;
      commit_valid = 1'b0;
      if (level_valid || tu_valid || fallback_valid || bottom_valid || obs_valid) begin
        $display("output outside a slot at cycle %0d", cycle);
        failed++;
      end
    end
  endtask

  // A core reset in mid-slot abandons the CTU. The next slot starts in the first cycle after the
  // reset ends, and nothing of the abandoned CTU may come out.
  task automatic reset_in_slot();
    slot         = '0;
    commit_valid = 1'b0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    passed++;
  endtask

  task automatic run_ctu();
    errors    = 0;
    rows_seen = 0;
    load_inputs();
    for (int count = 0; count < SLOT_CYCLES; count++) begin
      @(negedge clk);
      if (header[15] != 0 && count == int'(header[15])) begin
        reset_in_slot();
        return;
      end
      check_outputs(count);
      slot.start      = (count == 0);
      slot.busy       = 1'b1;
      slot.count      = SLOT_COUNT_W'(count);
      slot.token      = token;
      commit_valid    = (count == COMMIT_COUNT);
      commit          = '0;
      commit.fallback = commit_fallback;
      drive_above(count >= NBR_READY_COUNT);
    end
    if (expected_rows.size() != 0) fail($sformatf("%0d level rows missing", expected_rows.size()));
    if (expected_tus.size() != 0) fail($sformatf("%0d TU notices missing", expected_tus.size()));
    if (errors == 0) passed++;
    else failed++;
  endtask

  // 4X4 LOOP CYCLES
  // Measured from the issue of a 4x4 block to the write of its reconstruction, both cycles
  // counted. Issues queue up, so a block that overruns its window is still measured in full.
  int loop_issues[$];
  int loop_blocks = 0;
  int loop_cycles_max = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      loop_issues.delete();
    end else begin
      if (dut.u_luma.luma_check_loop_issue) loop_issues.push_back(cycle);
      if (dut.u_luma.luma_check_loop_done && loop_issues.size() != 0) begin
        int cycles;
        cycles = cycle - loop_issues.pop_front() + 1;
        loop_blocks++;
        if (cycles > loop_cycles_max) loop_cycles_max = cycles;
      end
    end
  end

  // SEQUENCE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  initial begin
    string path;
    int    ctus;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors=FILE");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    ctus         = int'(read_value());
    slot         = '0;
    frame_ctx    = '0;
    commit_valid = 1'b0;
    commit       = '0;
    entry        = '0;
    above        = '0;
    decision     = '0;
    rst_n        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    for (int n = 0; n < ctus; n++) begin
      read_ctu();
      idle_slots(int'(header[0]));
      run_ctu();
    end
    idle_slots(1);
    $display("4x4 loop: %0d blocks, at most %0d cycles from issue to reconstruction, window %0d",
             loop_blocks, loop_cycles_max, BLOCK4_CYCLES);
    if (loop_cycles_max > BLOCK4_CYCLES || loop_issues.size() != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "reconstruct unit test failed");
    $finish;
  end

endmodule
