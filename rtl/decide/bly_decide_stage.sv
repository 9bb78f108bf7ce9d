// RD decision of one CTU per slot: partition, modes and transforms for reconstruct.
module bly_decide_stage
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only some fields of the slot, the frame contexts and the CTU entry are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t              seq_decide_slot,
    input bly_frame_ctx_t   [1:0] ctrl_all_frame_ctx,
    input bly_ctu_samples_t       ctubuf_decide_entry,
    input bly_above_t             nbr_decide_above,
    input bly_ctx_states_t        ec_decide_ctx_states,

    // candidate set from search, taken at the handoff
    input logic          search_decide_cand_valid,
    input bly_cand_set_t search_decide_cand,
    /* verilator lint_on UNUSEDSIGNAL */

    output bly_decision_t decide_recon_decision
);

  localparam int TUS = NUM_BLOCKS;
  localparam int TU_INDEX_W = BLOCK_ID_W;
  localparam int FWD_ISSUE_COUNT = 32;
  localparam int COST_COUNT = 300;
  localparam int PARTITION_COUNT = COST_COUNT + TUS + 6;
  localparam int DECISION_COUNT = PARTITION_COUNT + 8;
  localparam int HANDOFF_COUNT = SLOT_CYCLES - 1;
  localparam int TU_BITS_W = RATE_W + 1;

  // Fields of the frame context and candidate set for the later tools are not read yet.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t frame_ctx;
  bly_cand_set_t cand_set;
  /* verilator lint_on UNUSEDSIGNAL */
  bly_token_t token;
  logic [SLOT_COUNT_W-1:0] count;
  logic slot_active;
  logic slot_start;

  assign token = seq_decide_slot.token;
  assign count = seq_decide_slot.count;
  assign slot_active = seq_decide_slot.busy;
  assign slot_start = slot_active && count == '0;
  assign frame_ctx = ctrl_all_frame_ctx[token.ctx];

  function automatic logic at_count(input logic active, input logic [SLOT_COUNT_W-1:0] now,
                                    input int target);
    return active && int'(now) == target;
  endfunction

  // CANDIDATE BUFFER
  bly_cand_buffer u_cand_buffer (
      .clk                     (clk),
      .search_decide_cand_valid(search_decide_cand_valid),
      .search_decide_cand      (search_decide_cand),
      .buffer_decide_cand      (cand_set)
  );

  // SNAPSHOT COSTS
  logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] cost_sig0;
  logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] cost_sig1;
  logic [1:0][BIN_COST_W-1:0] cost_gt1;
  logic [1:0][BIN_COST_W-1:0] cost_par;
  logic [1:0][BIN_COST_W-1:0] cost_gt3;
  logic [2:0][BIN_COST_W-1:0] cost_cbf0;
  logic [2:0][BIN_COST_W-1:0] cost_cbf1;
  logic [1:0][BIN_COST_W-1:0] cost_split16;
  logic [1:0][BIN_COST_W-1:0] cost_split8;
  logic [LAMBDA_W-1:0] lambda;

  // The snapshot is sampled once, at count 0, so that every rate of the CTU uses the same states
  // even if the context store moves on during the slot.
  typedef struct packed {
    logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] sig0;
    logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] sig1;
    logic [1:0][BIN_COST_W-1:0]              gt1;
    logic [1:0][BIN_COST_W-1:0]              par;
    logic [1:0][BIN_COST_W-1:0]              gt3;
    logic [2:0][BIN_COST_W-1:0]              cbf0;
    logic [2:0][BIN_COST_W-1:0]              cbf1;
    logic [1:0][BIN_COST_W-1:0]              split16;
    logic [1:0][BIN_COST_W-1:0]              split8;
  } snapshot_costs_t;

  snapshot_costs_t snapshot_costs;
  logic [LAMBDA_W-1:0] token_lambda;

  always_comb begin
    for (int position_class = 0; position_class < LUMA_CLASSES; position_class++) begin
      snapshot_costs.sig0[position_class] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SIG_LUMA+3*position_class], 1'b0);
      snapshot_costs.sig1[position_class] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SIG_LUMA+3*position_class], 1'b1);
    end
    for (int bin = 0; bin < 2; bin++) begin
      snapshot_costs.gt1[bin] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_GT1_LUMA], 1'(bin));
      snapshot_costs.par[bin] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_PAR_LUMA], 1'(bin));
      snapshot_costs.gt3[bin] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_GT3_LUMA], 1'(bin));
      snapshot_costs.split16[bin] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SPLIT16], 1'(bin));
      snapshot_costs.split8[bin] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SPLIT8], 1'(bin));
    end
    for (int size_code = 0; size_code < 3; size_code++) begin
      snapshot_costs.cbf0[size_code] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_CBF_LUMA+size_code], 1'b0);
      snapshot_costs.cbf1[size_code] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_CBF_LUMA+size_code], 1'b1);
    end
  end

  assign token_lambda = decide_lambda(token.qp);

  always_ff @(posedge clk) begin
    if (slot_start) begin
      cost_sig0    <= snapshot_costs.sig0;
      cost_sig1    <= snapshot_costs.sig1;
      cost_gt1     <= snapshot_costs.gt1;
      cost_par     <= snapshot_costs.par;
      cost_gt3     <= snapshot_costs.gt3;
      cost_cbf0    <= snapshot_costs.cbf0;
      cost_cbf1    <= snapshot_costs.cbf1;
      cost_split16 <= snapshot_costs.split16;
      cost_split8  <= snapshot_costs.split8;
      lambda       <= token_lambda;
    end
  end

  // RATE TERMS OF STATE 0
  logic [LUMA_CLASSES-1:0][LEVEL_CLASSES-1:0][RHO_W-1:0] rho0;

  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, 1)) begin
      for (int position_class = 0; position_class < LUMA_CLASSES; position_class++) begin
        logic [RHO_W-1:0] significant;
        significant = RHO_W'(cost_sig1[position_class]) + RHO_W'(16);
        rho0[position_class][0] <= RHO_W'(cost_sig0[position_class]);
        rho0[position_class][1] <= significant + RHO_W'(cost_gt1[0]);
        rho0[position_class][2] <= significant + RHO_W'(cost_gt1[1]) + RHO_W'(cost_par[0]) +
            RHO_W'(cost_gt3[0]);
        rho0[position_class][3] <= significant + RHO_W'(cost_gt1[1]) + RHO_W'(cost_par[1]) +
            RHO_W'(cost_gt3[0]);
        rho0[position_class][4] <= significant + RHO_W'(cost_gt1[1]) + RHO_W'(cost_par[0]) +
            RHO_W'(cost_gt3[1]);
        rho0[position_class][5] <= significant + RHO_W'(cost_gt1[1]) + RHO_W'(cost_par[1]) +
            RHO_W'(cost_gt3[1]);
      end
    end
  end

  // Lambda-weighted split flag costs, one multiply per register.
  logic [1:0][BLOCK_COST_W-1:0] split16_cost;
  logic [1:0][BLOCK_COST_W-1:0] split8_cost;

  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, 2)) begin
      for (int bin = 0; bin < 2; bin++) begin
        split16_cost[bin] <= BLOCK_COST_W'(lambda) * BLOCK_COST_W'(cost_split16[bin]);
        split8_cost[bin]  <= BLOCK_COST_W'(lambda) * BLOCK_COST_W'(cost_split8[bin]);
      end
    end
  end

  // PREDICTION REQUESTS
  logic [WORK_ORDER_W-1:0] request_index;
  logic request_pending;
  logic [1:0] request_size;
  bly_pred_req_t pred_request;
  logic pred_ready;

  assign request_size = block_geometry(order_block(request_index)).log2_size_m2;

  always_comb begin
    pred_request = '0;
    pred_request.log2_size_m2 = request_size;
    pred_request.chroma = 1'b0;
    pred_request.mode = LUMA_DC;
    pred_request.depth = frame_ctx.depth;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      request_index   <= '0;
    end else if (at_count(slot_active, count, NBR_READY_COUNT)) begin
      request_pending <= 1'b1;
      request_index   <= '0;
    end else if (request_pending && pred_ready) begin
      request_index   <= request_index + 1'b1;
      request_pending <= request_index != TU_INDEX_W'(TUS - 1);
    end
  end

  // PREDICTOR
  logic pred_valid;
  logic pred_last;
  bly_sample_t [LANES-1:0] pred_samples;

  // The decide stage runs DC only, so the predictor gets no MIP table copy yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pred_first;
  logic pred_table_read;
  logic [MIP_ROW_ADDR_W-1:0] pred_table_row;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_pred #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_pred (
      .clk(clk),
      .rst_n(rst_n),
      .stage_pred_valid(request_pending),
      .stage_pred_req(pred_request),
      .stage_pred_ref(luma_reference(
          order_block(request_index), ctubuf_decide_entry, nbr_decide_above
      )),
      .stage_pred_avail(luma_availability(order_block(request_index), token)),
      .pred_stage_ready(pred_ready),
      .pred_table_read(pred_table_read),
      .pred_table_row(pred_table_row),
      .table_pred_weights('0),
      .pred_stage_valid(pred_valid),
      .pred_stage_first(pred_first),
      .pred_stage_last(pred_last),
      .pred_stage_samples(pred_samples)
  );

  // PREDICTED BEATS
  // Beats come back in the work order and are kept under their CTU beat number.
  logic [BEAT_INDEX_W-1:0] pred_beat;
  logic [CTU_BEATS-1:0][LANES-1:0][SAMPLE_W-1:0] pred_beats;
  logic [BLOCK_ID_W:0] tus_predicted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_beat     <= '0;
      tus_predicted <= '0;
    end else if (slot_start) begin
      pred_beat     <= '0;
      tus_predicted <= '0;
    end else if (pred_valid) begin
      pred_beat <= pred_beat + 1'b1;
      if (pred_last) tus_predicted <= tus_predicted + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pred_valid) pred_beats[pred_beat] <= pred_samples;
  end

  // RESIDUAL BEATS INTO THE FORWARD TRANSFORM
  // A beat is issued once its prediction has landed and the transform takes it.
  logic fwd_running;
  logic [BEAT_INDEX_W-1:0] fwd_beat;
  logic fwd_issue;
  logic fwd_ready;
  bly_xform_tu_t fwd_tu;
  logic signed [LANES-1:0][RESID_W-1:0] fwd_residual;

  assign fwd_issue = fwd_running && fwd_ready && fwd_beat < pred_beat;

  always_comb begin
    fwd_tu = '0;
    fwd_tu.log2_size_m2 = block_geometry(order_block(beat_order(int'(fwd_beat)))).log2_size_m2;
    fwd_tu.hor = KERNEL_DCT2;
    fwd_tu.ver = KERNEL_DCT2;
    fwd_tu.depth = frame_ctx.depth;
    for (int lane = 0; lane < LANES; lane++) begin
      fwd_residual[lane] = $signed({1'b0, beat_original(ctubuf_decide_entry, fwd_beat, lane)}) -
          $signed({1'b0, pred_beats[fwd_beat][lane]});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_running <= 1'b0;
      fwd_beat    <= '0;
    end else if (at_count(slot_active, count, FWD_ISSUE_COUNT)) begin
      fwd_running <= 1'b1;
      fwd_beat    <= '0;
    end else if (fwd_issue) begin
      fwd_beat    <= fwd_beat + 1'b1;
      fwd_running <= fwd_beat != BEAT_INDEX_W'(CTU_BEATS - 1);
    end
  end

  // FORWARD TRANSFORM AND QUANTIZER
  logic coef_valid;
  logic coef_first;
  logic coef_last;
  /* verilator lint_off UNUSEDSIGNAL */
  bly_xform_tu_t coef_tu;
  bly_block_geom_t level_geometry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [LANES-1:0][COEF_W-1:0] coef_rows;
  bly_quant_tu_t quant_tu;

  bly_fwd_xform #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_fwd_xform (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_fwd_valid   (fwd_issue),
      .stage_fwd_first   (beat_in_block(int'(fwd_beat)) == '0),
      .stage_fwd_tu      (fwd_tu),
      .stage_fwd_residual(fwd_residual),
      .fwd_stage_ready   (fwd_ready),
      .fwd_stage_valid   (coef_valid),
      .fwd_stage_first   (coef_first),
      .fwd_stage_last    (coef_last),
      .fwd_stage_tu      (coef_tu),
      .fwd_stage_coef    (coef_rows)
  );

  always_comb begin
    quant_tu = '0;
    quant_tu.log2_size_m2 = coef_tu.log2_size_m2;
    quant_tu.qp = token.qp;
    quant_tu.depth = coef_tu.depth;
  end

  logic level_valid;
  logic level_first;
  logic level_last;
  logic signed [LANES-1:0][LEVEL_W-1:0] level_rows;

  bly_quant #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_quant (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_quant_valid(coef_valid),
      .stage_quant_first(coef_first),
      .stage_quant_last (coef_last),
      .stage_quant_tu   (quant_tu),
      .stage_quant_coef (coef_rows),
      .quant_stage_valid(level_valid),
      .quant_stage_first(level_first),
      .quant_stage_last (level_last),
      .quant_stage_level(level_rows)
  );

  // The quantizer returns no TU descriptor, so the level side counts TUs itself.
  logic [TU_INDEX_W-1:0] level_order;

  assign level_geometry = block_geometry(order_block(level_order));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_order <= '0;
    end else if (slot_start) begin
      level_order <= '0;
    end else if (level_valid && level_last) begin
      level_order <= level_order + 1'b1;
    end
  end

  // RATE OF EACH TU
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
      .quant_rate_valid(level_valid),
      .quant_rate_first(level_first),
      .quant_rate_last (level_last),
      .quant_rate_size (level_geometry.log2_size_m2),
      .quant_rate_level(level_rows),
      .rate_stage_valid(tu_rate_valid),
      .rate_stage_rate (tu_rate)
  );

  logic [TU_INDEX_W-1:0] rate_order;
  logic [TUS-1:0][RATE_W-1:0] rate_by_order;
  logic [TU_INDEX_W:0] tus_rated;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_order <= '0;
      tus_rated  <= '0;
    end else if (slot_start) begin
      rate_order <= '0;
      tus_rated  <= '0;
    end else if (tu_rate_valid) begin
      rate_order <= rate_order + 1'b1;
      tus_rated  <= tus_rated + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (tu_rate_valid) begin
      rate_by_order[rate_order] <= tu_rate;
    end
  end

  // DEQUANTIZER AND INVERSE TRANSFORM
  bly_quant_tu_t dequant_tu;
  bly_xform_tu_t inverse_tu;
  logic dequant_valid;
  logic dequant_first;
  logic dequant_last;
  logic signed [LANES-1:0][COEF_W-1:0] dequant_rows;

  always_comb begin
    dequant_tu = '0;
    dequant_tu.log2_size_m2 = level_geometry.log2_size_m2;
    dequant_tu.qp = token.qp;
    dequant_tu.depth = frame_ctx.depth;
  end

  bly_dequant #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_dequant_valid(level_valid),
      .stage_dequant_first(level_first),
      .stage_dequant_last (level_last),
      .stage_dequant_tu   (dequant_tu),
      .stage_dequant_dq_en(1'b0),
      .stage_dequant_q1   ('0),
      .stage_dequant_level(level_rows),
      .dequant_stage_valid(dequant_valid),
      .dequant_stage_first(dequant_first),
      .dequant_stage_last (dequant_last),
      .dequant_stage_coef (dequant_rows)
  );

  // The inverse transform holds its input between TUs of different sizes while the dequantizer
  // cannot wait, so the coefficient beats queue here.
  localparam int FIFO_DEPTH = 32;
  localparam int BEAT_W = 2 + LANES * COEF_W;

  logic queue_valid;
  logic queue_first;
  logic queue_last;
  logic signed [LANES-1:0][COEF_W-1:0] queue_rows;
  logic [$clog2(FIFO_DEPTH):0] queue_fill;
  logic inverse_ready;

  bly_decide_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .stage_fifo_valid(dequant_valid),
      .stage_fifo_data ({dequant_first, dequant_last, dequant_rows}),
      .fifo_stage_valid(queue_valid),
      .fifo_stage_data ({queue_first, queue_last, queue_rows}),
      .stage_fifo_ready(inverse_ready),
      .fifo_fill       (queue_fill)
  );

  logic [TU_INDEX_W-1:0] inverse_order;
  logic inverse_issue;

  assign inverse_issue = queue_valid && inverse_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inverse_order <= '0;
    end else if (slot_start) begin
      inverse_order <= '0;
    end else if (inverse_issue && queue_last) begin
      inverse_order <= inverse_order + 1'b1;
    end
  end

  always_comb begin
    inverse_tu = '0;
    inverse_tu.log2_size_m2 = block_geometry(order_block(inverse_order)).log2_size_m2;
    inverse_tu.hor = KERNEL_DCT2;
    inverse_tu.ver = KERNEL_DCT2;
    inverse_tu.depth = frame_ctx.depth;
  end

  logic residual_valid;
  logic residual_last;
  logic signed [LANES-1:0][RESID_W-1:0] residual_rows;

  /* verilator lint_off UNUSEDSIGNAL */
  logic residual_first;
  bly_xform_tu_t residual_tu;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_inv_xform #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_inv_xform (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_inv_valid   (inverse_issue),
      .stage_inv_first   (queue_first),
      .stage_inv_tu      (inverse_tu),
      .stage_inv_coef    (queue_rows),
      .inv_stage_ready   (inverse_ready),
      .inv_stage_valid   (residual_valid),
      .inv_stage_first   (residual_first),
      .inv_stage_last    (residual_last),
      .inv_stage_tu      (residual_tu),
      .inv_stage_residual(residual_rows)
  );

  // RECONSTRUCTION ERROR
  logic [BEAT_INDEX_W-1:0] recon_beat;
  logic [SAMPLE_W-1:0] sample_max;

  assign sample_max = SAMPLE_W'((1 << depth_bits(frame_ctx.depth)) - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recon_beat <= '0;
    end else if (slot_start) begin
      recon_beat <= '0;
    end else if (residual_valid) begin
      recon_beat <= recon_beat + 1'b1;
    end
  end

  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int ROW_ERROR_W = SQUARE_W + 4;

  logic e1_valid;
  logic e1_last;
  logic [LANES-1:0][SAMPLE_W-1:0] e1_recon;
  logic [LANES-1:0][SAMPLE_W-1:0] e1_original;
  logic e2_valid;
  logic e2_last;
  logic signed [LANES-1:0][DIFF_W-1:0] e2_diff;
  logic e3_valid;
  logic e3_last;
  logic [LANES-1:0][SQUARE_W-1:0] e3_square;
  logic e4_valid;
  logic e4_last;
  logic [1:0][ROW_ERROR_W-1:0] e4_half;
  logic e5_valid;
  logic e5_last;
  logic [ROW_ERROR_W-1:0] e5_row;
  logic [DIST_W-1:0] tu_distortion;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
      e5_valid <= 1'b0;
    end else begin
      e1_valid <= residual_valid;
      e2_valid <= e1_valid;
      e3_valid <= e2_valid;
      e4_valid <= e3_valid;
      e5_valid <= e4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (residual_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [RESID_W+1:0] sum;
        sum = $signed({3'b000, pred_beats[recon_beat][lane]}) +
            (RESID_W + 2)'($signed(residual_rows[lane]));
        if (sum < 0) begin
          e1_recon[lane] <= '0;
        end else if (sum > $signed({3'b000, sample_max})) begin
          e1_recon[lane] <= sample_max;
        end else begin
          e1_recon[lane] <= SAMPLE_W'(sum);
        end
        e1_original[lane] <= beat_original(ctubuf_decide_entry, recon_beat, lane);
      end
      e1_last <= residual_last;
    end
    if (e1_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        e2_diff[lane] <=
            DIFF_W'($signed({1'b0, e1_original[lane]}) - $signed({1'b0, e1_recon[lane]}));
      end
      e2_last <= e1_last;
    end
    if (e2_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [SQUARE_W:0] wide;
        wide = (SQUARE_W + 1)'($signed(e2_diff[lane]));
        e3_square[lane] <= SQUARE_W'(wide * wide);
      end
      e3_last <= e2_last;
    end
    if (e3_valid) begin
      for (int half = 0; half < 2; half++) begin
        logic [ROW_ERROR_W-1:0] total;
        total = '0;
        for (int lane = 0; lane < LANES / 2; lane++) begin
          total = total + ROW_ERROR_W'(e3_square[LANES/2*half+lane]);
        end
        e4_half[half] <= total;
      end
      e4_last <= e3_last;
    end
    if (e4_valid) begin
      e5_row  <= e4_half[0] + e4_half[1];
      e5_last <= e4_last;
    end
  end

  // Accumulation restarts after the last beat of every TU.
  logic accumulate_fresh;
  logic [TU_INDEX_W-1:0] distortion_order;
  logic [TUS-1:0][DIST_W-1:0] distortion_by_order;
  logic [TU_INDEX_W:0] tus_measured;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_fresh <= 1'b1;
      distortion_order <= '0;
      tus_measured     <= '0;
      tu_distortion    <= '0;
    end else if (slot_start) begin
      accumulate_fresh <= 1'b1;
      distortion_order <= '0;
      tus_measured     <= '0;
    end else if (e5_valid) begin
      tu_distortion    <= (accumulate_fresh ? '0 : tu_distortion) + DIST_W'(e5_row);
      accumulate_fresh <= e5_last;
      if (e5_last) begin
        distortion_order <= distortion_order + 1'b1;
        tus_measured     <= tus_measured + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (e5_valid && e5_last) begin
      distortion_by_order[distortion_order] <=
          (accumulate_fresh ? '0 : tu_distortion) + DIST_W'(e5_row);
    end
  end

  // BLOCK COSTS
  // J = 4096 D + lambda x R, one addition or multiply per register. The product is split into
  // two halves of the rate so that no multiplier is wider than lambda by 11 bits.
  localparam int HALF_BITS_W = TU_BITS_W / 2 + 1;

  logic cost_running;
  logic [TU_INDEX_W-1:0] cost_order;
  logic [2:0] cost_valid;
  logic [2:0][TU_INDEX_W-1:0] cost_pipe_order;
  logic [TU_BITS_W-1:0] c0_bits;
  logic [2:0][BLOCK_COST_W-1:0] cost_pipe_distortion;
  logic [1:0][BLOCK_COST_W-1:0] c1_product;
  logic [BLOCK_COST_W-1:0] c2_rate_cost;
  logic [NUM_BLOCKS-1:0][BLOCK_COST_W-1:0] block_cost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_running <= 1'b0;
      cost_order   <= '0;
      cost_valid   <= '0;
    end else begin
      cost_valid <= {cost_valid[1:0], cost_running};
      if (at_count(slot_active, count, COST_COUNT)) begin
        cost_running <= 1'b1;
        cost_order   <= '0;
      end else if (cost_running) begin
        cost_order   <= cost_order + 1'b1;
        cost_running <= cost_order != TU_INDEX_W'(TUS - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cost_running) begin
      cost_pipe_order[0] <= cost_order;
      c0_bits <= TU_BITS_W'(rate_by_order[cost_order]) + TU_BITS_W'(16 * MODE_BITS_DC);
      cost_pipe_distortion[0] <= BLOCK_COST_W'(distortion_by_order[cost_order]) <<
          (LAMBDA_FRAC + 4);
    end
    if (cost_valid[0]) begin
      cost_pipe_order[1] <= cost_pipe_order[0];
      cost_pipe_distortion[1] <= cost_pipe_distortion[0];
      c1_product[0] <= BLOCK_COST_W'(lambda) * BLOCK_COST_W'(c0_bits[TU_BITS_W/2-1:0]);
      c1_product[1] <= BLOCK_COST_W'(lambda) *
          BLOCK_COST_W'(HALF_BITS_W'(c0_bits[TU_BITS_W-1:TU_BITS_W/2]));
    end
    if (cost_valid[1]) begin
      cost_pipe_order[2] <= cost_pipe_order[1];
      cost_pipe_distortion[2] <= cost_pipe_distortion[1];
      c2_rate_cost <= c1_product[0] + (c1_product[1] << (TU_BITS_W / 2));
    end
    if (cost_valid[2]) begin
      block_cost[order_block(cost_pipe_order[2])] <= cost_pipe_distortion[2] + c2_rate_cost;
    end
  end

  // PARTITION CHOICE
  logic [QUADRANTS-1:0][BLOCK_COST_W-1:0] keep8_cost;
  logic [QUADRANTS-1:0][1:0][BLOCK_COST_W-1:0] pair_cost;
  logic [QUADRANTS-1:0][BLOCK_COST_W-1:0] split8_total;
  logic [QUADRANTS-1:0] split8_choice;
  logic [QUADRANTS-1:0][BLOCK_COST_W-1:0] quadrant_cost;
  logic [1:0][BLOCK_COST_W-1:0] half_cost;
  logic [BLOCK_COST_W-1:0] keep16_cost;
  logic [BLOCK_COST_W-1:0] split16_total;
  logic split16_choice;

  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, PARTITION_COUNT)) begin
      for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
        keep8_cost[quadrant]   <= block_cost[BLOCK_8X8_BASE+quadrant] + split8_cost[0];
        pair_cost[quadrant][0] <= block_cost[4*quadrant] + block_cost[4*quadrant+1];
        pair_cost[quadrant][1] <= block_cost[4*quadrant+2] + block_cost[4*quadrant+3];
      end
      keep16_cost <= block_cost[BLOCK_16X16] + split16_cost[0];
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 1)) begin
      for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
        split8_total[quadrant] <= pair_cost[quadrant][0] + pair_cost[quadrant][1];
      end
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 2)) begin
      for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
        split8_total[quadrant] <= split8_total[quadrant] + split8_cost[1];
      end
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 3)) begin
      for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
        split8_choice[quadrant] <= split8_total[quadrant] < keep8_cost[quadrant];
        quadrant_cost[quadrant] <= split8_total[quadrant] < keep8_cost[quadrant] ?
            split8_total[quadrant] : keep8_cost[quadrant];
      end
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 4)) begin
      half_cost[0] <= quadrant_cost[0] + quadrant_cost[1];
      half_cost[1] <= quadrant_cost[2] + quadrant_cost[3];
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 5)) begin
      split16_total <= half_cost[0] + half_cost[1];
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 6)) begin
      split16_total <= split16_total + split16_cost[1];
    end
    if (at_count(slot_active, count, PARTITION_COUNT + 7)) begin
      split16_choice <= split16_total < keep16_cost;
    end
  end

  // DECISION RECORD
  bly_decision_t decision;

  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, DECISION_COUNT)) begin
      decision <= '0;
      decision.split16 <= split16_choice;
      decision.split8 <= split16_choice ? split8_choice : '0;
      if (!split16_choice) begin
        decision.luma_mode[0] <= LUMA_DC;
      end else begin
        for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
          decision.luma_mode[4*quadrant] <= LUMA_DC;
          if (split8_choice[quadrant]) begin
            for (int part = 1; part < 4; part++) begin
              decision.luma_mode[4*quadrant+part] <= LUMA_DC;
            end
          end
        end
      end
      decision.chroma_mode <= frame_ctx.chroma_420 ? cand_set.chroma[0] : CHROMA_DC;
      decision.qp <= token.qp;
    end
  end

  bly_decision_buffer u_decision_buffer (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .decide_buffer_valid   (at_count(slot_active, count, HANDOFF_COUNT)),
      .decide_buffer_decision(decision),
      .decide_recon_decision (decide_recon_decision)
  );

endmodule
