// RD decision of one CTU per slot: partition, modes and transforms for reconstruct.
module bly_decide_stage
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only some fields of the slot and the frame contexts are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t              seq_decide_slot,
    input bly_frame_ctx_t   [1:0] ctrl_all_frame_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input bly_above_t             nbr_decide_above,
    input bly_ctx_states_t        ec_decide_ctx_states,

    // CTU rows from fetch into the stage's own copy
    input logic         fetch_decide_row_valid,
    input bly_ctu_row_t fetch_decide_row,

    input logic                  ctrl_mip_wr_prepare,
    input logic                  ctrl_mip_wr_valid,
    input logic [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    input logic [          31:0] ctrl_mip_wr_data,

    // candidate lists from search, block b at search count CAND_WRITE_COUNT + b
    input logic                                      search_decide_cand_valid,
    input logic             [      BLOCK_ID_W-1:0]   search_decide_cand_block,
    input bly_cand_list_t                            search_decide_cand_list,
    input bly_chroma_mode_e [ CANDS_PER_BLOCK-1:0]   search_decide_cand_chroma,

    output bly_decision_t decide_recon_decision
);

  localparam int HANDOFF_COUNT = SLOT_CYCLES - 1;

  logic [SLOT_COUNT_W-1:0] count;
  logic slot_active;
  logic slot_start;
  bly_depth_e frame_depth;
  logic frame_chroma_420;
  logic frame_dq_en;
  logic frame_mts_en;

  assign count = seq_decide_slot.count;
  assign slot_active = seq_decide_slot.busy;
  assign slot_start = slot_active && count == '0;
  assign frame_depth = ctrl_all_frame_ctx[seq_decide_slot.token.ctx].depth;
  assign frame_chroma_420 = ctrl_all_frame_ctx[seq_decide_slot.token.ctx].chroma_420;
  assign frame_dq_en = ctrl_all_frame_ctx[seq_decide_slot.token.ctx].dq_en;
  assign frame_mts_en = ctrl_all_frame_ctx[seq_decide_slot.token.ctx].mts_en;

  // CTU COPY
  // References are read at counts 0 to 5 and original beats from count 32, so the two readers
  // never meet on the port.
  logic predict_copy_read;
  bly_plane_addr_t predict_copy_addr;
  logic residual_copy_read;
  bly_plane_addr_t residual_copy_addr;
  bly_sample_t [PLANE_LANES-1:0] copy_samples;
  logic predict_copy_left_read;
  logic [PLANE_ROW_W-1:0] predict_copy_left_row;
  bly_sample_t [1:0] copy_left;

  bly_ctu_copy u_copy (
      .clk                  (clk),
      .rst_warn             (rst_warn),
      .fetch_stage_row_valid(fetch_decide_row_valid),
      .fetch_stage_row      (fetch_decide_row),
      .stage_copy_read      (predict_copy_read || residual_copy_read),
      .stage_copy_read_entry(seq_decide_slot.token.ctu_buf),
      .stage_copy_read_addr (predict_copy_read ? predict_copy_addr : residual_copy_addr),
      .copy_stage_samples   (copy_samples),
      .stage_copy_left_read (predict_copy_left_read),
      .stage_copy_left_entry(seq_decide_slot.token.ctu_buf),
      .stage_copy_left_row  (predict_copy_left_row),
      .copy_stage_left      (copy_left)
  );

  // CANDIDATE BUFFER
  logic predict_cand_read;
  logic [BLOCK_ID_W-1:0] predict_cand_block;
  bly_cand_list_t cand_list;
  // The subset decides chroma from the first candidate alone.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] cand_chroma;
  /* verilator lint_on UNUSEDSIGNAL */
  logic cand_write_half;
  logic cand_read_half;

  bly_cand_buffer u_cand_buffer (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_warn                 (rst_warn),
      .search_decide_cand_valid (search_decide_cand_valid),
      .search_decide_cand_block (search_decide_cand_block),
      .search_decide_cand_list  (search_decide_cand_list),
      .search_decide_cand_chroma(search_decide_cand_chroma),
      .decide_slot_start        (slot_start),
      .decide_buffer_read       (predict_cand_read),
      .decide_buffer_block      (predict_cand_block),
      .buffer_decide_list       (cand_list),
      .buffer_decide_chroma     (cand_chroma),
      .write_half               (cand_write_half),
      .read_half                (cand_read_half)
  );

  // REQUESTS AND PREDICTIONS
  bly_luma_mode_t [NUM_BLOCKS-1:0] block_mode;
  logic residual_pred_read;
  logic [BEAT_INDEX_W-1:0] residual_pred_beat;
  logic [LANES-1:0][SAMPLE_W-1:0] pred_samples;
  logic [BEAT_INDEX_W:0] pred_beats_stored;
  logic request_pending;

  bly_decide_predict u_predict (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_warn              (rst_warn),
      .seq_decide_slot       (seq_decide_slot),
      .frame_depth           (frame_depth),
      .nbr_decide_above      (nbr_decide_above),
      .ctrl_mip_wr_prepare   (ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid     (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr      (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data      (ctrl_mip_wr_data),
      .predict_copy_read     (predict_copy_read),
      .predict_copy_addr     (predict_copy_addr),
      .copy_predict_samples  (copy_samples),
      .predict_copy_left_read(predict_copy_left_read),
      .predict_copy_left_row (predict_copy_left_row),
      .copy_predict_left     (copy_left),
      .predict_cand_read     (predict_cand_read),
      .predict_cand_block    (predict_cand_block),
      .cand_predict_list     (cand_list),
      .predict_block_mode    (block_mode),
      .residual_pred_read    (residual_pred_read),
      .residual_pred_beat    (residual_pred_beat),
      .pred_residual_samples (pred_samples),
      .pred_beats_stored     (pred_beats_stored),
      .request_pending       (request_pending)
  );

  // RESIDUAL AND TRANSFORMS
  logic level_valid;
  logic level_first;
  logic level_last;
  logic [1:0] level_size;
  logic signed [LANES-1:0][LEVEL_W-1:0] level_rows;
  logic [LANES-1:0][1:0] level_group;
  logic coef_valid;
  logic signed [LANES-1:0][COEF_W-1:0] coef_rows;
  logic trellis_valid;
  logic trellis_first;
  logic trellis_last;
  logic [1:0] trellis_size;
  logic signed [LANES-1:0][LEVEL_W-1:0] trellis_rows;
  logic [LANES-1:0] trellis_q1;
  logic [LANES-1:0][1:0] trellis_group;
  logic dequant_valid;
  logic dequant_last;
  logic signed [LANES-1:0][COEF_W-1:0] dequant_rows;
  logic beats_pending;

  bly_decide_residual u_residual (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .seq_decide_slot       (seq_decide_slot),
      .frame_depth           (frame_depth),
      .frame_dq_en           (frame_dq_en),
      .residual_copy_read    (residual_copy_read),
      .residual_copy_addr    (residual_copy_addr),
      .copy_residual_samples (copy_samples),
      .pred_beats_stored     (pred_beats_stored),
      .residual_pred_read    (residual_pred_read),
      .residual_pred_beat    (residual_pred_beat),
      .pred_residual_samples (pred_samples),
      .residual_coef_valid   (coef_valid),
      .residual_coef_rows    (coef_rows),
      .trellis_level_valid   (trellis_valid),
      .trellis_level_first   (trellis_first),
      .trellis_level_last    (trellis_last),
      .trellis_level_size    (trellis_size),
      .trellis_level_rows    (trellis_rows),
      .trellis_level_q1      (trellis_q1),
      .trellis_level_group   (trellis_group),
      .residual_level_valid  (level_valid),
      .residual_level_first  (level_first),
      .residual_level_last   (level_last),
      .residual_level_size   (level_size),
      .residual_level_rows   (level_rows),
      .residual_level_group  (level_group),
      .residual_dequant_valid(dequant_valid),
      .residual_dequant_last (dequant_last),
      .residual_dequant_rows (dequant_rows),
      .beats_pending         (beats_pending)
  );

  // DEPENDENT QUANTIZATION
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BEAT_INDEX_W:0] trellis_beats_written;
  logic [TRELLIS_FEEDS-1:0][4:0] trellis_tus_started;
  logic [TRELLIS_FEEDS-1:0][4:0] trellis_tus_done;
  logic trellis_rates_ready;
  logic [TRELLIS_FEEDS-1:0] trellis_start;
  logic [TRELLIS_FEEDS-1:0] trellis_start_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_decide_trellis u_trellis (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rst_warn            (rst_warn),
      .slot_count          (count),
      .slot_active         (slot_active),
      .dq_en               (frame_dq_en),
      .tu_qp               (seq_decide_slot.token.qp),
      .frame_depth         (frame_depth),
      .ec_decide_ctx_states(ec_decide_ctx_states),
      .coef_trellis_valid  (coef_valid),
      .coef_trellis_rows   (coef_rows),
      .trellis_level_valid (trellis_valid),
      .trellis_level_first (trellis_first),
      .trellis_level_last  (trellis_last),
      .trellis_level_size  (trellis_size),
      .trellis_level_rows  (trellis_rows),
      .trellis_level_q1    (trellis_q1),
      .trellis_level_group (trellis_group),
      .coef_beats_written  (trellis_beats_written),
      .feed_tus_started    (trellis_tus_started),
      .feed_tus_done       (trellis_tus_done),
      .rates_ready         (trellis_rates_ready),
      .feed_start          (trellis_start),
      .feed_start_ready    (trellis_start_ready)
  );

  // DISTORTION
  logic tu_distortion_valid;
  logic [DIST_W-1:0] tu_distortion;

  bly_decide_distortion u_distortion (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_warn              (rst_warn),
      .slot_start            (slot_start),
      .residual_coef_valid   (coef_valid),
      .residual_coef_rows    (coef_rows),
      .residual_dequant_valid(dequant_valid),
      .residual_dequant_last (dequant_last),
      .residual_dequant_rows (dequant_rows),
      .distortion_cost_valid (tu_distortion_valid),
      .distortion_cost_value (tu_distortion)
  );

  // RATE
  logic [DQ_STATE_GROUPS-1:0][LUMA_CLASSES-1:0][LEVEL_CLASSES-1:0][RHO_W-1:0] rho0;
  logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] cost_sig0;
  logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] cost_sig1;
  logic [2:0][BIN_COST_W-1:0] cost_cbf0;
  logic [2:0][BIN_COST_W-1:0] cost_cbf1;
  logic tu_rate_valid;
  logic [RATE_W-1:0] tu_rate;

  bly_decide_rate u_rate (
      .clk             (clk),
      .rst_n           (rst_n),
      .table_rate_rho0 (rho0),
      .table_rate_sig0 (cost_sig0),
      .table_rate_sig1 (cost_sig1),
      .table_rate_cbf0 (cost_cbf0),
      .table_rate_cbf1 (cost_cbf1),
      .frame_mts_en    (frame_mts_en),
      .quant_rate_valid(level_valid),
      .quant_rate_first(level_first),
      .quant_rate_last (level_last),
      .quant_rate_size (level_size),
      .quant_rate_level(level_rows),
      .quant_rate_group(level_group),
      .rate_stage_valid(tu_rate_valid),
      .rate_stage_rate (tu_rate)
  );

  // COSTS AND PARTITION
  logic [BLOCK_ID_W:0] tus_rated;
  logic [BLOCK_ID_W:0] tus_measured;
  bly_decision_t decision;

  bly_decide_cost u_cost (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rst_warn             (rst_warn),
      .seq_decide_slot      (seq_decide_slot),
      .ec_decide_ctx_states (ec_decide_ctx_states),
      .frame_depth          (frame_depth),
      .cost_rate_rho0       (rho0),
      .cost_rate_sig0       (cost_sig0),
      .cost_rate_sig1       (cost_sig1),
      .cost_rate_cbf0       (cost_cbf0),
      .cost_rate_cbf1       (cost_cbf1),
      .rate_cost_valid      (tu_rate_valid),
      .rate_cost_value      (tu_rate),
      .distortion_cost_valid(tu_distortion_valid),
      .distortion_cost_value(tu_distortion),
      .predict_block_mode   (block_mode),
      .cand_chroma_mode     (cand_chroma[0]),
      .frame_chroma_420     (frame_chroma_420),
      .tus_rated            (tus_rated),
      .tus_measured         (tus_measured),
      .decision             (decision)
  );

  // DECISION BUFFER
  bly_decision_buffer u_decision_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .decide_buffer_valid   (slot_active && count == SLOT_COUNT_W'(HANDOFF_COUNT)),
      .decide_buffer_decision(decision),
      .decide_recon_decision (decide_recon_decision)
  );

endmodule
