// Reconstruct stage: closed-loop coding of one CTU per slot and the commit hand-off.
module bly_recon_stage
  import bly_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  bly_slot_t                                 seq_recon_slot,
    input  bly_frame_ctx_t   [                   1:0] ctrl_all_frame_ctx,
    input  bly_ctu_samples_t                          ctubuf_recon_entry,
    input  bly_above_t                                nbr_recon_above,
    input  bly_decision_t                             decide_recon_decision,
    input  logic                                      ec_recon_commit_valid,
    input  bly_commit_t                               ec_recon_commit,
    output logic                                      recon_ec_level_valid,
    output bly_level_row_t                            recon_ec_level_row,
    output logic                                      recon_ec_tu_valid,
    output bly_tu_desc_t                              recon_ec_tu,
    output logic                                      recon_ec_fallback_valid,
    output bly_fallback_t                             recon_ec_fallback,
    output logic                                      recon_nbr_bottom_valid,
    output logic             [         CTU_COL_W-1:0] recon_nbr_bottom_col,
    output bly_bottom_t                               recon_nbr_bottom,
    output logic                                      recon_obs_valid,
    output bly_token_t                                recon_obs_token,
    output logic                                      recon_obs_fallback,
    output bly_sample_t      [  CTU_LUMA_SAMPLES-1:0] recon_obs_luma,
    output bly_sample_t      [CTU_CHROMA_SAMPLES-1:0] recon_obs_cb,
    output bly_sample_t      [CTU_CHROMA_SAMPLES-1:0] recon_obs_cr
);

  localparam int LUMA_BLOCK_SIZE = CTU_CHROMA_SIZE;  // fallback block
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

  // COMMITTED LEFT COLUMN
  bly_sample_t    [          CTU_SIZE-1:0] left_luma;
  bly_sample_t    [   CTU_CHROMA_SIZE-1:0] left_cb;
  bly_sample_t    [   CTU_CHROMA_SIZE-1:0] left_cr;

  // LANES
  bly_sample_t    [  CTU_LUMA_SAMPLES-1:0] luma_top_recon;
  bly_sample_t    [CTU_CHROMA_SAMPLES-1:0] chroma_top_cb;
  bly_sample_t    [CTU_CHROMA_SAMPLES-1:0] chroma_top_cr;
  bly_sample_t    [  FALLBACK_OFFSETS-1:0] fallback_top_flat;
  logic                                    luma_top_level_valid;
  bly_level_row_t                          luma_top_level_row;
  logic                                    luma_top_tu_valid;
  bly_tu_desc_t                            luma_top_tu;
  logic                                    chroma_top_level_valid;
  bly_level_row_t                          chroma_top_level_row;
  logic                                    chroma_top_tu_valid;
  bly_tu_desc_t                            chroma_top_tu;
  logic                                    luma_check_issue;
  logic                                    luma_check_engine_busy;
  logic                                    luma_check_rows_pending;
  logic                                    luma_check_stall;
  logic                                    luma_check_overflow;
  logic                                    luma_check_loop_issue;
  logic                                    luma_check_loop_done;
  bly_luma_mode_t                          luma_check_loop_mode;
  bly_mts_t                                luma_check_loop_mts;
  logic                                    chroma_check_issue;
  logic                                    chroma_check_engine_busy;
  logic                                    chroma_check_rows_pending;
  logic                                    chroma_check_stall;
  logic                                    chroma_check_overflow;

  bly_recon_luma u_luma (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .top_luma_busy          (busy),
      .top_luma_count         (count),
      .top_luma_token         (token),
      .top_luma_depth         (frame_ctx.depth),
      .top_luma_mts_en        (frame_ctx.mts_en),
      .decide_recon_decision  (decide_recon_decision),
      .ctubuf_recon_entry     (ctubuf_recon_entry),
      .nbr_recon_above        (nbr_recon_above),
      .top_luma_left          (left_luma),
      .top_luma_rows_ready    (1'b1),
      .luma_top_level_valid   (luma_top_level_valid),
      .luma_top_level_row     (luma_top_level_row),
      .luma_top_tu_valid      (luma_top_tu_valid),
      .luma_top_tu            (luma_top_tu),
      .luma_top_recon         (luma_top_recon),
      .luma_check_issue       (luma_check_issue),
      .luma_check_engine_busy (luma_check_engine_busy),
      .luma_check_rows_pending(luma_check_rows_pending),
      .luma_check_stall       (luma_check_stall),
      .luma_check_overflow    (luma_check_overflow),
      .luma_check_loop_issue  (luma_check_loop_issue),
      .luma_check_loop_done   (luma_check_loop_done),
      .luma_check_loop_mode   (luma_check_loop_mode),
      .luma_check_loop_mts    (luma_check_loop_mts)
  );

  bly_recon_chroma u_chroma (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .top_chroma_busy          (busy),
      .top_chroma_count         (count),
      .top_chroma_token         (token),
      .top_chroma_depth         (frame_ctx.depth),
      .top_chroma_420           (frame_ctx.chroma_420),
      .decide_recon_decision    (decide_recon_decision),
      .ctubuf_recon_entry       (ctubuf_recon_entry),
      .nbr_recon_above          (nbr_recon_above),
      .top_chroma_left_cb       (left_cb),
      .top_chroma_left_cr       (left_cr),
      .top_chroma_rows_ready    (!luma_top_level_valid),
      .chroma_top_level_valid   (chroma_top_level_valid),
      .chroma_top_level_row     (chroma_top_level_row),
      .chroma_top_tu_valid      (chroma_top_tu_valid),
      .chroma_top_tu            (chroma_top_tu),
      .chroma_top_cb            (chroma_top_cb),
      .chroma_top_cr            (chroma_top_cr),
      .chroma_check_issue       (chroma_check_issue),
      .chroma_check_engine_busy (chroma_check_engine_busy),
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
      .ctubuf_recon_entry          (ctubuf_recon_entry),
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
  bly_sample_t [  CTU_LUMA_SAMPLES-1:0] flat_luma;
  bly_sample_t [CTU_CHROMA_SAMPLES-1:0] flat_cb;
  bly_sample_t [CTU_CHROMA_SAMPLES-1:0] flat_cr;
  logic                                 commit_fallback;

  always_comb begin
    for (int y = 0; y < CTU_SIZE; y++) begin
      for (int x = 0; x < CTU_SIZE; x++) begin
        flat_luma[y*CTU_SIZE+x] = fallback_top_flat[(y/LUMA_BLOCK_SIZE)*2+(x/LUMA_BLOCK_SIZE)];
      end
    end
    for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) begin
      flat_cb[i] = fallback_top_flat[CB_BLOCK];
      flat_cr[i] = fallback_top_flat[CR_BLOCK];
    end
  end

  assign commit_fallback = ec_recon_commit.fallback;

  always_ff @(posedge clk) begin
    if (commit_now) begin
      for (int y = 0; y < CTU_SIZE; y++) begin
        left_luma[y] <= commit_fallback ? flat_luma[y*CTU_SIZE+CTU_SIZE-1]
                                        : luma_top_recon[y*CTU_SIZE+CTU_SIZE-1];
      end
      for (int y = 0; y < CTU_CHROMA_SIZE; y++) begin
        left_cb[y] <= commit_fallback ? flat_cb[y*CTU_CHROMA_SIZE+CTU_CHROMA_SIZE-1]
                                      : chroma_top_cb[y*CTU_CHROMA_SIZE+CTU_CHROMA_SIZE-1];
        left_cr[y] <= commit_fallback ? flat_cr[y*CTU_CHROMA_SIZE+CTU_CHROMA_SIZE-1]
                                      : chroma_top_cr[y*CTU_CHROMA_SIZE+CTU_CHROMA_SIZE-1];
      end
      for (int x = 0; x < CTU_SIZE; x++) begin
        recon_nbr_bottom.luma[x] <= commit_fallback
            ? flat_luma[(CTU_SIZE-1)*CTU_SIZE+x] : luma_top_recon[(CTU_SIZE-1)*CTU_SIZE+x];
      end
      for (int x = 0; x < CTU_CHROMA_SIZE; x++) begin
        recon_nbr_bottom.cb[x] <= commit_fallback
            ? flat_cb[(CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x]
            : chroma_top_cb[(CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x];
        recon_nbr_bottom.cr[x] <= commit_fallback
            ? flat_cr[(CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x]
            : chroma_top_cr[(CTU_CHROMA_SIZE-1)*CTU_CHROMA_SIZE+x];
      end
      recon_nbr_bottom_col <= token.col;
      recon_obs_token      <= token;
      recon_obs_fallback   <= commit_fallback;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recon_nbr_bottom_valid <= 1'b0;
      recon_obs_valid        <= 1'b0;
    end else begin
      recon_nbr_bottom_valid <= commit_now;
      recon_obs_valid        <= commit_now;
    end
  end

  // OBSERVATION PORT
  // The lanes hold the CTU until the next slot reaches its first TU, so the port reads them in
  // place one cycle after the commit instead of keeping a copy.
  assign recon_obs_luma = recon_obs_fallback ? flat_luma : luma_top_recon;
  assign recon_obs_cb   = recon_obs_fallback ? flat_cb : chroma_top_cb;
  assign recon_obs_cr   = recon_obs_fallback ? flat_cr : chroma_top_cr;

  // The commit record also goes to rate control, and the checker reads the lane flags.
  logic unused;
  assign unused = ^{ec_recon_commit, frame_ctx, luma_check_issue, luma_check_engine_busy,
                    luma_check_rows_pending, luma_check_stall, luma_check_overflow,
                    luma_check_loop_issue, luma_check_loop_done, luma_check_loop_mode,
                    luma_check_loop_mts,
                    chroma_check_issue, chroma_check_engine_busy, chroma_check_rows_pending,
                    chroma_check_stall, chroma_check_overflow, notice_overflow,
                    ec_recon_commit_valid};

endmodule
