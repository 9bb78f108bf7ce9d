// Luma lane of reconstruct: walks the CU tree in z-order on fixed issue counts.
module bly_recon_luma
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,
    input logic top_luma_busy,
    input logic [SLOT_COUNT_W-1:0] top_luma_count,
    input bly_token_t top_luma_token,
    input bly_depth_e top_luma_depth,
    input logic top_luma_mts_en,
    input logic top_luma_dq_en,
    input bly_trellis_pkg::bly_trellis_rate_set_t top_luma_rates,  // valid from count 20
    input bly_decision_t decide_recon_decision,
    input bly_above_t nbr_recon_above,
    input bly_sample_t [CTU_SIZE-1:0] top_luma_left,
    input logic top_luma_rows_ready,
    output logic luma_top_loop_read,
    output bly_plane_addr_t luma_top_loop_addr,
    output logic luma_top_engine_read,
    output bly_plane_addr_t luma_top_engine_addr,
    input beat_samples_t top_luma_original,
    output logic luma_top_table_read,
    output logic [bly_xform_pkg::MIP_ROW_ADDR_W-1:0] luma_top_table_row,
    input logic [bly_xform_pkg::MIP_ROW_BYTES-1:0][bly_xform_pkg::MIP_WEIGHT_W-1:0] top_luma_table_weights,
    output logic luma_top_level_valid,
    output bly_level_row_t luma_top_level_row,
    output logic luma_top_tu_valid,
    output bly_tu_desc_t luma_top_tu,
    output bly_sample_t [CTU_SIZE-1:0] luma_top_bottom,
    output bly_sample_t [CTU_SIZE-1:0] luma_top_right,
    output logic luma_check_issue,
    output logic luma_check_engine_busy,
    output logic luma_check_rows_pending,
    output logic luma_check_stall,
    output logic luma_check_overflow,
    output logic luma_check_loop_prepare,
    output bly_luma_mode_t luma_check_prep_mode,
    output logic luma_check_loop_table,
    output logic luma_check_engine_table,
    output logic luma_check_loop_issue,
    output bly_luma_mode_t luma_check_loop_mode,
    output logic luma_check_loop_level,
    output logic luma_check_loop_done
);

  // BLOCK TIMER
  // The window of 4x4 block b opens at count 24 + 20 b whatever the partition.
  localparam int TICK_W = $clog2(BLOCK4_CYCLES);

  logic                      running;
  logic [        TICK_W-1:0] tick;
  logic [BLOCK4_INDEX_W-1:0] block;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      tick    <= '0;
      block   <= '0;
    end else if (!top_luma_busy) begin
      running <= 1'b0;
    end else if (top_luma_count == SLOT_COUNT_W'(LUMA_START_COUNT - 1)) begin
      running <= 1'b1;
      tick    <= '0;
      block   <= '0;
    end else if (running) begin
      if (tick == TICK_W'(BLOCK4_CYCLES - 1)) begin
        tick  <= '0;
        block <= block + 1'b1;
        if (block == '1) running <= 1'b0;
      end else begin
        tick <= tick + 1'b1;
      end
    end
  end

  // NEXT TU
  // The TU of a window is registered in the cycle before the window opens, from the block that
  // the timer moves to. The decision record then drives only these registers, and the reference
  // selects below start from flops.
  logic                               window_open;
  bly_recon_tu_t                      next_tu;
  logic          [BLOCK4_INDEX_W-1:0] upcoming_block;
  logic                               upcoming_open;
  bly_recon_tu_t                      upcoming_tu;

  always_comb begin
    upcoming_block = block;
    if (top_luma_count == SLOT_COUNT_W'(LUMA_START_COUNT - 1)) begin
      upcoming_block = '0;
    end else if (running && tick == TICK_W'(BLOCK4_CYCLES - 1)) begin
      upcoming_block = block + 1'b1;
    end
  end

  always_comb begin
    logic [1:0] quadrant;
    logic [BLOCK4_INDEX_W-1:0] cu_block;
    quadrant                = upcoming_block[3:2];
    upcoming_tu             = '0;
    upcoming_tu.comp        = COMP_Y;
    upcoming_tu.chroma_mode = CHROMA_DC;
    upcoming_open           = 1'b0;
    if (!decide_recon_decision.split16) begin
      upcoming_open            = (upcoming_block == '0);
      upcoming_tu.log2_size_m2 = SIZE_16;
    end else if (!decide_recon_decision.split8[quadrant]) begin
      upcoming_open            = (upcoming_block[1:0] == 2'd0);
      upcoming_tu.log2_size_m2 = SIZE_8;
      upcoming_tu.x0           = {quadrant[0], 3'd0};
      upcoming_tu.y0           = {quadrant[1], 3'd0};
    end else begin
      upcoming_open            = 1'b1;
      upcoming_tu.log2_size_m2 = SIZE_4;
      upcoming_tu.x0           = {upcoming_block[2], upcoming_block[0], 2'd0};
      upcoming_tu.y0           = {upcoming_block[3], upcoming_block[1], 2'd0};
    end
    cu_block              = block4_z(upcoming_tu.x0[3:2], upcoming_tu.y0[3:2]);
    upcoming_tu.luma_mode = decide_recon_decision.luma_mode[cu_block];
    upcoming_tu.mts       = top_luma_mts_en ? decide_recon_decision.mts[cu_block] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_open <= 1'b0;
    end else if (top_luma_busy) begin
      window_open <= upcoming_open;
    end
  end

  always_ff @(posedge clk) begin
    if (top_luma_busy) next_tu <= upcoming_tu;
  end

  // FOLLOWING 4X4 CU
  // The loop prepares the mode of each 4x4 CU in the last three cycles of the window before its
  // own, and the first block of the CTU while the timer has not started yet.
  localparam int PREP_TICK = BLOCK4_CYCLES - LOOP4_PREP_CYCLES;

  logic                               following_first;
  logic                               following_valid;
  logic          [BLOCK4_INDEX_W-1:0] following_block;
  bly_recon_tu_t                      following_tu;

  assign following_first = top_luma_busy &&
      (top_luma_count == SLOT_COUNT_W'(LUMA_START_COUNT - LOOP4_PREP_CYCLES));

  always_comb begin
    logic next_in_slot;
    next_in_slot = running && (tick == TICK_W'(PREP_TICK)) && (block != '1);
    following_block = following_first ? '0 : block + 1'b1;
    following_valid = (following_first || next_in_slot) && decide_recon_decision.split16 &&
        decide_recon_decision.split8[following_block[3:2]];

    following_tu = '0;
    following_tu.comp = COMP_Y;
    following_tu.chroma_mode = CHROMA_DC;
    following_tu.log2_size_m2 = SIZE_4;
    following_tu.x0 = {following_block[2], following_block[0], 2'd0};
    following_tu.y0 = {following_block[3], following_block[1], 2'd0};
    following_tu.luma_mode = decide_recon_decision.luma_mode[following_block];
    following_tu.mts = top_luma_mts_en ? decide_recon_decision.mts[following_block] : '0;
  end

  // 4x4 CUs go to the dedicated loop, larger TUs to the TU engine. The engine starts
  // ENGINE_ISSUE_DELAY cycles into its window, so that its original reads come after those of the
  // Cb TU issued at the same count. With dependent quantization an 8x8 TU starts as its window
  // opens and reads before the Cb TU, and the 16x16 TU reads after it.
  logic              issue;
  logic              engine_issue;
  logic              loop_issue;
  logic [TICK_W-1:0] engine_tick;

  always_comb begin
    engine_tick = TICK_W'(ENGINE_ISSUE_DELAY);
    if (top_luma_dq_en) begin
      engine_tick = (next_tu.log2_size_m2 == SIZE_16) ? TICK_W'(DQ_ISSUE_DELAY_16)
                                                      : TICK_W'(DQ_ISSUE_DELAY_8);
    end
  end

  assign loop_issue = running && window_open && (tick == '0) && (next_tu.log2_size_m2 == SIZE_4);
  assign engine_issue = running && window_open && (tick == engine_tick) &&
      (next_tu.log2_size_m2 != SIZE_4);
  assign issue = loop_issue || engine_issue;

  // BOUNDARY REGISTERS
  // In z-order the row above a block inside the CTU is the bottom row of the last block rebuilt in
  // its columns, and the column to its left is the right column of the last block rebuilt in its
  // rows. Both registers overwrite the above-left corner of an inner block before the block is
  // predicted, so the bottom-right sample of every inner 4x4 unit is kept separately.
  bly_sample_t [   CTU_SIZE-1:0]                  bottom_row;
  bly_sample_t [   CTU_SIZE-1:0]                  right_column;
  bly_sample_t [CORNER_GRID-1:0][CORNER_GRID-1:0] corners;  // [j][i] holds (4 i + 3, 4 j + 3)

  assign luma_top_bottom = bottom_row;
  assign luma_top_right  = right_column;

  // RAW REFERENCES
  // Samples inside the CTU are available when their 4x4 block precedes the TU in z-order. Above
  // the CTU they come from the line store, whose right word is absent in the last column.
  bly_ref_t       next_ref;
  bly_ref_avail_t next_avail;

  always_comb begin
    int unsigned size;
    logic [BLOCK4_INDEX_W-1:0] own_z;
    logic [REF_SIDE-1:0] above_ok;
    logic [REF_SIDE-1:0] left_ok;
    size       = tu_size(next_tu.log2_size_m2);
    own_z      = block4_z(next_tu.x0[3:2], next_tu.y0[3:2]);
    next_ref   = '0;
    above_ok   = '0;
    left_ok    = '0;
    next_avail = '0;

    for (int i = 0; i < REF_SIDE; i++) begin
      int         x;
      logic [1:0] above_block_y;
      x             = int'(next_tu.x0) + i;
      above_block_y = next_tu.y0[3:2] - 2'd1;
      if (next_tu.y0 == '0) begin
        if (x < 2 * CTU_SIZE) next_ref.above[i] = nbr_recon_above.luma[CTU_SIZE+x];
        above_ok[i] = top_luma_token.above_available &&
            ((x < CTU_SIZE) || ((x < 2 * CTU_SIZE) && !top_luma_token.last_col));
      end else if (x < CTU_SIZE) begin
        next_ref.above[i] = bottom_row[x];
        above_ok[i] = (i < size) || (block4_z(2'(x / 4), above_block_y) < own_z);
      end
      if (i >= 2 * size) above_ok[i] = 1'b0;
    end

    for (int i = 0; i < REF_SIDE; i++) begin
      int         y;
      logic [1:0] left_block_x;
      y            = int'(next_tu.y0) + i;
      left_block_x = next_tu.x0[3:2] - 2'd1;
      if (y < CTU_SIZE) begin
        if (next_tu.x0 == '0) begin
          next_ref.left[i] = top_luma_left[y];
          left_ok[i] = top_luma_token.left_available;
        end else begin
          next_ref.left[i] = right_column[y];
          left_ok[i] = (i < size) || (block4_z(left_block_x, 2'(y / 4)) < own_z);
        end
      end
      if (i >= 2 * size) left_ok[i] = 1'b0;
    end

    if (next_tu.x0 == '0 && next_tu.y0 == '0) begin
      next_ref.corner   = nbr_recon_above.luma[CTU_SIZE-1];
      next_avail.corner = top_luma_token.above_available && top_luma_token.left_available;
    end else if (next_tu.x0 == '0) begin
      next_ref.corner   = top_luma_left[int'(next_tu.y0)-1];
      next_avail.corner = top_luma_token.left_available;
    end else if (next_tu.y0 == '0) begin
      next_ref.corner   = nbr_recon_above.luma[CTU_SIZE+int'(next_tu.x0)-1];
      next_avail.corner = top_luma_token.above_available;
    end else begin
      next_ref.corner   = corners[next_tu.y0[3:2]-2'd1][next_tu.x0[3:2]-2'd1];
      next_avail.corner = 1'b1;
    end

    for (int unit = 0; unit < REF_UNITS; unit++) begin
      next_avail.above[unit] = above_ok[unit*REF_UNIT];
      next_avail.left[unit]  = left_ok[unit*REF_UNIT];
    end
  end

  // TU ENGINE
  logic                                            engine_table_read;
  logic          [MIP_ROW_ADDR_W-1:0]              engine_table_row;
  bly_recon_tu_t                                   current_tu;
  logic                                            recon_valid;
  beat_index_t                                     recon_beat;
  beat_samples_t                                   recon_samples;
  logic                                            level_valid;
  logic                                            level_last;
  beat_index_t                                     level_beat;
  bly_recon_tu_t                                   level_tu;
  logic signed   [  BEAT_SAMPLES-1:0][LEVEL_W-1:0] level;
  logic                                            engine_busy;
  logic                                            trellis_busy;

  bly_recon_engine #(
      .PARK_BEATS   (LUMA_PARK_BEATS),
      .ORIGINAL_PARK(1'b1)
  ) u_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_warn                (rst_warn),
      .lane_engine_issue       (engine_issue),
      .lane_engine_tu          (next_tu),
      .lane_engine_ref         (next_ref),
      .lane_engine_avail       (next_avail),
      .lane_engine_qp          (top_luma_token.qp),
      .lane_engine_depth       (top_luma_depth),
      .lane_engine_dq_en       (top_luma_dq_en),
      .engine_lane_busy        (engine_busy),
      .lane_engine_rates       (top_luma_rates),
      .engine_lane_trellis_busy(trellis_busy),
      .engine_lane_read        (luma_top_engine_read),
      .engine_lane_addr        (luma_top_engine_addr),
      .lane_engine_original    (top_luma_original),
      .engine_lane_table_read   (engine_table_read),
      .engine_lane_table_row    (engine_table_row),
      .lane_engine_table_weights(top_luma_table_weights),
      .engine_lane_recon_valid (recon_valid),
      .engine_lane_recon_tu    (current_tu),
      .engine_lane_recon_beat  (recon_beat),
      .engine_lane_recon       (recon_samples),
      .engine_lane_level_valid (level_valid),
      .engine_lane_level_last  (level_last),
      .engine_lane_level_beat  (level_beat),
      .engine_lane_level_tu    (level_tu),
      .engine_lane_level       (level),
      .engine_lane_stall       (luma_check_stall)
  );

  // 4X4 LOOP
  // Each block takes both runs of eight on each side, and the availability of every run of four.
  logic                                            loop_busy;
  bly_recon_tu_t                                   loop_tu;
  logic                                            loop_write_valid;
  bly_sample_t   [BLOCK4_SAMPLES-1:0]              loop_write_samples;
  logic                                            loop_level_valid;
  logic          [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] loop_level;
  logic          [    LOOP4_RUNS-1:0]              loop_runs;
  logic                                            loop_table_read;
  logic          [MIP_ROW_ADDR_W-1:0]              loop_table_row;

  assign loop_runs = {
    next_avail.above[1],
    next_avail.above[0],
    next_avail.corner,
    next_avail.left[0],
    next_avail.left[1]
  };

  bly_recon_loop4 u_loop4 (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .luma_loop_following_valid(following_valid),
      .luma_loop_following      (following_tu),
      .loop_table_read          (loop_table_read),
      .loop_table_row           (loop_table_row),
      .table_loop_weights       (top_luma_table_weights),
      .luma_loop_issue          (loop_issue),
      .luma_loop_tu             (next_tu),
      .luma_loop_token          (top_luma_token),
      .luma_loop_depth          (top_luma_depth),
      .luma_loop_dq_en          (top_luma_dq_en),
      .luma_loop_rates          (top_luma_rates[bly_trellis_pkg::TABLE_LUMA4]),
      .luma_loop_above          (next_ref.above[LOOP4_REFS-1:0]),
      .luma_loop_left           (next_ref.left[LOOP4_REFS-1:0]),
      .luma_loop_corner         (next_ref.corner),
      .luma_loop_runs           (loop_runs),
      .luma_loop_original       (top_luma_original),
      .loop_luma_busy           (loop_busy),
      .loop_luma_tu             (loop_tu),
      .loop_luma_write_valid    (loop_write_valid),
      .loop_luma_write_samples  (loop_write_samples),
      .loop_luma_level_valid    (loop_level_valid),
      .loop_luma_level          (loop_level),
      .loop_luma_done           (luma_check_loop_done)
  );

  // The block is read from the copy at its issue and arrives in cycle 2, where the residual forms.
  assign luma_top_loop_read = loop_issue;
  assign luma_top_loop_addr = '{shape: PLANE_BLOCK4, y: PLANE_ROW_W'(next_tu.y0), x: next_tu.x0};

  // MIP TABLE PORT
  // The loop reads only in the first cycle of a preparation, when the engine's reads of its
  // window are over, and the checker fails a run in which both ask at once.
  assign luma_top_table_read = loop_table_read || engine_table_read;
  assign luma_top_table_row = loop_table_read ? loop_table_row : engine_table_row;

  assign luma_check_engine_busy = engine_busy || loop_busy;
  assign luma_check_loop_prepare = following_valid;
  assign luma_check_prep_mode = following_tu.luma_mode;
  assign luma_check_loop_table = loop_table_read;
  assign luma_check_engine_table = engine_table_read;
  assign luma_check_loop_issue = loop_issue;
  assign luma_check_loop_mode = next_tu.luma_mode;
  assign luma_check_loop_level = loop_level_valid;

  // REBUILT BEATS
  // The loop and the TU engine never rebuild in the same cycle, because their windows do not
  // overlap. A 4x4 block is one beat.
  logic          rebuilt_valid;
  bly_recon_tu_t rebuilt_tu;
  beat_index_t   rebuilt_beat;
  beat_samples_t rebuilt_samples;

  always_comb begin
    rebuilt_valid   = loop_write_valid || recon_valid;
    rebuilt_tu      = current_tu;
    rebuilt_beat    = recon_beat;
    rebuilt_samples = recon_samples;
    if (loop_write_valid) begin
      rebuilt_tu      = loop_tu;
      rebuilt_beat    = '0;
      rebuilt_samples = loop_write_samples;
    end
  end

  always_ff @(posedge clk) begin
    if (rebuilt_valid) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        logic [3:0] x;
        logic [3:0] y;
        logic [3:0] last;
        x    = rebuilt_tu.x0 + beat_column(rebuilt_tu.log2_size_m2, lane);
        y    = rebuilt_tu.y0 + beat_row(rebuilt_tu.log2_size_m2, rebuilt_beat, lane);
        last = 4'(tu_size(rebuilt_tu.log2_size_m2) - 1);
        if (y == rebuilt_tu.y0 + last) bottom_row[x] <= rebuilt_samples[lane];
        if (x == rebuilt_tu.x0 + last) right_column[y] <= rebuilt_samples[lane];
        if (x[1:0] == 2'd3 && y[1:0] == 2'd3 && x[3:2] != 2'd3 && y[3:2] != 2'd3) begin
          corners[y[3:2]][x[3:2]] <= rebuilt_samples[lane];
        end
      end
    end
  end

  // LEVEL ROWS
  // The loop and the TU engine never hold levels in the same cycle either.
  logic                                          rows_valid;
  logic                                          rows_last;
  bly_recon_tu_t                                 rows_tu;
  beat_index_t                                   rows_beat;
  logic signed   [BEAT_SAMPLES-1:0][LEVEL_W-1:0] rows_level;

  always_comb begin
    rows_valid = level_valid || loop_level_valid;
    rows_last  = level_last;
    rows_tu    = level_tu;
    rows_beat  = level_beat;
    rows_level = level;
    if (loop_level_valid) begin
      rows_last  = 1'b1;
      rows_tu    = loop_tu;
      rows_beat  = '0;
      rows_level = loop_level;
    end
  end

  bly_recon_level_rows #(
      .DEPTH(4)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_rows_valid  (rows_valid),
      .lane_rows_last   (rows_last),
      .lane_rows_tu     (rows_tu),
      .lane_rows_beat   (rows_beat),
      .lane_rows_level  (rows_level),
      .top_rows_ready   (top_luma_rows_ready),
      .rows_top_valid   (luma_top_level_valid),
      .rows_top_row     (luma_top_level_row),
      .rows_top_tu_valid(luma_top_tu_valid),
      .rows_top_tu      (luma_top_tu),
      .rows_overflow    (luma_check_overflow)
  );

  assign luma_check_issue        = issue;
  assign luma_check_rows_pending = luma_top_level_valid;

  // Only some fields of the shared records are read here.
  logic unused;
  assign unused = ^{top_luma_token, decide_recon_decision, nbr_recon_above, next_ref, rebuilt_tu,
                    trellis_busy};

endmodule
