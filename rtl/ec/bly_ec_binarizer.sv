// Binarizer of the reconstruct slot: CTU syntax to a stream of context-coded and bypass bins.
module bly_ec_binarizer
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input bly_slot_t seq_recon_slot,
    input logic frame_chroma_420,
    input logic frame_mip_en,
    input logic frame_mts_en,
    input logic frame_dq_en,
    input bly_decision_t decide_recon_decision,
    input logic recon_ec_tu_valid,
    input bly_tu_desc_t recon_ec_tu,
    input logic commit_binarizer_valid,
    input logic commit_binarizer_fallback,
    output bly_comp_e binarizer_coef_comp,
    output logic [1:0] binarizer_coef_group_x,
    output logic [1:0] binarizer_coef_group_y,
    output logic binarizer_coef_read,
    output logic [1:0] binarizer_coef_read_group_x,
    output logic [1:0] binarizer_coef_read_group_y,
    output logic binarizer_coef_tu_start,
    output logic binarizer_coef_take,
    input logic signed [WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] coef_binarizer_window,
    input logic [3:0] coef_binarizer_last_pos,
    input logic [GROUPS_LUMA-1:0] coef_binarizer_luma_nonzero,
    input logic [GROUPS_CHROMA-1:0] coef_binarizer_cb_nonzero,
    input logic [GROUPS_CHROMA-1:0] coef_binarizer_cr_nonzero,
    output logic binarizer_grouper_valid,
    output ec_unit_t binarizer_grouper_unit,
    output logic binarizer_grouper_done,
    output logic [CTX_COUNT_W-1:0] binarizer_commit_ctx_bins
);

  // SLOT
  // Binarization runs from count 0 to COMMIT_COUNT - 2. Past count 0 the flag comes from a register
  // that takes the next count's value, which holds because the slot counter steps by one. The bin
  // output sees only that register and is cleared while it is low, so no slot input reaches the
  // bypass accumulator.
  logic slot_start;
  logic active;  // binarization stops before the commit
  logic active_after_start;

  assign slot_start = seq_recon_slot.start && seq_recon_slot.busy;
  assign active = slot_start || active_after_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_after_start <= 1'b0;
    end else begin
      active_after_start <= seq_recon_slot.busy &&
          (seq_recon_slot.count < SLOT_COUNT_W'(COMMIT_COUNT - 2));
    end
  end

  // DECISION RECORD AND CODING FLAGS
  // The record and the frame's coding flags are stable from count 0, so they are registered at the
  // slot start and every syntax step reads the copies. The first read is at count 2, and only the
  // slot start itself takes the chroma format from the port.
  bly_decision_t decision;
  logic          chroma_420;
  logic          mip_en;
  logic          mts_en;
  logic          dq_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision   <= '0;
      chroma_420 <= 1'b0;
      mip_en     <= 1'b0;
      mts_en     <= 1'b0;
      dq_en      <= 1'b0;
    end else if (slot_start) begin
      decision   <= decide_recon_decision;
      chroma_420 <= frame_chroma_420;
      mip_en     <= frame_mip_en;
      mts_en     <= frame_mts_en;
      dq_en      <= frame_dq_en;
    end
  end

  // SEQUENCER STATE
  logic                                      sequencer_setup_wait;
  logic                                      sequencer_setup_last;
  logic                                      sequencer_setup_take;
  logic      [            3:0]               cu_block;
  bly_comp_e                                 tu_comp;
  logic      [            3:0]               tu_block;
  logic                                      tu_cbf;
  logic      [            3:0]               tu_last_group;
  logic      [            3:0]               group_start;
  logic                                      group_last;
  logic                                      group_zero;
  logic      [            3:0]               tu_last_x;
  logic      [            3:0]               tu_last_y;
  logic      [            6:0]               walk_index;
  logic      [            4:0]               walk_position;
  logic      [            3:0]               group;
  logic      [            1:0]               dq_state;
  logic                                      bypass_mode;
  logic      [CTX_COUNT_W-1:0]               ctx_bins;

  // PREDICTION SYNTAX
  logic                                      cu_sequencer_qp_coded;
  code_t                                     cu_sequencer_qp_code;
  logic      [            3:0]               cu_sequencer_mode_count;
  logic      [            1:0][CTX_ID_W-1:0] cu_sequencer_mode_ctx_id;
  logic      [            1:0]               cu_sequencer_mode_ctx_bin;
  code_t                                     cu_sequencer_mode_code;
  logic      [            3:0]               cu_sequencer_next;
  logic                                      cu_sequencer_last;
  logic      [            1:0]               cu_sequencer_tu_size;
  logic      [            3:0]               cu_sequencer_tu_next;
  logic                                      cu_sequencer_tu_last;
  logic      [  RESERVE_W-1:0]               cu_sequencer_reserve;

  bly_ec_cu_syntax u_cu_syntax (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_start               (slot_start),
      .token_qp                 (seq_recon_slot.token.qp),
      .token_first_col          (seq_recon_slot.token.first_col),
      .frame_mip_en             (mip_en),
      .decide_recon_decision    (decision),
      .commit_binarizer_valid   (commit_binarizer_valid),
      .commit_binarizer_fallback(commit_binarizer_fallback),
      .sequencer_cu_block       (cu_block),
      .sequencer_cu_tu_comp     (tu_comp),
      .sequencer_cu_tu_block    (tu_block),
      .cu_sequencer_qp_coded    (cu_sequencer_qp_coded),
      .cu_sequencer_qp_code     (cu_sequencer_qp_code),
      .cu_sequencer_mode_count  (cu_sequencer_mode_count),
      .cu_sequencer_mode_ctx_id (cu_sequencer_mode_ctx_id),
      .cu_sequencer_mode_ctx_bin(cu_sequencer_mode_ctx_bin),
      .cu_sequencer_mode_code   (cu_sequencer_mode_code),
      .cu_sequencer_next        (cu_sequencer_next),
      .cu_sequencer_last        (cu_sequencer_last),
      .cu_sequencer_tu_size     (cu_sequencer_tu_size),
      .cu_sequencer_tu_next     (cu_sequencer_tu_next),
      .cu_sequencer_tu_last     (cu_sequencer_tu_last),
      .cu_sequencer_reserve     (cu_sequencer_reserve)
  );

  // TU SETUP
  logic [            1:0] tu_size;
  logic [            1:0] tu_group_x0;
  logic [            1:0] tu_group_y0;
  logic [  RESERVE_W-1:0] tu_reserve_q;
  logic [GROUPS_LUMA-1:0] tu_group_nonzero;
  logic                   setup_sequencer_ready;
  logic                   setup_sequencer_cbf;
  logic [            3:0] setup_sequencer_last_group;

  assign binarizer_coef_comp = tu_comp;

  bly_ec_tu_setup u_tu_setup (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_start                 (slot_start),
      .active                     (active),
      .recon_ec_tu_valid          (recon_ec_tu_valid),
      .recon_ec_tu                (recon_ec_tu),
      .tu_comp                    (tu_comp),
      .tu_block                   (tu_block),
      .tu_last_group              (tu_last_group),
      .group                      (group),
      .group_zero                 (group_zero),
      .sequencer_setup_wait       (sequencer_setup_wait),
      .sequencer_setup_last       (sequencer_setup_last),
      .sequencer_setup_take       (sequencer_setup_take),
      .cu_setup_tu_size           (cu_sequencer_tu_size),
      .cu_setup_reserve           (cu_sequencer_reserve),
      .coef_binarizer_luma_nonzero(coef_binarizer_luma_nonzero),
      .coef_binarizer_cb_nonzero  (coef_binarizer_cb_nonzero),
      .coef_binarizer_cr_nonzero  (coef_binarizer_cr_nonzero),
      .tu_size                    (tu_size),
      .tu_group_x0                (tu_group_x0),
      .tu_group_y0                (tu_group_y0),
      .tu_reserve_q               (tu_reserve_q),
      .tu_group_nonzero           (tu_group_nonzero),
      .setup_sequencer_ready      (setup_sequencer_ready),
      .setup_sequencer_cbf        (setup_sequencer_cbf),
      .setup_sequencer_last_group (setup_sequencer_last_group),
      .binarizer_coef_group_x     (binarizer_coef_group_x),
      .binarizer_coef_group_y     (binarizer_coef_group_y),
      .binarizer_coef_read        (binarizer_coef_read),
      .binarizer_coef_read_group_x(binarizer_coef_read_group_x),
      .binarizer_coef_read_group_y(binarizer_coef_read_group_y),
      .binarizer_coef_tu_start    (binarizer_coef_tu_start),
      .binarizer_coef_take        (binarizer_coef_take)
  );

  // TU HEAD
  logic  [              4:0]               head_sequencer_left;
  logic  [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] head_sequencer_ctx_id;
  logic  [UNIT_CTX_BINS-1:0]               head_sequencer_ctx_bin;
  logic                                    head_sequencer_suffix_valid;
  code_t                                   head_sequencer_suffix;

  bly_ec_tu_head u_tu_head (
      .tu_comp                    (tu_comp),
      .tu_size                    (tu_size),
      .tu_cbf                     (tu_cbf),
      .tu_last_x                  (tu_last_x),
      .tu_last_y                  (tu_last_y),
      .tu_mts                     (decision.mts[tu_block]),
      .frame_mts_en               (mts_en),
      .sequencer_head_index       (5'(walk_index)),
      .head_sequencer_left        (head_sequencer_left),
      .head_sequencer_ctx_id      (head_sequencer_ctx_id),
      .head_sequencer_ctx_bin     (head_sequencer_ctx_bin),
      .head_sequencer_suffix_valid(head_sequencer_suffix_valid),
      .head_sequencer_suffix      (head_sequencer_suffix)
  );

  // COEFFICIENT GROUPS
  logic                                    groups_sequencer_middle;
  logic                                    groups_sequencer_coded;
  logic                                    groups_sequencer_flag_mode;
  logic  [              1:0]               groups_sequencer_state;
  logic                                    groups_sequencer_list_coded;
  logic  [              6:0]               groups_sequencer_list_left;
  logic  [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] groups_sequencer_ctx_id;
  logic  [UNIT_CTX_BINS-1:0]               groups_sequencer_ctx_bin;
  logic                                    groups_sequencer_code_found;
  logic  [              1:0]               groups_sequencer_code_count;
  code_t [              1:0]               groups_sequencer_code;
  logic  [              4:0]               groups_sequencer_code_next;
  logic                                    groups_sequencer_code_final;

  bly_ec_group_bins u_group_bins (
      .clk                        (clk),
      .frame_dq_en                (dq_en),
      .tu_comp                    (tu_comp),
      .tu_size                    (tu_size),
      .tu_group_x0                (tu_group_x0),
      .tu_group_y0                (tu_group_y0),
      .tu_group_nonzero           (tu_group_nonzero),
      .group_last                 (group_last),
      .group_zero                 (group_zero),
      .group_start                (group_start),
      .group                      (group),
      .dq_state                   (dq_state),
      .bypass_mode                (bypass_mode),
      .ctx_bins                   (ctx_bins),
      .reserve                    (tu_reserve_q),
      .luma_nonzero               (coef_binarizer_luma_nonzero),
      .cb_nonzero                 (coef_binarizer_cb_nonzero),
      .cr_nonzero                 (coef_binarizer_cr_nonzero),
      .window                     (coef_binarizer_window),
      .sequencer_groups_take      (sequencer_setup_take),
      .sequencer_groups_index     (walk_index),
      .sequencer_groups_position  (walk_position),
      .groups_sequencer_middle    (groups_sequencer_middle),
      .groups_sequencer_coded     (groups_sequencer_coded),
      .groups_sequencer_flag_mode (groups_sequencer_flag_mode),
      .groups_sequencer_state     (groups_sequencer_state),
      .groups_sequencer_list_coded(groups_sequencer_list_coded),
      .groups_sequencer_list_left (groups_sequencer_list_left),
      .groups_sequencer_ctx_id    (groups_sequencer_ctx_id),
      .groups_sequencer_ctx_bin   (groups_sequencer_ctx_bin),
      .groups_sequencer_code_found(groups_sequencer_code_found),
      .groups_sequencer_code_count(groups_sequencer_code_count),
      .groups_sequencer_code      (groups_sequencer_code),
      .groups_sequencer_code_next (groups_sequencer_code_next),
      .groups_sequencer_code_final(groups_sequencer_code_final)
  );

  // SEQUENCER
  logic                                    output_sequencer_empty;
  logic                                    output_sequencer_room;
  logic                                    output_sequencer_list_owned;
  logic                                    sequencer_output_ctx_valid;
  logic  [              3:0]               sequencer_output_ctx_count;
  logic  [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] sequencer_output_ctx_id;
  logic  [UNIT_CTX_BINS-1:0]               sequencer_output_ctx_bin;
  logic  [              1:0]               sequencer_output_push_count;
  code_t [              1:0]               sequencer_output_push_code;
  logic                                    sequencer_output_list_push;
  logic                                    sequencer_output_list_final;
  logic                                    sequencer_done;

  bly_ec_sequencer u_sequencer (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .slot_start                 (slot_start),
      .active                     (active),
      .frame_chroma_420           (frame_chroma_420),
      .chroma_420                 (chroma_420),
      .decision                   (decision),
      .cu_sequencer_qp_coded      (cu_sequencer_qp_coded),
      .cu_sequencer_qp_code       (cu_sequencer_qp_code),
      .cu_sequencer_mode_count    (cu_sequencer_mode_count),
      .cu_sequencer_mode_ctx_id   (cu_sequencer_mode_ctx_id),
      .cu_sequencer_mode_ctx_bin  (cu_sequencer_mode_ctx_bin),
      .cu_sequencer_mode_code     (cu_sequencer_mode_code),
      .cu_sequencer_next          (cu_sequencer_next),
      .cu_sequencer_last          (cu_sequencer_last),
      .cu_sequencer_tu_next       (cu_sequencer_tu_next),
      .cu_sequencer_tu_last       (cu_sequencer_tu_last),
      .tu_size                    (tu_size),
      .setup_sequencer_ready      (setup_sequencer_ready),
      .setup_sequencer_cbf        (setup_sequencer_cbf),
      .setup_sequencer_last_group (setup_sequencer_last_group),
      .coef_binarizer_last_pos    (coef_binarizer_last_pos),
      .head_sequencer_left        (head_sequencer_left),
      .head_sequencer_ctx_id      (head_sequencer_ctx_id),
      .head_sequencer_ctx_bin     (head_sequencer_ctx_bin),
      .head_sequencer_suffix_valid(head_sequencer_suffix_valid),
      .head_sequencer_suffix      (head_sequencer_suffix),
      .groups_sequencer_middle    (groups_sequencer_middle),
      .groups_sequencer_coded     (groups_sequencer_coded),
      .groups_sequencer_flag_mode (groups_sequencer_flag_mode),
      .groups_sequencer_state     (groups_sequencer_state),
      .groups_sequencer_list_coded(groups_sequencer_list_coded),
      .groups_sequencer_list_left (groups_sequencer_list_left),
      .groups_sequencer_ctx_id    (groups_sequencer_ctx_id),
      .groups_sequencer_ctx_bin   (groups_sequencer_ctx_bin),
      .groups_sequencer_code_found(groups_sequencer_code_found),
      .groups_sequencer_code_count(groups_sequencer_code_count),
      .groups_sequencer_code      (groups_sequencer_code),
      .groups_sequencer_code_next (groups_sequencer_code_next),
      .groups_sequencer_code_final(groups_sequencer_code_final),
      .output_sequencer_empty     (output_sequencer_empty),
      .output_sequencer_room      (output_sequencer_room),
      .output_sequencer_list_owned(output_sequencer_list_owned),
      .sequencer_setup_wait       (sequencer_setup_wait),
      .sequencer_setup_last       (sequencer_setup_last),
      .sequencer_setup_take       (sequencer_setup_take),
      .cu_block                   (cu_block),
      .tu_comp                    (tu_comp),
      .tu_block                   (tu_block),
      .tu_cbf                     (tu_cbf),
      .tu_last_group              (tu_last_group),
      .group_start                (group_start),
      .group_last                 (group_last),
      .group_zero                 (group_zero),
      .tu_last_x                  (tu_last_x),
      .tu_last_y                  (tu_last_y),
      .walk_index                 (walk_index),
      .walk_position              (walk_position),
      .group                      (group),
      .dq_state                   (dq_state),
      .bypass_mode                (bypass_mode),
      .ctx_bins                   (ctx_bins),
      .sequencer_output_ctx_valid (sequencer_output_ctx_valid),
      .sequencer_output_ctx_count (sequencer_output_ctx_count),
      .sequencer_output_ctx_id    (sequencer_output_ctx_id),
      .sequencer_output_ctx_bin   (sequencer_output_ctx_bin),
      .sequencer_output_push_count(sequencer_output_push_count),
      .sequencer_output_push_code (sequencer_output_push_code),
      .sequencer_output_list_push (sequencer_output_list_push),
      .sequencer_output_list_final(sequencer_output_list_final),
      .sequencer_done             (sequencer_done)
  );

  // BIN OUTPUT
  bly_ec_bin_output u_bin_output (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .active                     (active_after_start),
      .sequencer_output_ctx_valid (sequencer_output_ctx_valid),
      .sequencer_output_ctx_count (sequencer_output_ctx_count),
      .sequencer_output_ctx_id    (sequencer_output_ctx_id),
      .sequencer_output_ctx_bin   (sequencer_output_ctx_bin),
      .sequencer_output_push_count(sequencer_output_push_count),
      .sequencer_output_push_code (sequencer_output_push_code),
      .sequencer_output_list_push (sequencer_output_list_push),
      .sequencer_output_list_final(sequencer_output_list_final),
      .output_sequencer_empty     (output_sequencer_empty),
      .output_sequencer_room      (output_sequencer_room),
      .output_sequencer_list_owned(output_sequencer_list_owned),
      .binarizer_grouper_valid    (binarizer_grouper_valid),
      .binarizer_grouper_unit     (binarizer_grouper_unit)
  );

  assign binarizer_grouper_done    = sequencer_done;
  assign binarizer_commit_ctx_bins = ctx_bins;

endmodule
