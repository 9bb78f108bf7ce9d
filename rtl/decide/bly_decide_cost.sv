// Snapshot costs, block costs, partition choice and the decision record of the decide stage.
module bly_decide_cost
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only the count, the busy flag and the QP of the token are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t       seq_decide_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input bly_ctx_states_t ec_decide_ctx_states,
    input bly_depth_e      frame_depth,

    // rate tables of this CTU
    output logic [DQ_STATE_GROUPS-1:0][LUMA_CLASSES-1:0][LEVEL_CLASSES-1:0][RHO_W-1:0] cost_rate_rho0,
    output logic [LUMA_CLASSES-1:0][   BIN_COST_W-1:0]            cost_rate_sig0,
    output logic [LUMA_CLASSES-1:0][   BIN_COST_W-1:0]            cost_rate_sig1,
    output logic [             2:0][   BIN_COST_W-1:0]            cost_rate_cbf0,
    output logic [             2:0][   BIN_COST_W-1:0]            cost_rate_cbf1,

    // TU results in the work order
    input logic              rate_cost_valid,
    input logic [RATE_W-1:0] rate_cost_value,
    input logic              distortion_cost_valid,
    input logic [DIST_W-1:0] distortion_cost_value,

    input bly_luma_mode_t   [NUM_BLOCKS-1:0] predict_block_mode,
    input bly_chroma_mode_e                  cand_chroma_mode,
    input logic                              frame_chroma_420,

    output logic [BLOCK_ID_W:0] tus_rated,
    output logic [BLOCK_ID_W:0] tus_measured,

    output bly_decision_t decision
);

  localparam int TUS = NUM_BLOCKS;
  localparam int TU_INDEX_W = BLOCK_ID_W;
  localparam int TU_BITS_W = RATE_W + 1;

  logic [SLOT_COUNT_W-1:0] count;
  logic slot_active;
  logic slot_start;

  assign count = seq_decide_slot.count;
  assign slot_active = seq_decide_slot.busy;
  assign slot_start = slot_active && count == '0;

  function automatic logic at_count(input logic active, input logic [SLOT_COUNT_W-1:0] now,
                                    input int target);
    return active && int'(now) == target;
  endfunction

  // SNAPSHOT COSTS
  logic [LAMBDA_W-1:0] lambda;

  // The snapshot is sampled once, at count 0, so that every rate of the CTU uses the same states
  // even if the context store moves on during the slot.
  typedef struct packed {
    logic [DQ_STATE_GROUPS-1:0][LUMA_CLASSES-1:0][1:0][BIN_COST_W-1:0] sig;
    logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] sig0;
    logic [LUMA_CLASSES-1:0][BIN_COST_W-1:0] sig1;
    logic [1:0][1:0][BIN_COST_W-1:0]         gt1;  // by e = state >> 1, then bin
    logic [1:0][BIN_COST_W-1:0]              par;
    logic [1:0][BIN_COST_W-1:0]              gt3;
    logic [2:0][BIN_COST_W-1:0]              cbf0;
    logic [2:0][BIN_COST_W-1:0]              cbf1;
    logic [1:0][BIN_COST_W-1:0]              split16;
    logic [1:0][BIN_COST_W-1:0]              split8;
  } snapshot_costs_t;

  snapshot_costs_t snapshot_costs;
  snapshot_costs_t costs_q;

  always_comb begin
    for (int position_class = 0; position_class < LUMA_CLASSES; position_class++) begin
      snapshot_costs.sig0[position_class] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SIG_LUMA+3*position_class], 1'b0);
      snapshot_costs.sig1[position_class] =
          bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SIG_LUMA+3*position_class], 1'b1);
    end
    for (int group = 0; group < DQ_STATE_GROUPS; group++) begin
      for (int position_class = 0; position_class < LUMA_CLASSES; position_class++) begin
        for (int bin = 0; bin < 2; bin++) begin
          snapshot_costs.sig[group][position_class][bin] = bin_cost(
              ec_decide_ctx_states[bly_ec_tables_pkg::CTX_SIG_LUMA+9*group+3*position_class],
              1'(bin));
        end
      end
    end
    for (int bin = 0; bin < 2; bin++) begin
      for (int e = 0; e < 2; e++) begin
        snapshot_costs.gt1[e][bin] =
            bin_cost(ec_decide_ctx_states[bly_ec_tables_pkg::CTX_GT1_LUMA+4*e], 1'(bin));
      end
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

  always_ff @(posedge clk) begin
    if (slot_start) begin
      costs_q <= snapshot_costs;
      lambda  <= decide_lambda(seq_decide_slot.token.qp);
    end
  end

  assign cost_rate_sig0 = costs_q.sig0;
  assign cost_rate_sig1 = costs_q.sig1;
  assign cost_rate_cbf0 = costs_q.cbf0;
  assign cost_rate_cbf1 = costs_q.cbf1;

  // RATE TERMS BY STATE GROUP
  // Groups are states {0, 1}, 2 and 3. Without dependent quantization only group 0 is read.
  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, 1)) begin
      for (int group = 0; group < DQ_STATE_GROUPS; group++) begin
        for (int position_class = 0; position_class < LUMA_CLASSES; position_class++) begin
          logic [RHO_W-1:0] significant;
          logic [RHO_W-1:0] greater;
          significant = RHO_W'(costs_q.sig[group][position_class][1]) + RHO_W'(16);
          greater = significant + RHO_W'(costs_q.gt1[group!=0][1]);
          cost_rate_rho0[group][position_class][0] <=
              RHO_W'(costs_q.sig[group][position_class][0]);
          cost_rate_rho0[group][position_class][1] <=
              significant + RHO_W'(costs_q.gt1[group!=0][0]);
          cost_rate_rho0[group][position_class][2] <=
              greater + RHO_W'(costs_q.par[0]) + RHO_W'(costs_q.gt3[0]);
          cost_rate_rho0[group][position_class][3] <=
              greater + RHO_W'(costs_q.par[1]) + RHO_W'(costs_q.gt3[0]);
          cost_rate_rho0[group][position_class][4] <=
              greater + RHO_W'(costs_q.par[0]) + RHO_W'(costs_q.gt3[1]);
          cost_rate_rho0[group][position_class][5] <=
              greater + RHO_W'(costs_q.par[1]) + RHO_W'(costs_q.gt3[1]);
        end
      end
    end
  end

  // Lambda-weighted split flag costs, one multiply per register.
  logic [1:0][BLOCK_COST_W-1:0] split16_cost;
  logic [1:0][BLOCK_COST_W-1:0] split8_cost;

  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, 2)) begin
      for (int bin = 0; bin < 2; bin++) begin
        split16_cost[bin] <= BLOCK_COST_W'(lambda) * BLOCK_COST_W'(costs_q.split16[bin]);
        split8_cost[bin]  <= BLOCK_COST_W'(lambda) * BLOCK_COST_W'(costs_q.split8[bin]);
      end
    end
  end

  // TU RESULTS
  // Rates and distortions are kept under their work order and read back once each.
  logic [TU_INDEX_W-1:0] rate_order;
  logic [TU_INDEX_W-1:0] distortion_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_order       <= '0;
      distortion_order <= '0;
      tus_rated        <= '0;
      tus_measured     <= '0;
    end else if (slot_start) begin
      rate_order       <= '0;
      distortion_order <= '0;
      tus_rated        <= '0;
      tus_measured     <= '0;
    end else begin
      if (rate_cost_valid) begin
        rate_order <= rate_order + 1'b1;
        tus_rated  <= tus_rated + 1'b1;
      end
      if (distortion_cost_valid) begin
        distortion_order <= distortion_order + 1'b1;
        tus_measured     <= tus_measured + 1'b1;
      end
    end
  end

  logic cost_running;
  logic [TU_INDEX_W-1:0] cost_order;
  logic [RATE_W-1:0] stored_rate;
  logic [DIST_W-1:0] stored_distortion;

  bly_sram_1r1w #(
      .DEPTH(TUS),
      .WIDTH(RATE_W)
  ) u_rates (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (cost_running),
      .read_address (cost_order),
      .read_data    (stored_rate),
      .write_enable (rate_cost_valid),
      .write_address(rate_order),
      .write_data   (rate_cost_value)
  );

  bly_sram_1r1w #(
      .DEPTH(TUS),
      .WIDTH(DIST_W)
  ) u_distortions (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (cost_running),
      .read_address (cost_order),
      .read_data    (stored_distortion),
      .write_enable (distortion_cost_valid),
      .write_address(distortion_order),
      .write_data   (distortion_cost_value)
  );

  // BLOCK COSTS
  // J = (Dt << (12 + K)) + lambda x R, one addition or multiply per register. The product is split
  // into two halves of the rate so that no multiplier is wider than lambda by 11 bits.
  localparam int HALF_BITS_W = TU_BITS_W / 2 + 1;
  localparam int COST_STAGES = 4;

  logic [COST_STAGES-1:0] cost_valid;
  logic [COST_STAGES-1:0][TU_INDEX_W-1:0] cost_pipe_order;
  logic [TU_BITS_W-1:0] c1_bits;
  logic [BLOCK_COST_W-1:0] c1_distortion;
  logic [BLOCK_COST_W-1:0] c2_distortion;
  logic [BLOCK_COST_W-1:0] c3_distortion;
  logic [1:0][BLOCK_COST_W-1:0] c2_product;
  logic [BLOCK_COST_W-1:0] c3_rate_cost;
  logic [NUM_BLOCKS-1:0][BLOCK_COST_W-1:0] block_cost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cost_running <= 1'b0;
      cost_order   <= '0;
      cost_valid   <= '0;
    end else begin
      cost_valid <= {cost_valid[COST_STAGES-2:0], cost_running};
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
    end
    if (cost_valid[0]) begin
      cost_pipe_order[1] <= cost_pipe_order[0];
      c1_bits <= TU_BITS_W'(stored_rate) + TU_BITS_W'(block_mode_bits(
          predict_block_mode[order_block(cost_pipe_order[0])],
          block_geometry(order_block(cost_pipe_order[0])).log2_size_m2) << 4);
      c1_distortion <= BLOCK_COST_W'(stored_distortion) << distortion_shift(
          frame_depth, block_geometry(order_block(cost_pipe_order[0])).log2_size_m2);
    end
    if (cost_valid[1]) begin
      cost_pipe_order[2] <= cost_pipe_order[1];
      c2_distortion <= c1_distortion;
      c2_product[0] <= BLOCK_COST_W'(lambda) * BLOCK_COST_W'(c1_bits[TU_BITS_W/2-1:0]);
      c2_product[1] <= BLOCK_COST_W'(lambda) *
          BLOCK_COST_W'(HALF_BITS_W'(c1_bits[TU_BITS_W-1:TU_BITS_W/2]));
    end
    if (cost_valid[2]) begin
      cost_pipe_order[3] <= cost_pipe_order[2];
      c3_distortion <= c2_distortion;
      c3_rate_cost <= c2_product[0] + (c2_product[1] << (TU_BITS_W / 2));
    end
    if (cost_valid[3]) begin
      block_cost[order_block(cost_pipe_order[3])] <= c3_distortion + c3_rate_cost;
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
  always_ff @(posedge clk) begin
    if (at_count(slot_active, count, DECISION_COUNT)) begin
      decision <= '0;
      decision.split16 <= split16_choice;
      decision.split8 <= split16_choice ? split8_choice : '0;
      if (!split16_choice) begin
        decision.luma_mode[0] <= predict_block_mode[BLOCK_16X16];
      end else begin
        for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
          if (split8_choice[quadrant]) begin
            for (int part = 0; part < 4; part++) begin
              decision.luma_mode[4*quadrant+part] <= predict_block_mode[4*quadrant+part];
            end
          end else begin
            decision.luma_mode[4*quadrant] <= predict_block_mode[BLOCK_8X8_BASE+quadrant];
          end
        end
      end
      decision.chroma_mode <= frame_chroma_420 ? cand_chroma_mode : CHROMA_DC;
      decision.qp <= seq_decide_slot.token.qp;
    end
  end

endmodule
