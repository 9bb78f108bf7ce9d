// Lambda-weighted rate tables of the trellis, built from a context snapshot.
module bly_trellis_rates
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  stage_rates_start,
    input bly_ctx_states_t       stage_rates_states,
    input logic [TRELLIS_LAMBDA_W-1:0]   stage_rates_lambda,
    input bly_depth_e            stage_rates_depth,

    output logic                  rates_stage_valid,
    output bly_trellis_rate_set_t rates_stage_set
);

  import bly_ec_tables_pkg::*;

  localparam int ROWS = 2 * STATE_GROUPS + TRELLIS_CLASSES * STATE_GROUPS;  // chroma, then luma
  localparam int ROW_W = $clog2(ROWS + 1);
  localparam int RATE_PRODUCT_W = TRELLIS_LAMBDA_W + RHO0_W;
  localparam int WIDE_W = RATE_PRODUCT_W + 10;

  function automatic logic [RHO0_W-1:0] cost(input bly_ctx_states_t states, input int context_index,
                                             input logic bin);
    return RHO0_W'(trellis_bin_cost(states[context_index], bin));
  endfunction

  // SNAPSHOT
  bly_ctx_states_t       states_q;
  logic [TRELLIS_LAMBDA_W-1:0]   lambda_q;
  bly_depth_e            depth_q;
  logic                  load_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
    end else begin
      load_q <= stage_rates_start;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_rates_start) begin
      states_q <= stage_rates_states;
      lambda_q <= stage_rates_lambda;
      depth_q  <= stage_rates_depth;
    end
  end

  // RHO0
  // Row r holds one component, class and state group. Rows 0 to 5 are chroma, 6 to 14 luma.
  logic [ROWS-1:0][LEVEL_KINDS-1:0][RHO0_W-1:0] rho0;
  logic [ROWS-1:0][LEVEL_KINDS-1:0][RHO0_W-1:0] rho0_q;

  always_comb begin
    for (int row = 0; row < ROWS; row++) begin
      int luma;
      int position_class;
      int group;
      int d;
      int e;
      int sig;
      int gt1;
      int par;
      int gt3;
      logic [RHO0_W-1:0] significant;
      luma = row >= 2 * STATE_GROUPS ? 1 : 0;
      position_class = (luma != 0 ? row - 2 * STATE_GROUPS : row) / STATE_GROUPS;
      group = (luma != 0 ? row - 2 * STATE_GROUPS : row) % STATE_GROUPS;
      d = group;
      e = group == 0 ? 0 : 1;
      sig = luma != 0 ? CTX_SIG_LUMA + 9 * d + 3 * position_class :
          CTX_SIG_CHROMA + 6 * d + 3 * position_class;
      gt1 = luma != 0 ? CTX_GT1_LUMA + 4 * e : CTX_GT1_CHROMA + 2 * e;
      par = luma != 0 ? CTX_PAR_LUMA : CTX_PAR_CHROMA;
      gt3 = luma != 0 ? CTX_GT3_LUMA : CTX_GT3_CHROMA;
      significant = cost(states_q, sig, 1'b1) + RHO0_W'(16);
      rho0[row][0] = cost(states_q, sig, 1'b0);
      rho0[row][1] = significant + cost(states_q, gt1, 1'b0);
      for (int kind = 2; kind < LEVEL_KINDS; kind++) begin
        rho0[row][kind] = significant + cost(states_q, gt1, 1'b1) +
            cost(states_q, par, 1'(kind % 2)) + cost(states_q, gt3, 1'(kind >= 4));
      end
    end
  end

  // ROW SEQUENCE
  // One row of six products per cycle keeps the builder at six 29 x 10 multipliers.
  logic             running_q;
  logic [ROW_W-1:0] row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      row_q <= '0;
    end else if (load_q) begin
      running_q <= 1'b1;
      row_q <= '0;
    end else if (running_q) begin
      running_q <= row_q != ROW_W'(ROWS - 1);
      row_q <= row_q + ROW_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (load_q) rho0_q <= rho0;
  end

  logic                                  product_valid_q;
  logic [ROW_W-1:0]                      product_row_q;
  logic [LEVEL_KINDS-1:0][RATE_PRODUCT_W-1:0] product_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      product_valid_q <= 1'b0;
    end else begin
      product_valid_q <= running_q;
    end
  end

  always_ff @(posedge clk) begin
    if (running_q) begin
      product_row_q <= row_q;
      for (int kind = 0; kind < LEVEL_KINDS; kind++) begin
        product_q[kind] <= RATE_PRODUCT_W'(lambda_q) * RATE_PRODUCT_W'(rho0_q[row_q][kind]);
      end
    end
  end

  // TABLES
  // term = ((lambda x rho0) << K-) >> 12 for the size of each table.
  always_ff @(posedge clk) begin
    if (load_q) begin
      for (int table_index = 0; table_index < RATE_TABLES; table_index++) begin
        logic [1:0] log2_size_m2;
        log2_size_m2 = table_index == int'(TABLE_CHROMA8) ? 2'd1 : 2'(table_index);
        rates_stage_set[table_index].remainder_unit <= REMAINDER_UNIT_W'(
            (WIDE_W'(lambda_q) << rate_shift(depth_q, log2_size_m2)) >> LAMBDA_FRAC_BITS);
        rates_stage_set[table_index].term <= '0;
      end
    end else if (product_valid_q) begin
      for (int table_index = 0; table_index < RATE_TABLES; table_index++) begin
        logic [1:0] log2_size_m2;
        logic chroma_table;
        logic chroma_row;
        int position_class;
        int group;
        log2_size_m2 = table_index == int'(TABLE_CHROMA8) ? 2'd1 : 2'(table_index);
        chroma_table = table_index == int'(TABLE_CHROMA8);
        chroma_row = product_row_q < ROW_W'(2 * STATE_GROUPS);
        position_class = (chroma_row ? int'(product_row_q) :
                          int'(product_row_q) - 2 * STATE_GROUPS) / STATE_GROUPS;
        group = (chroma_row ? int'(product_row_q) :
                 int'(product_row_q) - 2 * STATE_GROUPS) % STATE_GROUPS;
        if (chroma_table == chroma_row) begin
          for (int kind = 0; kind < LEVEL_KINDS; kind++) begin
            rates_stage_set[table_index].term[position_class][group][kind] <= RATE_TERM_W'(
                (WIDE_W'(product_q[kind]) << rate_shift(depth_q, log2_size_m2)) >> 12);
          end
        end
      end
    end
  end

  logic done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      rates_stage_valid <= 1'b0;
    end else begin
      done_q <= product_valid_q && product_row_q == ROW_W'(ROWS - 1);
      if (stage_rates_start) rates_stage_valid <= 1'b0;
      else if (done_q) rates_stage_valid <= 1'b1;
    end
  end

endmodule
