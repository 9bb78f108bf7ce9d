module bly_recon_tb;
  import bly_pkg::*;
  import bly_recon_pkg::BLOCK4_CYCLES;

  localparam int ABOVE_SAMPLES = 3 * CTU_SIZE + 6 * CTU_CHROMA_SIZE;
  localparam int RECON_SAMPLES = CTU_LUMA_SAMPLES + 2 * CTU_CHROMA_SAMPLES;
  localparam int REF_RUN = 2 * CTU_SIZE;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MIP_TABLE_WORDS = MIP_TABLE_BYTES / 4;
  localparam int MODE_FIELDS = 2 + 2 * CTU_SIZE;  // tool switches, luma modes, MTS pairs

  // DUT
  logic                                    clk = 1'b0;
  logic                                    rst_n;
  bly_slot_t                               slot;
  bly_slot_t                               decide_slot;
  bly_ctx_states_t                         ctx_states;
  bly_frame_ctx_t [                   1:0] frame_ctx;
  logic                                    row_valid;
  bly_ctu_row_t                            row;
  bly_above_t                              above;
  bly_decision_t                           decision;
  logic                                    commit_valid;
  bly_commit_t                             commit;
  logic                                    level_valid;
  bly_level_row_t                          level_row;
  logic                                    tu_valid;
  bly_tu_desc_t                            tu;
  logic                                    fallback_valid;
  bly_fallback_t                           fallback;
  logic                                    bottom_valid;
  logic           [         CTU_COL_W-1:0] bottom_col;
  bly_bottom_t                             bottom;
  logic                                    obs_valid;
  bly_token_t                              obs_token;
  logic                                    obs_fallback;
  bly_sample_t    [  CTU_LUMA_SAMPLES-1:0] obs_luma;
  bly_sample_t    [CTU_CHROMA_SAMPLES-1:0] obs_cb;
  bly_sample_t    [CTU_CHROMA_SAMPLES-1:0] obs_cr;
  logic                                    mip_prepare;
  logic                                    mip_write;
  logic           [        MIP_ADDR_W-1:0] mip_word;
  logic           [                  31:0] mip_data;

  always #1 clk = !clk;

  bly_recon_stage dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rst_warn               (1'b0),
      .ctrl_mip_wr_prepare    (mip_prepare),
      .ctrl_mip_wr_valid      (mip_write),
      .ctrl_mip_wr_addr       (mip_word),
      .ctrl_mip_wr_data       (mip_data),
      .seq_recon_slot         (slot),
      .seq_decide_slot        (decide_slot),
      .ec_recon_ctx_states    (ctx_states),
      .ctrl_all_frame_ctx     (frame_ctx),
      .fetch_recon_row_valid  (row_valid),
      .fetch_recon_row        (row),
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
      .recon_nbr_bottom       (bottom)
  );

  // The committed CTU is rebuilt by the same monitor as in the top-level testbench.
  bly_tb_recon_monitor recon_monitor (
      .clk           (clk),
      .rst_n         (rst_n),
      .slot          (slot),
      .commit        (commit),
      .luma_valid    (dut.u_luma.rebuilt_valid),
      .luma_tu       (dut.u_luma.rebuilt_tu),
      .luma_beat     (dut.u_luma.rebuilt_beat),
      .luma_samples  (dut.u_luma.rebuilt_samples),
      .chroma_valid  (dut.u_chroma.rebuilt_valid),
      .chroma_tu     (dut.u_chroma.rebuilt_tu),
      .chroma_beat   (dut.u_chroma.rebuilt_beat),
      .chroma_samples(dut.u_chroma.rebuilt_samples),
      .flat          (dut.fallback_top_flat),
      .obs_valid     (obs_valid),
      .obs_token     (obs_token),
      .obs_fallback  (obs_fallback),
      .obs_luma      (obs_luma),
      .obs_cb        (obs_cb),
      .obs_cr        (obs_cr)
  );

  // VECTORS
  // Raw references of one luma TU as the reference gathers them, with one flag per sample.
  class tu_refs;
    int unsigned x0;
    int unsigned y0;
    int unsigned log2_size_m2;
    int unsigned corner_ok;
    int unsigned corner;
    int unsigned above[REF_RUN];
    int unsigned above_ok[REF_RUN];
    int unsigned left[REF_RUN];
    int unsigned left_ok[REF_RUN];
  endclass

  class ctu_vectors;
    int unsigned    header             [                18];
    int unsigned    modes              [       MODE_FIELDS];
    int unsigned    snapshot           [      NUM_CONTEXTS];
    int unsigned    luma               [  CTU_LUMA_SAMPLES];
    int unsigned    cb                 [CTU_CHROMA_SAMPLES];
    int unsigned    cr                 [CTU_CHROMA_SAMPLES];
    int unsigned    above_samples      [     ABOVE_SAMPLES];
    bly_level_row_t expected_rows[int];
    bly_tu_desc_t   expected_tus       [                 $];
    int unsigned    offsets            [  FALLBACK_OFFSETS];
    int unsigned    recon              [     RECON_SAMPLES];
    tu_refs         refs               [                 $];
  endclass

  int         file;
  logic       modes_format;
  int unsigned mip_table[MIP_TABLE_WORDS];
  int         passed = 0;
  int         failed = 0;
  int         errors;
  int         cycle = 0;
  ctu_vectors vectors                   [$];
  ctu_vectors current;
  int         rows_seen;
  int         refs_checked = 0;
  int         inner_corners_checked = 0;
  bly_token_t token;
  logic       chroma_420;
  logic       commit_fallback;

  function automatic int unsigned read_value();
    int unsigned value;
    if ($fscanf(file, "%h", value) != 1) $fatal(1, "vector file ends early");
    return value;
  endfunction

  function automatic int row_key(bly_comp_e comp, logic [3:0] y, logic [3:0] x0);
    return int'(comp) * 256 + int'(y) * 16 + int'(x0);
  endfunction

  function automatic ctu_vectors read_ctu();
    ctu_vectors ctu;
    int count;
    ctu = new();
    foreach (ctu.header[i]) ctu.header[i] = read_value();
    foreach (ctu.modes[i]) ctu.modes[i] = modes_format ? read_value() : 0;
    foreach (ctu.snapshot[i]) ctu.snapshot[i] = read_value();
    foreach (ctu.luma[i]) ctu.luma[i] = read_value();
    foreach (ctu.cb[i]) ctu.cb[i] = read_value();
    foreach (ctu.cr[i]) ctu.cr[i] = read_value();
    foreach (ctu.above_samples[i]) ctu.above_samples[i] = read_value();
    count = int'(read_value());
    for (int n = 0; n < count; n++) begin
      bly_level_row_t level;
      level              = '0;
      level.comp         = bly_comp_e'(read_value());
      level.y            = 4'(read_value());
      level.x0           = 4'(read_value());
      level.log2_size_m2 = 2'(read_value());
      for (int u = 0; u < CTU_SIZE; u++) level.level[u] = LEVEL_W'(read_value());
      ctu.expected_rows[row_key(level.comp, level.y, level.x0)] = level;
    end
    count = int'(read_value());
    for (int n = 0; n < count; n++) begin
      bly_tu_desc_t notice;
      notice.comp         = bly_comp_e'(read_value());
      notice.x0           = 4'(read_value());
      notice.y0           = 4'(read_value());
      notice.log2_size_m2 = 2'(read_value());
      notice.mts          = 3'(read_value());
      ctu.expected_tus.push_back(notice);
    end
    foreach (ctu.offsets[i]) ctu.offsets[i] = read_value();
    foreach (ctu.recon[i]) ctu.recon[i] = read_value();
    count = int'(read_value());
    for (int n = 0; n < count; n++) begin
      tu_refs refs;
      refs              = new();
      refs.x0           = read_value();
      refs.y0           = read_value();
      refs.log2_size_m2 = read_value();
      refs.corner_ok    = read_value();
      refs.corner       = read_value();
      foreach (refs.above[i]) refs.above[i] = read_value();
      foreach (refs.above_ok[i]) refs.above_ok[i] = read_value();
      foreach (refs.left[i]) refs.left[i] = read_value();
      foreach (refs.left_ok[i]) refs.left_ok[i] = read_value();
      ctu.refs.push_back(refs);
    end
    return ctu;
  endfunction

  // FETCH
  // CTU k goes to entry k mod 4 once the slot of CTU k - 4 is over, one plane row per cycle, as
  // fetch writes it. Luma rows come first, then the Cb and Cr rows side by side.
  int fetched = 0;
  int finished = 0;

  initial begin
    row_valid = 1'b0;
    row       = '0;
    forever begin
      @(negedge clk);
      row_valid = 1'b0;
      if (fetched < vectors.size() && fetched < finished + CTU_BUF_ENTRIES) begin
        for (int plane_row = 0; plane_row < PLANE_ROWS; plane_row++) begin
          row_valid = 1'b1;
          row       = '0;
          row.entry = 2'(fetched);
          row.row   = PLANE_ROW_W'(plane_row);
          for (int x = 0; x < CTU_SIZE; x++) begin
            if (plane_row < CTU_SIZE) begin
              row.samples[x] = SAMPLE_W'(vectors[fetched].luma[plane_row*CTU_SIZE+x]);
            end else if (x < CTU_CHROMA_SIZE) begin
              row.samples[x] =
                  SAMPLE_W'(vectors[fetched].cb[(plane_row-CTU_SIZE)*CTU_CHROMA_SIZE+x]);
            end else begin
              row.samples[x] = SAMPLE_W'(vectors[fetched].cr[
                  (plane_row-CTU_SIZE)*CTU_CHROMA_SIZE+x-CTU_CHROMA_SIZE]);
            end
          end
          @(negedge clk);
        end
        row_valid = 1'b0;
        fetched++;
      end
    end
  end

  // STIMULUS OF ONE CTU
  task automatic load_inputs(int index);
    int unsigned header[18];
    current                         = vectors[index];
    header                          = current.header;
    token                           = '0;
    token.ctx                       = header[1][0];
    token.row                       = CTU_ROW_W'(header[2]);
    token.col                       = CTU_COL_W'(header[3]);
    token.qp                        = QP_W'(header[4]);
    token.ctu_buf                   = 2'(index);
    token.first_col                 = header[5][0];
    token.last_col                  = header[6][0];
    token.above_available           = header[7][0];
    token.left_available            = header[8][0];
    chroma_420                      = header[10][0];
    commit_fallback                 = header[14][0];
    frame_ctx[token.ctx].depth      = bly_depth_e'(header[9]);
    frame_ctx[token.ctx].chroma_420 = chroma_420;
    frame_ctx[token.ctx].dq_en      = header[16][0];
    frame_ctx[token.ctx].mip_en     = current.modes[0][0];
    frame_ctx[token.ctx].mts_en     = current.modes[1][0];
    decision                        = '0;
    decision.split16                = header[11][0];
    decision.split8                 = 4'(header[12]);
    for (int b = 0; b < CTU_SIZE; b++) begin
      if (modes_format) begin
        decision.luma_mode[b] = bly_luma_mode_t'(current.modes[2+b][7:0]);
        decision.mts[b]       = bly_mts_t'(current.modes[2+CTU_SIZE+b]);
      end else begin
        decision.luma_mode[b].index = MODE_DC;
      end
    end
    decision.chroma_mode = bly_chroma_mode_e'(header[13]);
    decision.qp          = token.qp;
  endtask

  task automatic drive_above(logic real_data);
    for (int i = 0; i < 3 * CTU_SIZE; i++) begin
      above.luma[i] = real_data ? SAMPLE_W'(current.above_samples[i]) : SAMPLE_W'($urandom);
    end
    for (int i = 0; i < 3 * CTU_CHROMA_SIZE; i++) begin
      above.cb[i] = real_data ? SAMPLE_W'(current.above_samples[3*CTU_SIZE+i])
                              : SAMPLE_W'($urandom);
      above.cr[i] = real_data ? SAMPLE_W'(current.above_samples[3*CTU_SIZE+3*CTU_CHROMA_SIZE+i])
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
      if (!current.expected_rows.exists(key)) begin
        fail($sformatf(
             "unexpected level row comp %0d y %0d x0 %0d", level_row.comp, level_row.y, level_row.x0
             ));
      end else begin
        if (level_row != current.expected_rows[key]) begin
          fail($sformatf(
               "level row comp %0d y %0d x0 %0d is %h, expected %h",
               level_row.comp,
               level_row.y,
               level_row.x0,
               level_row.level,
               current.expected_rows[key].level
               ));
        end
        current.expected_rows.delete(key);
        rows_seen++;
      end
    end
    if (tu_valid) begin
      if (current.expected_tus.size() == 0) fail("unexpected TU notice");
      else begin
        if (tu != current.expected_tus[0]) begin
          fail($sformatf("TU notice %p, expected %p", tu, current.expected_tus[0]));
        end
        void'(current.expected_tus.pop_front());
      end
    end
    if (fallback_valid) begin
      if (count != 32) fail($sformatf("fallback record at count %0d", count));
      for (int i = 0; i < FALLBACK_OFFSETS; i++) begin
        if (fallback.offset[i] != FALLBACK_OFFSET_W'(current.offsets[i])) begin
          fail($sformatf(
               "fallback offset %0d is %0d, expected %0d",
               i,
               $signed(
                   fallback.offset[i]
               ),
               $signed(
                   FALLBACK_OFFSET_W'(current.offsets[i])
               )
               ));
        end
      end
    end
    if (bottom_valid) begin
      if (bottom_col != token.col) fail("bottom row column");
      for (int x = 0; x < CTU_SIZE; x++) begin
        if (bottom.luma[x] != SAMPLE_W'(current.recon[(CTU_SIZE-1)*CTU_SIZE+x]))
          fail("bottom luma");
      end
      for (int x = 0; x < CTU_CHROMA_SIZE && chroma_420; x++) begin
        if (bottom.cb[x] != SAMPLE_W'(current.recon[CTU_LUMA_SAMPLES+
                                                    (CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x]))
          fail("bottom cb");
        if (bottom.cr[x] != SAMPLE_W'(current.recon[CTU_LUMA_SAMPLES+CTU_CHROMA_SAMPLES+
                                                    (CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x]))
          fail("bottom cr");
      end
    end
    if (obs_valid) begin
      if (count != COMMIT_COUNT + 1) fail($sformatf("observation at count %0d", count));
      if (obs_token != token) fail("observation token");
      if (obs_fallback != commit_fallback) fail("observation fallback flag");
      for (int i = 0; i < CTU_LUMA_SAMPLES; i++) begin
        if (obs_luma[i] != SAMPLE_W'(current.recon[i])) begin
          fail($sformatf(
               "luma %0d,%0d is %0d, expected %0d",
               i % CTU_SIZE,
               i / CTU_SIZE,
               obs_luma[i],
               current.recon[i]
               ));
        end
      end
      if (chroma_420) begin
        for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) begin
          if (obs_cb[i] != SAMPLE_W'(current.recon[CTU_LUMA_SAMPLES+i])) begin
            fail($sformatf(
                 "cb %0d,%0d is %0d, expected %0d",
                 i % CTU_CHROMA_SIZE,
                 i / CTU_CHROMA_SIZE,
                 obs_cb[i],
                 current.recon[CTU_LUMA_SAMPLES+i]
                 ));
          end
          if (obs_cr[i] != SAMPLE_W'(current.recon[CTU_LUMA_SAMPLES+CTU_CHROMA_SAMPLES+i])) begin
            fail($sformatf(
                 "cr %0d,%0d is %0d, expected %0d",
                 i % CTU_CHROMA_SIZE,
                 i / CTU_CHROMA_SIZE,
                 obs_cr[i],
                 current.recon[CTU_LUMA_SAMPLES+CTU_CHROMA_SAMPLES+i]
                 ));
          end
        end
      end
    end
  endtask

  // DECIDE SNAPSHOT
  // Decide takes the snapshot of a CTU at count 0 of its own slot, 448 cycles before reconstruct
  // runs the CTU. A row starts a random number of cycles after the previous slot, so that start
  // can fall inside a reconstruct slot. The context store's net carries noise in every other cycle.
  int decide_due = -1;
  int decide_index = 0;

  function automatic int lead_cycles(int index);
    return int'(vectors[index].header[0]) * SLOT_CYCLES + int'(vectors[index].header[17]);
  endfunction

  task automatic drive_decide();
    decide_slot = '0;
    for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
      ctx_states[context_id] = CTX_STATE_W'($urandom_range(0, 127));
    end
    if (cycle == decide_due) begin
      decide_slot.start = 1'b1;
      decide_slot.busy  = 1'b1;
      for (int context_id = 0; context_id < NUM_CONTEXTS; context_id++) begin
        ctx_states[context_id] = CTX_STATE_W'(vectors[decide_index].snapshot[context_id]);
      end
    end
  endtask

  task automatic idle_cycles(int cycles);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      slot         = '0;
      commit_valid = 1'b0;
      drive_decide();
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
    decide_slot  = '0;
    commit_valid = 1'b0;
    rst_n        = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    passed++;
  endtask

  task automatic run_ctu(int index);
    errors    = 0;
    rows_seen = 0;
    wait (fetched > index);
    load_inputs(index);
    for (int count = 0; count < SLOT_CYCLES; count++) begin
      @(negedge clk);
      if (current.header[15] != 0 && count == int'(current.header[15])) begin
        reset_in_slot();
        finished++;
        return;
      end
      check_outputs(count);
      if (count == 0 && index + 1 < vectors.size()) begin
        decide_due   = cycle + lead_cycles(index + 1);
        decide_index = index + 1;
      end
      drive_decide();
      slot.start      = (count == 0);
      slot.busy       = 1'b1;
      slot.count      = SLOT_COUNT_W'(count);
      slot.token      = token;
      commit_valid    = (count == COMMIT_COUNT);
      commit          = '0;
      commit.fallback = commit_fallback;
      drive_above(count >= NBR_READY_COUNT);
    end
    if (current.expected_rows.size() != 0) begin
      fail($sformatf("%0d level rows missing", current.expected_rows.size()));
    end
    if (current.expected_tus.size() != 0) begin
      fail($sformatf("%0d TU notices missing", current.expected_tus.size()));
    end
    if (current.refs.size() != 0) fail($sformatf("%0d luma TUs not issued", current.refs.size()));
    if (errors == 0) passed++;
    else failed++;
    finished++;
  endtask

  // LUMA REFERENCES
  // At each luma issue the lane's raw references must equal the reconstruction wherever the
  // reference marks them available, corners of inner blocks included, although DC reads no corner.
  always @(posedge clk) begin
    if (rst_n && slot.busy && dut.u_luma.luma_check_issue) begin
      if (current.refs.size() == 0) begin
        fail("luma TU issued beyond the partition");
      end else begin
        tu_refs expected;
        expected = current.refs.pop_front();
        refs_checked++;
        if (dut.u_luma.next_tu.x0 != 4'(expected.x0) || dut.u_luma.next_tu.y0 != 4'(expected.y0) ||
            dut.u_luma.next_tu.log2_size_m2 != 2'(expected.log2_size_m2)) begin
          fail($sformatf(
               "luma TU at (%0d, %0d), expected (%0d, %0d)",
               dut.u_luma.next_tu.x0,
               dut.u_luma.next_tu.y0,
               expected.x0,
               expected.y0
               ));
        end
        if (dut.u_luma.next_avail.corner != expected.corner_ok[0]) fail("corner availability");
        if (expected.corner_ok != 0 &&
            dut.u_luma.next_ref.corner != SAMPLE_W'(expected.corner)) begin
          fail($sformatf(
               "corner of (%0d, %0d) is %0d, expected %0d",
               expected.x0,
               expected.y0,
               dut.u_luma.next_ref.corner,
               expected.corner
               ));
        end
        if (expected.x0 != 0 && expected.y0 != 0) inner_corners_checked++;
        for (int i = 0; i < REF_RUN; i++) begin
          if (dut.u_luma.next_avail.above[i/4] != expected.above_ok[i][0]) begin
            fail($sformatf("above availability %0d of (%0d, %0d)", i, expected.x0, expected.y0));
          end
          if (dut.u_luma.next_avail.left[i/4] != expected.left_ok[i][0]) begin
            fail($sformatf("left availability %0d of (%0d, %0d)", i, expected.x0, expected.y0));
          end
          if (expected.above_ok[i] != 0 &&
              dut.u_luma.next_ref.above[i] != SAMPLE_W'(expected.above[i])) begin
            fail($sformatf(
                 "above %0d of (%0d, %0d) is %0d, expected %0d",
                 i,
                 expected.x0,
                 expected.y0,
                 dut.u_luma.next_ref.above[i],
                 expected.above[i]
                 ));
          end
          if (expected.left_ok[i] != 0 &&
              dut.u_luma.next_ref.left[i] != SAMPLE_W'(expected.left[i])) begin
            fail($sformatf(
                 "left %0d of (%0d, %0d) is %0d, expected %0d",
                 i,
                 expected.x0,
                 expected.y0,
                 dut.u_luma.next_ref.left[i],
                 expected.left[i]
                 ));
          end
        end
      end
    end
  end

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

  // TU ENGINE CYCLES
  // Each engine holds one TU at a time, so its issue, last coefficient beat and last rebuilt beat
  // are paired in order. Index 0 is an 8x8 TU and index 1 a 16x16 TU.
  int engine_issue_cycle[2];
  int engine_size[2];
  int engine_tus[2] = '{0, 0};
  int coef_cycles_max[2] = '{0, 0};
  int done_cycles_max[2] = '{0, 0};

  task automatic engine_measure(int lane, logic issue, logic size16, logic coef_last, logic done);
    if (issue) begin
      engine_issue_cycle[lane] = cycle;
      engine_size[lane] = size16 ? 1 : 0;
    end
    if (coef_last) begin
      int cycles;
      cycles = cycle - engine_issue_cycle[lane];
      if (cycles > coef_cycles_max[engine_size[lane]]) coef_cycles_max[engine_size[lane]] = cycles;
    end
    if (done) begin
      int cycles;
      cycles = cycle - engine_issue_cycle[lane] + 1;
      engine_tus[engine_size[lane]]++;
      if (cycles > done_cycles_max[engine_size[lane]]) done_cycles_max[engine_size[lane]] = cycles;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      engine_measure(0, dut.u_luma.u_engine.u_tu.lane_tu_issue,
                     dut.u_luma.u_engine.u_tu.lane_tu_tu.log2_size_m2 == bly_xform_pkg::SIZE_16,
                     dut.u_luma.u_engine.u_tu.coef_valid && dut.u_luma.u_engine.u_tu.coef_last,
                     dut.u_luma.u_engine.u_tu.tu_lane_done);
      engine_measure(1, dut.u_chroma.u_engine.u_tu.lane_tu_issue, 1'b0,
                     dut.u_chroma.u_engine.u_tu.coef_valid && dut.u_chroma.u_engine.u_tu.coef_last,
                     dut.u_chroma.u_engine.u_tu.tu_lane_done);
    end
  end

  // MIP TABLE READS
  // Reads of the TU engine and the loop are logged per quadrant window. A window with both shows
  // how close they came, and the checker fails any cycle in which they meet.
  localparam int QUADRANT_CYCLES = 4 * BLOCK4_CYCLES;
  localparam int QUADRANT_WINDOWS = 4;
  int engine_reads[QUADRANT_WINDOWS][$];
  int loop_reads[QUADRANT_WINDOWS][$];
  int shared_windows = 0;
  int shared_gap_min = SLOT_CYCLES;
  int table_ctu;

  function automatic string read_list(int reads[$]);
    string text = "";
    foreach (reads[i]) text = {text, $sformatf(" %0d", reads[i])};
    return text;
  endfunction

  always @(posedge clk) begin
    if (!rst_n || (slot.busy && slot.count == 0)) begin
      table_ctu = finished;
      for (int window = 0; window < QUADRANT_WINDOWS; window++) begin
        engine_reads[window].delete();
        loop_reads[window].delete();
      end
    end else if (slot.busy) begin
      int count;
      int window;
      count  = int'(slot.count);
      window = (count - bly_recon_pkg::LUMA_START_COUNT) / QUADRANT_CYCLES;
      if (count >= bly_recon_pkg::LUMA_START_COUNT && window < QUADRANT_WINDOWS) begin
        if (dut.u_luma.luma_check_engine_table) engine_reads[window].push_back(count);
        if (dut.u_luma.luma_check_loop_table) loop_reads[window].push_back(count);
      end
      if (count == SLOT_CYCLES - 1) begin
        for (window = 0; window < QUADRANT_WINDOWS; window++) begin
          if (engine_reads[window].size() != 0 && loop_reads[window].size() != 0) begin
            shared_windows++;
            foreach (engine_reads[window][i]) begin
              foreach (loop_reads[window][j]) begin
                int gap;
                gap = engine_reads[window][i] - loop_reads[window][j];
                if (gap < 0) gap = -gap;
                if (gap < shared_gap_min) shared_gap_min = gap;
              end
            end
            $display("MIP table, CTU %0d quadrant %0d window: engine reads at%s, loop reads at%s",
                     table_ctu, window, read_list(engine_reads[window]),
                     read_list(loop_reads[window]));
          end
        end
      end
    end
  end

  // MIP TABLE
  // Each word takes a prepare cycle and a write cycle, as the registers drive the copies.
  task automatic write_mip_table();
    for (int word = 0; word < MIP_TABLE_WORDS; word++) begin
      @(negedge clk);
      mip_write   = 1'b0;
      mip_prepare = 1'b1;
      mip_word    = MIP_ADDR_W'(word);
      mip_data    = mip_table[word];
      @(negedge clk);
      mip_prepare = 1'b0;
      mip_write   = 1'b1;
    end
    @(negedge clk);
    mip_write = 1'b0;
  endtask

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
    modes_format = $test$plusargs("modes");
    ctus = int'(read_value());
    foreach (mip_table[i]) mip_table[i] = modes_format ? read_value() : 0;
    for (int n = 0; n < ctus; n++) vectors.push_back(read_ctu());
    slot         = '0;
    decide_slot  = '0;
    ctx_states   = '0;
    frame_ctx    = '0;
    commit_valid = 1'b0;
    commit       = '0;
    above        = '0;
    decision     = '0;
    mip_prepare  = 1'b0;
    mip_write    = 1'b0;
    mip_word     = '0;
    mip_data     = '0;
    rst_n        = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);
    if (modes_format) write_mip_table();
    // A CTU after a core reset starts in the first cycle after the reset ends.
    for (int n = 0; n < ctus; n++) begin
      if (n == 0) begin
        @(negedge clk);
        decide_due   = cycle;
        decide_index = 0;
        drive_decide();
        idle_cycles(SLOT_CYCLES - 1);
      end else if (vectors[n-1].header[15] == 0) begin
        idle_cycles(lead_cycles(n));
      end
      run_ctu(n);
    end
    idle_cycles(SLOT_CYCLES);
    $display("4x4 loop: %0d blocks, at most %0d cycles from issue to reconstruction, window %0d",
             loop_blocks, loop_cycles_max, BLOCK4_CYCLES);
    for (int size = 0; size < 2; size++) begin
      $display("TU engine %0s: %0d TUs, last coefficient beat at most %0d cycles after the issue, rebuilt in at most %0d cycles",
               size == 0 ? "8x8" : "16x16", engine_tus[size], coef_cycles_max[size],
               done_cycles_max[size]);
    end
    if (shared_windows != 0) begin
      $display("MIP table: %0d quadrant windows read by both the engine and the loop, reads at least %0d cycles apart",
               shared_windows, shared_gap_min);
    end
    $display("luma references: %0d TUs checked, %0d of them at x0 > 0 and y0 > 0", refs_checked,
             inner_corners_checked);
    if (refs_checked == 0) failed++;
    if (loop_cycles_max > BLOCK4_CYCLES || loop_issues.size() != 0) failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || passed == 0) $fatal(1, "reconstruct unit test failed");
    $finish;
  end

endmodule
