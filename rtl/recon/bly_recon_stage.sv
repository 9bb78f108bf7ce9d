// Reconstruct stage: closed-loop coding of one CTU per slot and the commit hand-off.
module bly_recon_stage
  import bly_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             rst_warn,
    input  bly_slot_t                        seq_recon_slot,
    input  bly_slot_t                        seq_decide_slot,
    input  bly_ctx_states_t                  ec_recon_ctx_states,
    input  bly_frame_ctx_t  [           1:0] ctrl_all_frame_ctx,
    input  logic                             fetch_recon_row_valid,
    input  bly_ctu_row_t                     fetch_recon_row,
    input  bly_above_t                       nbr_recon_above,
    input  bly_decision_t                    decide_recon_decision,
    input  logic                             ctrl_mip_wr_prepare,
    input  logic                             ctrl_mip_wr_valid,
    input  logic            [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    input  logic            [          31:0] ctrl_mip_wr_data,
    input  logic                             ec_recon_commit_valid,
    input  bly_commit_t                      ec_recon_commit,
    output logic                             recon_ec_level_valid,
    output bly_level_row_t                   recon_ec_level_row,
    output logic                             recon_ec_tu_valid,
    output bly_tu_desc_t                     recon_ec_tu,
    output logic                             recon_ec_fallback_valid,
    output bly_fallback_t                    recon_ec_fallback,
    output logic                             recon_nbr_bottom_valid,
    output logic            [ CTU_COL_W-1:0] recon_nbr_bottom_col,
    output bly_bottom_t                      recon_nbr_bottom
);

  localparam int CB_BLOCK = 4;
  localparam int CR_BLOCK = 5;

  // SLOT AND FRAME CONTEXT
  logic                              busy;
  logic           [SLOT_COUNT_W-1:0] count;
  bly_token_t                        token;
  bly_frame_ctx_t                    frame_ctx;
  logic                              commit_now;

  assign busy       = seq_recon_slot.busy;
  assign count      = seq_recon_slot.count;
  assign token      = seq_recon_slot.token;
  assign frame_ctx  = ctrl_all_frame_ctx[token.ctx];
  assign commit_now = busy && (count == SLOT_COUNT_W'(COMMIT_COUNT));

  // RATE TABLES
  logic                                   rates_top_valid;
  bly_trellis_pkg::bly_trellis_rate_set_t rates_top_set;

  bly_recon_rates u_rates (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_decide_slot    (seq_decide_slot),
      .ec_recon_ctx_states(ec_recon_ctx_states),
      .top_rates_start    (seq_recon_slot.start),
      .top_rates_qp       (token.qp),
      .top_rates_depth    (frame_ctx.depth),
      .rates_top_valid    (rates_top_valid),
      .rates_top_set      (rates_top_set)
  );

  // COMMITTED LEFT COLUMN
  bly_sample_t     [       CTU_SIZE-1:0] left_luma;
  bly_sample_t     [CTU_CHROMA_SIZE-1:0] left_cb;
  bly_sample_t     [CTU_CHROMA_SIZE-1:0] left_cr;

  // CTU COPY
  // Four readers share the one read port of the copy. Their schedules keep them apart, and the
  // port still serves them by fixed priority so that the checker can see a beat that is late.
  logic                                  luma_top_loop_read;
  bly_plane_addr_t                       luma_top_loop_addr;
  logic                                  luma_top_engine_read;
  bly_plane_addr_t                       luma_top_engine_addr;
  logic                                  chroma_top_read;
  bly_plane_addr_t                       chroma_top_addr;
  logic                                  fallback_top_read;
  bly_plane_addr_t                       fallback_top_addr;
  logic                                  copy_read;
  bly_plane_addr_t                       copy_read_addr;
  beat_samples_t                         copy_samples;
  bly_sample_t     [                1:0] copy_left;

  assign copy_read = luma_top_loop_read || fallback_top_read || chroma_top_read ||
      luma_top_engine_read;

  always_comb begin
    if (luma_top_loop_read) copy_read_addr = luma_top_loop_addr;
    else if (fallback_top_read) copy_read_addr = fallback_top_addr;
    else if (chroma_top_read) copy_read_addr = chroma_top_addr;
    else copy_read_addr = luma_top_engine_addr;
  end

  bly_ctu_copy u_copy (
      .clk                  (clk),
      .rst_warn             (rst_warn),
      .fetch_stage_row_valid(fetch_recon_row_valid),
      .fetch_stage_row      (fetch_recon_row),
      .stage_copy_read      (copy_read),
      .stage_copy_read_entry(token.ctu_buf),
      .stage_copy_read_addr (copy_read_addr),
      .copy_stage_samples   (copy_samples),
      .stage_copy_left_read (1'b0),
      .stage_copy_left_entry('0),
      .stage_copy_left_row  ('0),
      .copy_stage_left      (copy_left)
  );

  // MIP TABLE COPY
  // The luma lane's 4x4 loop and TU engine share the port at counts that never meet.
  logic                                                                     luma_top_table_read;
  logic [                       bly_xform_pkg::MIP_ROW_ADDR_W-1:0]          luma_top_table_row;
  logic [bly_xform_pkg::MIP_ROW_BYTES-1:0][bly_xform_pkg::MIP_WEIGHT_W-1:0] mip_weights;

  bly_mip_table u_mip_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_warn           (rst_warn),
      .ctrl_mip_wr_prepare(ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid  (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr   (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data   (ctrl_mip_wr_data),
      .pred_table_read    (luma_top_table_read),
      .pred_table_row     (luma_top_table_row),
      .table_pred_weights (mip_weights)
  );

  // LANES
  bly_sample_t    [        CTU_SIZE-1:0] luma_top_bottom;
  bly_sample_t    [        CTU_SIZE-1:0] luma_top_right;
  bly_sample_t    [ CTU_CHROMA_SIZE-1:0] chroma_top_bottom_cb;
  bly_sample_t    [ CTU_CHROMA_SIZE-1:0] chroma_top_bottom_cr;
  bly_sample_t    [ CTU_CHROMA_SIZE-1:0] chroma_top_right_cb;
  bly_sample_t    [ CTU_CHROMA_SIZE-1:0] chroma_top_right_cr;
  bly_sample_t    [FALLBACK_OFFSETS-1:0] fallback_top_flat;
  logic                                  luma_top_level_valid;
  bly_level_row_t                        luma_top_level_row;
  logic                                  luma_top_tu_valid;
  bly_tu_desc_t                          luma_top_tu;
  logic                                  chroma_top_level_valid;
  bly_level_row_t                        chroma_top_level_row;
  logic                                  chroma_top_tu_valid;
  bly_tu_desc_t                          chroma_top_tu;
  logic                                  luma_check_issue;
  logic                                  luma_check_engine_busy;
  logic                                  luma_check_rows_pending;
  logic                                  luma_check_stall;
  logic                                  luma_check_overflow;
  logic                                  luma_check_loop_prepare;
  bly_luma_mode_t                        luma_check_prep_mode;
  logic                                  luma_check_loop_table;
  logic                                  luma_check_engine_table;
  logic                                  luma_check_loop_issue;
  bly_luma_mode_t                        luma_check_loop_mode;
  logic                                  luma_check_loop_level;
  logic                                  luma_check_loop_done;
  logic                                  chroma_check_issue;
  logic                                  chroma_check_engine_busy;
  logic                                  chroma_check_trellis_busy;
  logic                                  chroma_check_rows_pending;
  logic                                  chroma_check_stall;
  logic                                  chroma_check_overflow;

  bly_recon_luma u_luma (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rst_warn               (rst_warn),
      .top_luma_busy          (busy),
      .top_luma_count         (count),
      .top_luma_token         (token),
      .top_luma_depth         (frame_ctx.depth),
      .top_luma_mts_en        (frame_ctx.mts_en),
      .top_luma_dq_en         (frame_ctx.dq_en),
      .top_luma_rates         (rates_top_set),
      .decide_recon_decision  (decide_recon_decision),
      .nbr_recon_above        (nbr_recon_above),
      .top_luma_left          (left_luma),
      .top_luma_rows_ready    (1'b1),
      .luma_top_loop_read     (luma_top_loop_read),
      .luma_top_loop_addr     (luma_top_loop_addr),
      .luma_top_engine_read   (luma_top_engine_read),
      .luma_top_engine_addr   (luma_top_engine_addr),
      .top_luma_original      (copy_samples),
      .luma_top_table_read    (luma_top_table_read),
      .luma_top_table_row     (luma_top_table_row),
      .top_luma_table_weights (mip_weights),
      .luma_top_level_valid   (luma_top_level_valid),
      .luma_top_level_row     (luma_top_level_row),
      .luma_top_tu_valid      (luma_top_tu_valid),
      .luma_top_tu            (luma_top_tu),
      .luma_top_bottom        (luma_top_bottom),
      .luma_top_right         (luma_top_right),
      .luma_check_issue       (luma_check_issue),
      .luma_check_engine_busy (luma_check_engine_busy),
      .luma_check_rows_pending(luma_check_rows_pending),
      .luma_check_stall       (luma_check_stall),
      .luma_check_overflow    (luma_check_overflow),
      .luma_check_loop_prepare(luma_check_loop_prepare),
      .luma_check_prep_mode   (luma_check_prep_mode),
      .luma_check_loop_table  (luma_check_loop_table),
      .luma_check_engine_table(luma_check_engine_table),
      .luma_check_loop_issue  (luma_check_loop_issue),
      .luma_check_loop_mode   (luma_check_loop_mode),
      .luma_check_loop_level  (luma_check_loop_level),
      .luma_check_loop_done   (luma_check_loop_done)
  );

  bly_recon_chroma u_chroma (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_warn                 (rst_warn),
      .top_chroma_busy          (busy),
      .top_chroma_count         (count),
      .top_chroma_token         (token),
      .top_chroma_depth         (frame_ctx.depth),
      .top_chroma_420           (frame_ctx.chroma_420),
      .top_chroma_dq_en         (frame_ctx.dq_en),
      .top_chroma_rates         (rates_top_set),
      .decide_recon_decision    (decide_recon_decision),
      .nbr_recon_above          (nbr_recon_above),
      .top_chroma_left_cb       (left_cb),
      .top_chroma_left_cr       (left_cr),
      .top_chroma_rows_ready    (!luma_top_level_valid),
      .chroma_top_read          (chroma_top_read),
      .chroma_top_addr          (chroma_top_addr),
      .top_chroma_original      (copy_samples),
      .chroma_top_level_valid   (chroma_top_level_valid),
      .chroma_top_level_row     (chroma_top_level_row),
      .chroma_top_tu_valid      (chroma_top_tu_valid),
      .chroma_top_tu            (chroma_top_tu),
      .chroma_top_bottom_cb     (chroma_top_bottom_cb),
      .chroma_top_bottom_cr     (chroma_top_bottom_cr),
      .chroma_top_right_cb      (chroma_top_right_cb),
      .chroma_top_right_cr      (chroma_top_right_cr),
      .chroma_check_issue       (chroma_check_issue),
      .chroma_check_engine_busy (chroma_check_engine_busy),
      .chroma_check_trellis_busy(chroma_check_trellis_busy),
      .chroma_check_rows_pending(chroma_check_rows_pending),
      .chroma_check_stall       (chroma_check_stall),
      .chroma_check_overflow    (chroma_check_overflow)
  );

  bly_recon_fallback u_fallback (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .top_fallback_busy           (busy),
      .top_fallback_count          (count),
      .top_fallback_depth          (frame_ctx.depth),
      .top_fallback_chroma_420     (frame_ctx.chroma_420),
      .top_fallback_above_available(token.above_available),
      .top_fallback_left_available (token.left_available),
      .fallback_top_read           (fallback_top_read),
      .fallback_top_addr           (fallback_top_addr),
      .top_fallback_original       (copy_samples),
      .nbr_recon_above             (nbr_recon_above),
      .top_fallback_left_luma      (left_luma),
      .top_fallback_left_cb        (left_cb),
      .top_fallback_left_cr        (left_cr),
      .recon_ec_fallback_valid     (recon_ec_fallback_valid),
      .recon_ec_fallback           (recon_ec_fallback),
      .fallback_top_flat           (fallback_top_flat)
  );

  // LEVEL ROWS
  // Luma owns the port whenever both lanes have a row, and chroma rows wait in their own queue.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recon_ec_level_valid <= 1'b0;
    end else begin
      recon_ec_level_valid <= luma_top_level_valid || chroma_top_level_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (luma_top_level_valid) recon_ec_level_row <= luma_top_level_row;
    else if (chroma_top_level_valid) recon_ec_level_row <= chroma_top_level_row;
  end

  // TU NOTICES
  // Notices follow the coding order: Cb, Cr, then luma in z-order. Luma TUs that complete before
  // Cr is announced wait in a small queue.
  localparam int NOTICE_DEPTH = 8;
  localparam int NOTICE_POINTER_W = $clog2(NOTICE_DEPTH);

  bly_tu_desc_t [    NOTICE_DEPTH-1:0] notice_queue;
  logic         [NOTICE_POINTER_W-1:0] notice_write_pointer;
  logic         [NOTICE_POINTER_W-1:0] notice_read_pointer;
  logic         [  NOTICE_POINTER_W:0] notice_fill;
  logic         [                 1:0] chroma_notices;
  logic                                chroma_complete;
  logic                                notice_pop;
  logic                                notice_overflow;

  assign chroma_complete = !frame_ctx.chroma_420 || (chroma_notices == 2'd2);
  assign notice_pop = chroma_complete && !chroma_top_tu_valid && (notice_fill != '0);
  assign notice_overflow = luma_top_tu_valid && !notice_pop &&
      (notice_fill == (NOTICE_POINTER_W + 1)'(NOTICE_DEPTH));

  always_ff @(posedge clk) begin
    if (luma_top_tu_valid) notice_queue[notice_write_pointer] <= luma_top_tu;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      notice_write_pointer <= '0;
      notice_read_pointer  <= '0;
      notice_fill          <= '0;
      chroma_notices       <= '0;
      recon_ec_tu_valid    <= 1'b0;
    end else begin
      if (luma_top_tu_valid) notice_write_pointer <= notice_write_pointer + 1'b1;
      if (notice_pop) notice_read_pointer <= notice_read_pointer + 1'b1;
      notice_fill <= notice_fill + (NOTICE_POINTER_W + 1)'(luma_top_tu_valid) -
          (NOTICE_POINTER_W + 1)'(notice_pop);
      if (seq_recon_slot.start) chroma_notices <= '0;
      else if (chroma_top_tu_valid) chroma_notices <= chroma_notices + 2'd1;
      recon_ec_tu_valid <= chroma_top_tu_valid || notice_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (chroma_top_tu_valid) recon_ec_tu <= chroma_top_tu;
    else if (notice_pop) recon_ec_tu <= notice_queue[notice_read_pointer];
  end

  // COMMIT
  // The boundary registers hold the bottom row and the right column of the normal reconstruction,
  // and the fallback reconstruction is flat in each 8x8 block.
  logic commit_fallback;

  assign commit_fallback = ec_recon_commit.fallback;

  always_ff @(posedge clk) begin
    if (commit_now) begin
      for (int y = 0; y < CTU_SIZE; y++) begin
        left_luma[y] <= commit_fallback ? fallback_top_flat[2*(y/CTU_CHROMA_SIZE)+1]
                                        : luma_top_right[y];
      end
      for (int x = 0; x < CTU_SIZE; x++) begin
        recon_nbr_bottom.luma[x] <= commit_fallback ? fallback_top_flat[2+x/CTU_CHROMA_SIZE]
                                                    : luma_top_bottom[x];
      end
      for (int i = 0; i < CTU_CHROMA_SIZE; i++) begin
        left_cb[i] <= commit_fallback ? fallback_top_flat[CB_BLOCK] : chroma_top_right_cb[i];
        left_cr[i] <= commit_fallback ? fallback_top_flat[CR_BLOCK] : chroma_top_right_cr[i];
        recon_nbr_bottom.cb[i] <= commit_fallback ? fallback_top_flat[CB_BLOCK]
                                                  : chroma_top_bottom_cb[i];
        recon_nbr_bottom.cr[i] <= commit_fallback ? fallback_top_flat[CR_BLOCK]
                                                  : chroma_top_bottom_cr[i];
      end
      recon_nbr_bottom_col <= token.col;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) recon_nbr_bottom_valid <= 1'b0;
    else recon_nbr_bottom_valid <= commit_now;
  end

  // The commit record also goes to rate control, and the checker reads the lane flags.
  logic unused;
  assign unused = ^{ec_recon_commit, frame_ctx, copy_left, luma_check_issue, luma_check_engine_busy,
                    luma_check_rows_pending, luma_check_stall, luma_check_overflow,
                    luma_check_loop_prepare, luma_check_prep_mode,
                    luma_check_loop_table, luma_check_engine_table,
                    luma_check_loop_issue, luma_check_loop_mode, luma_check_loop_level,
                    luma_check_loop_done,
                    chroma_check_issue, chroma_check_engine_busy, chroma_check_trellis_busy,
                    chroma_check_rows_pending,
                    chroma_check_stall, chroma_check_overflow, notice_overflow,
                    ec_recon_commit_valid, rates_top_valid, rates_top_set};

endmodule
