// Search lane, Hadamard unit and lists against the C model's candidate lists, CTU by CTU.
module tb_bly_search_lane;
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_tools_pkg::*;

  import "DPI-C" function int lane_ref_setup(
    input int columns,
    input int rows,
    input int bit_depth,
    input int base_qp,
    input int mip,
    input int seed
  );
  import "DPI-C" function int lane_ref_original(
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function int lane_ref_recon(
    input int component,
    input int x,
    input int y
  );
  import "DPI-C" function void lane_ref_run(
    input int row,
    input int column,
    input int above_available,
    input int left_available
  );
  import "DPI-C" function int lane_ref_mode(
    input int block,
    input int rank
  );
  import "DPI-C" function longint lane_ref_cost(
    input int block,
    input int rank
  );
  import "DPI-C" function int lane_ref_chroma(input int rank);

  localparam int COLUMNS = 4;
  localparam int ROWS = 3;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DESIGN
  bly_slot_t slot;
  bly_depth_e depth;
  logic [QP_W-1:0] base_qp;
  logic original_valid;
  logic [SEARCH_WORD_W-1:0] original_word;
  bly_sample_t [3:0][15:0] original;
  logic [3:0] angle_read;
  logic [3:0][BLOCK_ID_W-1:0] angle_block;
  logic [3:0][SEARCH_ANGLE_W-1:0] angle;
  logic [3:0] ref_valid;
  logic [3:0] ref_chroma;
  logic [3:0][BLOCK_ID_W-1:0] ref_block;
  bly_ref_t [3:0] references;
  logic job_valid;
  logic job_size8;
  bly_search_job_t job;
  logic signed [3:0][15:0][RESID_W-1:0] residual;
  logic satd_valid;
  bly_search_job_t satd_job;
  logic [3:0][SATD_W-1:0] satd_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][SATD_W-1:0] satd_dc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic list_valid;
  logic [BLOCK_ID_W-1:0] list_block;
  bly_cand_list_t list;
  bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] list_chroma;

  bly_search_lane u_lane (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_warn                 (1'b0),
      .stage_lane_slot          (slot),
      .stage_lane_depth         (depth),
      .stage_lane_original_valid(original_valid),
      .stage_lane_original_word (original_word),
      .stage_lane_original      (original),
      .lane_lists_angle_read    (angle_read),
      .lane_lists_angle_block   (angle_block),
      .lists_lane_angle         (angle),
      .lane_stage_ref_valid     (ref_valid),
      .lane_stage_ref_chroma    (ref_chroma),
      .lane_stage_ref_block     (ref_block),
      .stage_lane_ref           (references),
      .lane_satd_valid          (job_valid),
      .lane_satd_size8          (job_size8),
      .lane_satd_job            (job),
      .lane_satd_residual       (residual)
  );

  bly_satd #(
      .TAG_W($bits(bly_search_job_t)),
      .RESIDUAL_W(RESID_W),
      .SUM_W(SATD_W)
  ) u_satd (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_satd_valid   (job_valid),
      .stage_satd_size8   (job_size8),
      .stage_satd_tag     (job),
      .stage_satd_residual(residual),
      .satd_stage_valid   (satd_valid),
      .satd_stage_tag     (satd_job),
      .satd_stage_sum     (satd_sum),
      .satd_stage_dc      (satd_dc)
  );

  bly_search_lists u_lists (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_warn              (1'b0),
      .stage_lists_slot      (slot),
      .stage_lists_qp        (base_qp),
      .stage_lists_chroma_420(1'b1),
      .satd_lists_valid      ({1'b0, satd_valid}),
      .satd_lists_job        ({bly_search_job_t'('0), satd_job}),
      .satd_lists_sum        ({{4{SATD_W'(0)}}, satd_sum}),
      .lane_lists_angle_read (angle_read),
      .lane_lists_angle_block(angle_block),
      .lists_lane_angle      (angle),
      .lists_stage_valid     (list_valid),
      .lists_stage_block     (list_block),
      .lists_stage_list      (list),
      .lists_stage_chroma    (list_chroma)
  );

  // CTU AND REFERENCES
  bly_ctu_samples_t ctu;
  bly_above_t above;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] left_cb;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] left_cr;

  // Samples the availability rules exclude are left at zero.
  task automatic load_ctu(input int row, input int column);
    int width;
    width = COLUMNS * CTU_SIZE;
    ctu = '0;
    above = '0;
    for (int y = 0; y < CTU_SIZE; y++) begin
      for (int x = 0; x < CTU_SIZE; x++) begin
        ctu.luma[y*CTU_SIZE+x] = bly_sample_t'(lane_ref_original(0, column * CTU_SIZE + x,
                                                                 row * CTU_SIZE + y));
      end
      if (column > 0) begin
        ctu.left_luma[y] = bly_sample_t'(lane_ref_original(0, column * CTU_SIZE - 1,
                                                           row * CTU_SIZE + y));
      end
    end
    for (int y = 0; y < CTU_CHROMA_SIZE; y++) begin
      for (int x = 0; x < CTU_CHROMA_SIZE; x++) begin
        ctu.cb[y*CTU_CHROMA_SIZE+x] = bly_sample_t'(lane_ref_original(
            1, column * CTU_CHROMA_SIZE + x, row * CTU_CHROMA_SIZE + y));
        ctu.cr[y*CTU_CHROMA_SIZE+x] = bly_sample_t'(lane_ref_original(
            2, column * CTU_CHROMA_SIZE + x, row * CTU_CHROMA_SIZE + y));
      end
      left_cb[y] = column > 0 ? bly_sample_t'(lane_ref_original(
          1, column * CTU_CHROMA_SIZE - 1, row * CTU_CHROMA_SIZE + y)) : '0;
      left_cr[y] = column > 0 ? bly_sample_t'(lane_ref_original(
          2, column * CTU_CHROMA_SIZE - 1, row * CTU_CHROMA_SIZE + y)) : '0;
    end
    if (row > 0) begin
      for (int x = -CTU_SIZE; x < 2 * CTU_SIZE; x++) begin
        int px;
        px = column * CTU_SIZE + x;
        if (px >= 0 && px < width) begin
          above.luma[CTU_SIZE+x] = bly_sample_t'(lane_ref_recon(0, px, row * CTU_SIZE - 1));
        end
      end
      for (int x = -CTU_CHROMA_SIZE; x < 2 * CTU_CHROMA_SIZE; x++) begin
        int px;
        px = column * CTU_CHROMA_SIZE + x;
        if (px >= 0 && px < width / 2) begin
          above.cb[CTU_CHROMA_SIZE+x] = bly_sample_t'(lane_ref_recon(
              1, px, row * CTU_CHROMA_SIZE - 1));
          above.cr[CTU_CHROMA_SIZE+x] = bly_sample_t'(lane_ref_recon(
              2, px, row * CTU_CHROMA_SIZE - 1));
        end
      end
    end
  endtask

  function automatic bly_ref_t chroma_reference(input logic cr);
    bly_ref_t reference;
    reference = '0;
    reference.corner = cr ? above.cr[CTU_CHROMA_SIZE-1] : above.cb[CTU_CHROMA_SIZE-1];
    for (int index = 0; index < 2 * CTU_CHROMA_SIZE; index++) begin
      reference.above[index] = cr ? above.cr[CTU_CHROMA_SIZE+index] :
          above.cb[CTU_CHROMA_SIZE+index];
    end
    for (int index = 0; index < CTU_CHROMA_SIZE; index++) begin
      reference.left[index] = cr ? left_cr[index] : left_cb[index];
    end
    return reference;
  endfunction

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      references[i] = ref_chroma[i] ? chroma_reference(ref_block[i][0]) :
          luma_reference(ref_block[i], ctu, above);
    end
  end

  // Word k below 4 is luma 8x8 region k, and 4 and 5 are Cb and Cr, as quadrants in raster order.
  function automatic bly_sample_t [3:0][15:0] original_word_of(input int word);
    bly_sample_t [3:0][15:0] value;
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      for (int index = 0; index < 16; index++) begin
        int x;
        int y;
        x = 4 * (quadrant % 2) + index % 4;
        y = 4 * (quadrant / 2) + index / 4;
        if (word == 4) value[quadrant][index] = ctu.cb[y*CTU_CHROMA_SIZE+x];
        else if (word == 5) value[quadrant][index] = ctu.cr[y*CTU_CHROMA_SIZE+x];
        else value[quadrant][index] = ctu.luma[(8*(word/2)+y)*CTU_SIZE+8*(word%2)+x];
      end
    end
    return value;
  endfunction

  // CHECKS
  int errors = 0;
  int lists_checked = 0;
  int ctus_checked = 0;
  int blocks_seen;
  int angle_firsts;
  int cycles = 0;

  // Refinement angles past 2 or 34 are requested but marked empty, at 4x4 block by block.
  int empty_jobs = 0;
  int mixed_jobs = 0;
  int edge_angles[2][2];  // [step 2 or 3][angle 2 or 34]
  int last_update = 0;

  // Cycles a full gather waits for its job, by level, and the most full gathers of one instance.
  int filled_at[4][4];
  int longest_wait[4];
  int most_full = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < 4; i++) begin
        if ($countones(u_lane.gather_full[i]) > most_full) most_full = $countones(u_lane.gather_full[i]);
        for (int g = 0; g < 4; g++) begin
          if (u_lane.gather_taken[i][g] && int'(slot.count) - filled_at[i][g] - 1 >
              longest_wait[u_lane.issue.level]) begin
            longest_wait[u_lane.issue.level] = int'(slot.count) - filled_at[i][g] - 1;
          end
          if (u_lane.gather_filled[i][g]) filled_at[i][g] = int'(slot.count);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && job_valid && job.empty != '0) empty_jobs++;
    if (rst_n && job_valid && job.level == SEARCH_LEVEL_4 && job.empty != '0 &&
        job.empty != 4'hf) begin
      mixed_jobs++;
    end
    for (int i = 0; i < 4; i++) begin
      if (rst_n && u_lane.request_valid_s1[i] && u_lane.request_s1[i].step != 2'd1 &&
          u_lane.request_s1[i].level != SEARCH_LEVEL_CHROMA) begin
        if (angle[i] == 6'd2) edge_angles[u_lane.request_s1[i].step - 2][0]++;
        if (angle[i] == 6'd34) edge_angles[u_lane.request_s1[i].step - 2][1]++;
      end
    end
    if (rst_n && slot.busy && (u_lists.update_write[0] != '0 || u_lists.block20_write[0]) &&
        int'(slot.count) > last_update) begin
      last_update = int'(slot.count);
    end
  end

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog after %0d CTUs", ctus_checked);
    if (rst_n && list_valid) begin
      blocks_seen++;
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
        int want_mode;
        longint want_cost;
        want_mode = lane_ref_mode(int'(list_block), rank);
        want_cost = lane_ref_cost(int'(list_block), rank);
        if (rank == 0 && !list[0].mode.mip && list[0].mode.index > MODE_DC) angle_firsts++;
        if (int'(list[rank].mode) != want_mode || longint'(list[rank].cost) != want_cost) begin
          if (errors < 20) begin
            $display("MISMATCH CTU %0d block %0d rank %0d: mode %0d cost %0d, model %0d %0d",
                     ctus_checked, list_block, rank, list[rank].mode, list[rank].cost, want_mode,
                     want_cost);
          end
          errors++;
        end
        if (int'(list_chroma[rank]) != lane_ref_chroma(rank)) begin
          if (errors < 20) begin
            $display("MISMATCH CTU %0d chroma rank %0d: %0d, model %0d", ctus_checked, rank,
                     list_chroma[rank], lane_ref_chroma(rank));
          end
          errors++;
        end
      end
      lists_checked++;
    end
  end

  // STIMULUS
  // A CTU cut by a reset is not compared. Its slot ends at the reset, as the sequencer's would.
  int resets = 0;

  task automatic cut_ctu(input int row, input int column, input int reset_count);
    load_ctu(row, column);
    slot.token = '0;
    slot.token.above_available = row > 0;
    slot.token.left_available = column > 0;
    for (int count = 0; count < reset_count; count++) begin
      slot.busy = 1'b1;
      slot.start = count == 0;
      slot.count = SLOT_COUNT_W'(count);
      original_valid = count < 6;
      original_word = SEARCH_WORD_W'(count);
      original = original_word_of(count < 6 ? count : 0);
      @(posedge clk);
      #0.1;
    end
    rst_n = 1'b0;
    slot = '0;
    original_valid = 1'b0;
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    resets++;
  endtask

  task automatic run_ctu(input int row, input int column, input bit inter_row, input int gap);
    int above_available;
    int left_available;
    above_available = (row > 0 && inter_row) ? 1 : 0;
    left_available = column > 0 ? 1 : 0;
    load_ctu(row, column);
    lane_ref_run(row, column, above_available, left_available);
    blocks_seen = 0;
    slot.token = '0;
    slot.token.row = CTU_ROW_W'(row);
    slot.token.col = CTU_COL_W'(column);
    slot.token.first_col = column == 0;
    slot.token.last_col = column == COLUMNS - 1;
    slot.token.first_row = row == 0;
    slot.token.last_row = row == ROWS - 1;
    slot.token.above_available = above_available != 0;
    slot.token.left_available = left_available != 0;
    for (int count = 0; count < SLOT_CYCLES; count++) begin
      slot.busy = 1'b1;
      slot.start = count == 0;
      slot.count = SLOT_COUNT_W'(count);
      original_valid = count < 6;
      original_word = SEARCH_WORD_W'(count);
      original = original_word_of(count < 6 ? count : 0);
      @(posedge clk);
      #0.1;
    end
    slot.busy = 1'b0;
    slot.start = 1'b0;
    original_valid = 1'b0;
    repeat (gap) @(posedge clk);
    #0.1;
    if (blocks_seen != NUM_BLOCKS) begin
      $display("ERROR CTU %0d: %0d lists seen", ctus_checked, blocks_seen);
      errors++;
    end
    ctus_checked++;
  endtask

  initial begin
    int seed;
    int runs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", runs)) runs = 6;
    slot = '0;
    original_valid = 1'b0;
    original_word = '0;
    original = '0;
    depth = DEPTH_8;
    base_qp = '0;
    angle_firsts = 0;
    edge_angles = '{default: 0};
    longest_wait = '{default: 0};
    filled_at = '{default: 0};
    repeat (3) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    for (int run = 0; run < runs; run++) begin
      int bit_depth;
      int qp;
      bit inter_row;
      bit_depth = 8 + 2 * (run % 3);
      qp = (seed * 7 + run * 13) % (52 + 6 * (bit_depth - 8));
      inter_row = ((run / 3) % 2) == 0;
      depth = bly_depth_e'((bit_depth - 8) / 2);
      base_qp = QP_W'(qp);
      if (lane_ref_setup(COLUMNS, ROWS, bit_depth, qp, 0, seed * 100 + run) != 0)
        $fatal(1, "model setup failed");
      $display("run %0d: %0d bits, QP %0d, above row %0s", run, bit_depth, qp,
               inter_row ? "on" : "off");
      for (int row = 0; row < ROWS; row++) begin
        for (int column = 0; column < COLUMNS; column++) begin
          if (run % 2 == 0 && row == 1 && column == 1) cut_ctu(row, column, 100 + 50 * run);
          run_ctu(row, column, inter_row, (row + column) % 3 == 0 ? 5 : 0);
        end
      end
    end
    if (lists_checked != ctus_checked * NUM_BLOCKS) begin
      $display("ERROR %0d lists for %0d CTUs", lists_checked, ctus_checked);
      errors++;
    end
    if (empty_jobs == 0 || mixed_jobs == 0) begin
      $display("ERROR refinement angles outside 2 to 34: %0d jobs, %0d of them mixed", empty_jobs,
               mixed_jobs);
      errors++;
    end
    for (int step = 0; step < 2; step++) begin
      if (edge_angles[step][0] == 0 || edge_angles[step][1] == 0) begin
        $display("ERROR step %0d read angle 2 %0d times and angle 34 %0d times", step + 2,
                 edge_angles[step][0], edge_angles[step][1]);
        errors++;
      end
    end
    if (resets == 0) begin
      $display("ERROR no reset in mid-slot");
      errors++;
    end
    if (angle_firsts == 0) begin
      $display("ERROR no list was headed by an angle");
      errors++;
    end
    if (errors == 0) begin
      $display("PASS search lane: %0d CTUs, %0d lists equal to the model", ctus_checked,
               lists_checked);
      $display("  %0d lists headed by an angle, %0d empty jobs (%0d mixed 4x4 jobs)", angle_firsts,
               empty_jobs, mixed_jobs);
      $display("  a1 at 2 and 34: %0d %0d, a2 at 2 and 34: %0d %0d", edge_angles[0][0],
               edge_angles[0][1], edge_angles[1][0], edge_angles[1][1]);
      $display("  %0d resets in mid-slot, last regular update at count %0d", resets, last_update);
      $display("  longest gather waits at 16x16, 8x8, 4x4 and chroma: %0d %0d %0d %0d", longest_wait[0],
               longest_wait[1], longest_wait[2], longest_wait[3]);
      $display("  at most %0d full gathers in one instance", most_full);
    end else begin
      $display("FAIL search lane: %0d errors in %0d lists", errors, lists_checked);
    end
    $finish;
  end

endmodule
