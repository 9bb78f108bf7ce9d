// Luma lane of reconstruct: walks the CU tree in z-order on fixed issue counts.
module bly_recon_luma
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    top_luma_busy,
    input  logic             [    SLOT_COUNT_W-1:0] top_luma_count,
    input  bly_token_t                              top_luma_token,
    input  bly_depth_e                              top_luma_depth,
    input  logic                                    top_luma_mts_en,
    input  bly_decision_t                           decide_recon_decision,
    input  bly_ctu_samples_t                        ctubuf_recon_entry,
    input  bly_above_t                              nbr_recon_above,
    input  bly_sample_t      [        CTU_SIZE-1:0] top_luma_left,
    input  logic                                    top_luma_rows_ready,
    output logic                                    luma_top_level_valid,
    output bly_level_row_t                          luma_top_level_row,
    output logic                                    luma_top_tu_valid,
    output bly_tu_desc_t                            luma_top_tu,
    output bly_sample_t      [CTU_LUMA_SAMPLES-1:0] luma_top_recon,
    output logic                                    luma_check_issue,
    output logic                                    luma_check_engine_busy,
    output logic                                    luma_check_rows_pending,
    output logic                                    luma_check_stall,
    output logic                                    luma_check_overflow,
    output logic                                    luma_check_loop_issue,
    output logic                                    luma_check_loop_done,
    output bly_luma_mode_t                          luma_check_loop_mode,
    output bly_mts_t                                luma_check_loop_mts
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
  logic                issue;
  bly_recon_tu_t       next_tu;
  logic          [1:0] quadrant;

  assign quadrant = block[3:2];

  always_comb begin
    logic [BLOCK4_INDEX_W-1:0] cu_block;
    next_tu             = '0;
    next_tu.comp        = COMP_Y;
    next_tu.chroma_mode = CHROMA_DC;
    issue               = 1'b0;
    if (!decide_recon_decision.split16) begin
      issue                = (block == '0);
      next_tu.log2_size_m2 = SIZE_16;
    end else if (!decide_recon_decision.split8[quadrant]) begin
      issue                = (block[1:0] == 2'd0);
      next_tu.log2_size_m2 = SIZE_8;
      next_tu.x0           = {quadrant[0], 3'd0};
      next_tu.y0           = {quadrant[1], 3'd0};
    end else begin
      issue                = 1'b1;
      next_tu.log2_size_m2 = SIZE_4;
      next_tu.x0           = {block[2], block[0], 2'd0};
      next_tu.y0           = {block[3], block[1], 2'd0};
    end
    cu_block          = block4_z(next_tu.x0[3:2], next_tu.y0[3:2]);
    next_tu.luma_mode = decide_recon_decision.luma_mode[cu_block];
    next_tu.mts       = top_luma_mts_en ? decide_recon_decision.mts[cu_block] : '0;
    issue             = issue && running && (tick == '0);
  end

  // 4x4 CUs go to the dedicated loop, larger TUs to the TU engine.
  logic engine_issue;
  logic loop_issue;

  assign engine_issue = issue && (next_tu.log2_size_m2 != SIZE_4);
  assign loop_issue   = issue && (next_tu.log2_size_m2 == SIZE_4);

  // RECONSTRUCTION BUFFER
  bly_sample_t [CTU_LUMA_SAMPLES-1:0] recon;

  assign luma_top_recon = recon;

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
        next_ref.above[i] = recon[(int'(next_tu.y0)-1)*CTU_SIZE+x];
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
          next_ref.left[i] = recon[y*CTU_SIZE+int'(next_tu.x0)-1];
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
      next_ref.corner   = recon[(int'(next_tu.y0)-1)*CTU_SIZE+int'(next_tu.x0)-1];
      next_avail.corner = 1'b1;
    end

    for (int unit = 0; unit < REF_UNITS; unit++) begin
      next_avail.above[unit] = above_ok[unit*REF_UNIT];
      next_avail.left[unit]  = left_ok[unit*REF_UNIT];
    end
  end

  // TU ENGINE
  bly_recon_tu_t                                 current_tu;
  beat_index_t                                   original_beat;
  bly_sample_t   [BEAT_SAMPLES-1:0]              original;
  logic                                          pred_valid;
  beat_index_t                                   pred_beat;
  bly_sample_t   [BEAT_SAMPLES-1:0]              pred;
  beat_index_t                                   parked_beat;
  bly_sample_t   [BEAT_SAMPLES-1:0]              parked;
  logic                                          recon_valid;
  beat_index_t                                   recon_beat;
  bly_sample_t   [BEAT_SAMPLES-1:0]              recon_samples;
  logic                                          level_valid;
  logic                                          level_last;
  beat_index_t                                   level_beat;
  bly_recon_tu_t                                 level_tu;
  logic signed   [BEAT_SAMPLES-1:0][LEVEL_W-1:0] level;
  logic                                          engine_done;

  logic                                          engine_busy;

  always_ff @(posedge clk) begin
    if (engine_issue) current_tu <= next_tu;
  end

  bly_recon_tu u_tu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .lane_tu_issue        (engine_issue),
      .lane_tu_tu           (next_tu),
      .lane_tu_ref          (next_ref),
      .lane_tu_avail        (next_avail),
      .lane_tu_qp           (top_luma_token.qp),
      .lane_tu_depth        (top_luma_depth),
      .tu_lane_busy         (engine_busy),
      .tu_lane_done         (engine_done),
      .tu_lane_original_beat(original_beat),
      .lane_tu_original     (original),
      .tu_lane_pred_valid   (pred_valid),
      .tu_lane_pred_beat    (pred_beat),
      .tu_lane_pred         (pred),
      .tu_lane_parked_beat  (parked_beat),
      .lane_tu_parked       (parked),
      .tu_lane_recon_valid  (recon_valid),
      .tu_lane_recon_beat   (recon_beat),
      .tu_lane_recon        (recon_samples),
      .tu_lane_level_valid  (level_valid),
      .tu_lane_level_last   (level_last),
      .tu_lane_level_beat   (level_beat),
      .tu_lane_level_tu     (level_tu),
      .tu_lane_level        (level),
      .tu_lane_stall        (luma_check_stall)
  );

  // 4X4 LOOP
  logic                                            loop_busy;
  bly_recon_tu_t                                   loop_tu;
  logic                                            loop_write_valid;
  bly_sample_t   [BLOCK4_SAMPLES-1:0]              loop_write_samples;
  logic                                            loop_level_valid;
  logic          [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] loop_level;

  bly_recon_loop4 u_loop4 (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .luma_loop_issue        (loop_issue),
      .luma_loop_tu           (next_tu),
      .luma_loop_token        (top_luma_token),
      .luma_loop_depth        (top_luma_depth),
      .luma_loop_original     (ctubuf_recon_entry.luma),
      .luma_loop_above        (nbr_recon_above.luma),
      .luma_loop_left         (top_luma_left),
      .luma_loop_recon        (recon),
      .loop_luma_busy         (loop_busy),
      .loop_luma_tu           (loop_tu),
      .loop_luma_write_valid  (loop_write_valid),
      .loop_luma_write_samples(loop_write_samples),
      .loop_luma_level_valid  (loop_level_valid),
      .loop_luma_level        (loop_level),
      .loop_luma_done         (luma_check_loop_done)
  );

  assign luma_check_engine_busy = engine_busy || loop_busy;
  assign luma_check_loop_issue  = loop_issue;
  assign luma_check_loop_mode   = next_tu.luma_mode;
  assign luma_check_loop_mts    = next_tu.mts;

  // BEAT ACCESS
  function automatic int unsigned sample_index(input logic [3:0] x0, input logic [3:0] y0,
                                               input logic [1:0] log2_size_m2,
                                               input beat_index_t beat, input int lane);
    return (int'(y0) + int'(beat_row(log2_size_m2, beat, lane))) * CTU_SIZE + int'(x0) +
        int'(beat_column(log2_size_m2, lane));
  endfunction

  always_comb begin
    for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
      original[lane] = ctubuf_recon_entry.luma[
          sample_index(current_tu.x0, current_tu.y0, current_tu.log2_size_m2, original_beat, lane)];
      parked[lane] = recon[
          sample_index(current_tu.x0, current_tu.y0, current_tu.log2_size_m2, parked_beat, lane)];
    end
  end

  // The prediction is parked in the TU's own area, which no reference of this TU reads. Each
  // sample decodes its own write enable, because a beat always feeds it from the same lane.
  function automatic logic tu_beat_covers(input logic [3:0] x0, input logic [3:0] y0,
                                          input logic [1:0] log2_size_m2, input beat_index_t beat,
                                          input int x, input int y);
    int size;
    int row;
    size = int'(tu_size(log2_size_m2));
    row  = y - int'(y0);
    if (x < int'(x0) || x >= int'(x0) + size) return 1'b0;
    if (row < 0 || row >= size) return 1'b0;
    case (log2_size_m2)
      SIZE_4:  return beat == '0;
      SIZE_8:  return beat == beat_index_t'(row >> 1);
      default: return beat == beat_index_t'(row);
    endcase
  endfunction

  function automatic int beat_lane(input logic [1:0] log2_size_m2, input int x, input int y);
    case (log2_size_m2)
      SIZE_4:  return (y % 4) * 4 + x % 4;
      SIZE_8:  return (y % 2) * 8 + x % 8;
      default: return x;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    for (int y = 0; y < CTU_SIZE; y++) begin
      for (int x = 0; x < CTU_SIZE; x++) begin
        if (loop_write_valid && (x / BLOCK4_SIZE == int'(loop_tu.x0[3:2])) &&
            (y / BLOCK4_SIZE == int'(loop_tu.y0[3:2]))) begin
          recon[y*CTU_SIZE+x] <= loop_write_samples[(y%BLOCK4_SIZE)*BLOCK4_SIZE+x%BLOCK4_SIZE];
        end else if (recon_valid && tu_beat_covers(
                current_tu.x0, current_tu.y0, current_tu.log2_size_m2, recon_beat, x, y
            )) begin
          recon[y*CTU_SIZE+x] <= recon_samples[beat_lane(current_tu.log2_size_m2, x, y)];
        end else if (pred_valid && tu_beat_covers(
                current_tu.x0, current_tu.y0, current_tu.log2_size_m2, pred_beat, x, y
            )) begin
          recon[y*CTU_SIZE+x] <= pred[beat_lane(current_tu.log2_size_m2, x, y)];
        end
      end
    end
  end

  // LEVEL ROWS
  // The loop and the TU engine never hold levels in the same cycle, because their windows do not
  // overlap.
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
  assign unused = ^{engine_done, top_luma_token, decide_recon_decision, ctubuf_recon_entry,
                    nbr_recon_above, current_tu};

endmodule
