// Entropy front end of the reconstruct slot: levels, binarization, bound, commit and bin buffer writes.
module bly_ec_front
  import bly_pkg::*;
  import bly_ec_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  bly_slot_t                                          seq_recon_slot,
    input  bly_frame_ctx_t  [               1:0]               ctrl_all_frame_ctx,
    input  bly_decision_t                                      decide_recon_decision,
    input  logic                                               recon_ec_level_valid,
    input  bly_level_row_t                                     recon_ec_level_row,
    input  logic                                               recon_ec_tu_valid,
    input  bly_tu_desc_t                                       recon_ec_tu,
    input  logic                                               recon_ec_fallback_valid,
    input  bly_fallback_t                                      recon_ec_fallback,
    input  logic                                               code_rc_bits_valid,
    input  logic            [        BITS_W-1:0]               code_rc_bits,
    input  bly_ctx_states_t                                    store_front_states,
    output logic                                               ec_recon_commit_valid,
    output bly_commit_t                                        ec_recon_commit,
    output logic                                               front_code_wr_valid,
    output logic            [BIN_BUF_ADDR_W-1:0]               front_code_wr_addr,
    output ec_group_word_t                                     front_code_wr_word,
    output ec_handoff_t                                        front_code_handoff,
    output logic                                               front_store_commit_valid,
    output logic                                               front_store_fallback,
    output logic            [ UNIT_CTX_BINS-1:0]               front_store_count_valid,
    output logic            [ UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] front_store_count_id,
    output logic            [ UNIT_CTX_BINS-1:0]               front_store_count_bin,
    output bly_events_t                                        ec_ctrl_events
);

  // Only the coding fields of the frame context are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           slot_start;

  assign frame      = ctrl_all_frame_ctx[seq_recon_slot.token.ctx];
  assign slot_start = seq_recon_slot.start && seq_recon_slot.busy;

  // COEFFICIENT BUFFER
  bly_comp_e                                                     binarizer_coef_comp;
  logic        [              1:0]                               binarizer_coef_group_x;
  logic        [              1:0]                               binarizer_coef_group_y;
  logic                                                          binarizer_coef_read;
  logic        [              1:0]                               binarizer_coef_read_group_x;
  logic        [              1:0]                               binarizer_coef_read_group_y;
  logic                                                          binarizer_coef_tu_start;
  logic                                                          binarizer_coef_take;
  logic signed [  WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] coef_binarizer_window;
  logic        [              3:0]                               coef_binarizer_last_pos;
  logic        [  GROUPS_LUMA-1:0]                               coef_binarizer_luma_nonzero;
  logic        [GROUPS_CHROMA-1:0]                               coef_binarizer_cb_nonzero;
  logic        [GROUPS_CHROMA-1:0]                               coef_binarizer_cr_nonzero;

  bly_ec_coef_buf u_coef_buf (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_start                 (slot_start),
      .recon_ec_level_valid       (recon_ec_level_valid),
      .recon_ec_level_row         (recon_ec_level_row),
      .binarizer_coef_read        (binarizer_coef_read),
      .binarizer_coef_read_comp   (binarizer_coef_comp),
      .binarizer_coef_read_group_x(binarizer_coef_read_group_x),
      .binarizer_coef_read_group_y(binarizer_coef_read_group_y),
      .binarizer_coef_tu_start    (binarizer_coef_tu_start),
      .binarizer_coef_take        (binarizer_coef_take),
      .window_comp                (binarizer_coef_comp),
      .window_group_x             (binarizer_coef_group_x),
      .window_group_y             (binarizer_coef_group_y),
      .window_level               (coef_binarizer_window),
      .window_last_pos            (coef_binarizer_last_pos),
      .luma_group_nonzero         (coef_binarizer_luma_nonzero),
      .cb_group_nonzero           (coef_binarizer_cb_nonzero),
      .cr_group_nonzero           (coef_binarizer_cr_nonzero)
  );

  // BINARIZER
  logic                       binarizer_grouper_valid;
  ec_unit_t                   binarizer_grouper_unit;
  logic                       binarizer_grouper_done;
  logic     [CTX_COUNT_W-1:0] binarizer_commit_ctx_bins;

  bly_ec_binarizer u_binarizer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .seq_recon_slot             (seq_recon_slot),
      .frame_chroma_420           (frame.chroma_420),
      .frame_mip_en               (frame.mip_en),
      .frame_mts_en               (frame.mts_en),
      .frame_dq_en                (frame.dq_en),
      .decide_recon_decision      (decide_recon_decision),
      .recon_ec_tu_valid          (recon_ec_tu_valid),
      .recon_ec_tu                (recon_ec_tu),
      .commit_binarizer_valid     (ec_recon_commit_valid),
      .commit_binarizer_fallback  (ec_recon_commit.fallback),
      .binarizer_coef_comp        (binarizer_coef_comp),
      .binarizer_coef_group_x     (binarizer_coef_group_x),
      .binarizer_coef_group_y     (binarizer_coef_group_y),
      .binarizer_coef_read        (binarizer_coef_read),
      .binarizer_coef_read_group_x(binarizer_coef_read_group_x),
      .binarizer_coef_read_group_y(binarizer_coef_read_group_y),
      .binarizer_coef_tu_start    (binarizer_coef_tu_start),
      .binarizer_coef_take        (binarizer_coef_take),
      .coef_binarizer_window      (coef_binarizer_window),
      .coef_binarizer_last_pos    (coef_binarizer_last_pos),
      .coef_binarizer_luma_nonzero(coef_binarizer_luma_nonzero),
      .coef_binarizer_cb_nonzero  (coef_binarizer_cb_nonzero),
      .coef_binarizer_cr_nonzero  (coef_binarizer_cr_nonzero),
      .binarizer_grouper_valid    (binarizer_grouper_valid),
      .binarizer_grouper_unit     (binarizer_grouper_unit),
      .binarizer_grouper_done     (binarizer_grouper_done),
      .binarizer_commit_ctx_bins  (binarizer_commit_ctx_bins)
  );

  // GROUPER
  logic                                commit_slot_half;
  logic                                commit_write_enable;
  logic                                grouper_buffer_wr_valid;
  logic           [BIN_BUF_ADDR_W-1:0] grouper_buffer_wr_addr;
  ec_group_word_t                      grouper_buffer_wr_word;
  logic           [ GROUP_COUNT_W-1:0] grouper_commit_groups;
  logic                                grouper_commit_overflow;
  logic           [   BOUND_SUM_W-1:0] grouper_commit_bound_sum;
  logic           [        BITS_W-1:0] grouper_commit_bypass_bins;
  logic                                grouper_commit_done;

  bly_ec_grouper u_grouper (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .slot_start                (slot_start),
      .slot_half                 (commit_slot_half),
      .write_enable              (commit_write_enable),
      .store_front_states        (store_front_states),
      .binarizer_grouper_valid   (binarizer_grouper_valid),
      .binarizer_grouper_unit    (binarizer_grouper_unit),
      .binarizer_grouper_done    (binarizer_grouper_done),
      .grouper_buffer_wr_valid   (grouper_buffer_wr_valid),
      .grouper_buffer_wr_addr    (grouper_buffer_wr_addr),
      .grouper_buffer_wr_word    (grouper_buffer_wr_word),
      .grouper_commit_groups     (grouper_commit_groups),
      .grouper_commit_overflow   (grouper_commit_overflow),
      .grouper_commit_bound_sum  (grouper_commit_bound_sum),
      .grouper_commit_bypass_bins(grouper_commit_bypass_bins),
      .grouper_commit_done       (grouper_commit_done),
      .front_store_count_valid   (front_store_count_valid),
      .front_store_count_id      (front_store_count_id),
      .front_store_count_bin     (front_store_count_bin)
  );

  // COMMIT
  logic                                commit_buffer_wr_valid;
  logic           [BIN_BUF_ADDR_W-1:0] commit_buffer_wr_addr;
  ec_group_word_t                      commit_buffer_wr_word;

  bly_ec_commit u_commit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .seq_recon_slot            (seq_recon_slot),
      .frame_ctu_cols            (frame.ctu_cols),
      .frame_bpp16               (frame.bpp16),
      .frame_chroma_420          (frame.chroma_420),
      .grouper_commit_groups     (grouper_commit_groups),
      .grouper_commit_overflow   (grouper_commit_overflow),
      .grouper_commit_bound_sum  (grouper_commit_bound_sum),
      .grouper_commit_bypass_bins(grouper_commit_bypass_bins),
      .grouper_commit_done       (grouper_commit_done),
      .binarizer_commit_ctx_bins (binarizer_commit_ctx_bins),
      .recon_ec_fallback_valid   (recon_ec_fallback_valid),
      .recon_ec_fallback         (recon_ec_fallback),
      .code_rc_bits_valid        (code_rc_bits_valid),
      .code_rc_bits              (code_rc_bits),
      .commit_slot_half          (commit_slot_half),
      .commit_write_enable       (commit_write_enable),
      .ec_recon_commit_valid     (ec_recon_commit_valid),
      .ec_recon_commit           (ec_recon_commit),
      .commit_buffer_wr_valid    (commit_buffer_wr_valid),
      .commit_buffer_wr_addr     (commit_buffer_wr_addr),
      .commit_buffer_wr_word     (commit_buffer_wr_word),
      .front_code_handoff        (front_code_handoff)
  );

  // BIN BUFFER WRITE PORT
  assign front_code_wr_valid = commit_buffer_wr_valid || grouper_buffer_wr_valid;
  assign front_code_wr_addr  = commit_buffer_wr_valid ? commit_buffer_wr_addr : grouper_buffer_wr_addr;
  assign front_code_wr_word  = commit_buffer_wr_valid ? commit_buffer_wr_word : grouper_buffer_wr_word;

  // STORE AND EVENTS
  assign front_store_commit_valid = ec_recon_commit_valid;
  assign front_store_fallback = ec_recon_commit.fallback;

  always_comb begin
    ec_ctrl_events              = '0;
    ec_ctrl_events.ctu_fallback = ec_recon_commit_valid && ec_recon_commit.fallback;
  end

endmodule
