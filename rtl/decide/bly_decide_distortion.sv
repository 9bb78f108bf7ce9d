// Transform-domain distortion of every TU, from the forward and the dequantized coefficients.
module bly_decide_distortion
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    input logic slot_start,

    input logic                                residual_coef_valid,
    input logic signed [LANES-1:0][COEF_W-1:0] residual_coef_rows,

    input logic                                residual_dequant_valid,
    input logic                                residual_dequant_last,
    input logic signed [LANES-1:0][COEF_W-1:0] residual_dequant_rows,

    output logic              distortion_cost_valid,
    output logic [DIST_W-1:0] distortion_cost_value
);

  localparam int PARK_W = LANES * COEF_W;
  localparam int ERROR_W = COEF_W + 1;
  localparam int SQUARE_W = 2 * COEF_W - 1;  // |C - C'| <= 2^15
  localparam int TREE_LEVELS = $clog2(LANES);
  localparam int BEAT_SUM_W = SQUARE_W + TREE_LEVELS;

  // COEFFICIENT PARK
  // Beats leave the forward transform and the dequantizer in the same work order, so one write
  // and one read counter address the park for both quantizers.
  logic [BEAT_INDEX_W-1:0] park_write_beat;
  logic [BEAT_INDEX_W-1:0] park_read_beat;
  logic signed [LANES-1:0][COEF_W-1:0] park_coef;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_write_beat <= '0;
      park_read_beat  <= '0;
    end else if (slot_start) begin
      park_write_beat <= '0;
      park_read_beat  <= '0;
    end else begin
      if (residual_coef_valid) park_write_beat <= park_write_beat + 1'b1;
      if (residual_dequant_valid) park_read_beat <= park_read_beat + 1'b1;
    end
  end

  bly_sram_1r1w #(
      .DEPTH(CTU_BEATS),
      .WIDTH(PARK_W)
  ) u_park (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (residual_dequant_valid),
      .read_address (park_read_beat),
      .read_data    (park_coef),
      .write_enable (residual_coef_valid),
      .write_address(park_write_beat),
      .write_data   (residual_coef_rows)
  );

  // ERROR AND SQUARE
  logic d1_valid;
  logic d1_last;
  logic signed [LANES-1:0][COEF_W-1:0] d1_dequant;
  logic d2_valid;
  logic d2_last;
  logic signed [LANES-1:0][ERROR_W-1:0] d2_error;
  logic d3_valid;
  logic d3_last;
  logic [LANES-1:0][SQUARE_W-1:0] d3_square;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d1_valid <= 1'b0;
      d2_valid <= 1'b0;
      d3_valid <= 1'b0;
    end else begin
      d1_valid <= residual_dequant_valid;
      d2_valid <= d1_valid;
      d3_valid <= d2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (residual_dequant_valid) begin
      d1_dequant <= residual_dequant_rows;
      d1_last    <= residual_dequant_last;
    end
    if (d1_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        d2_error[lane] <= ERROR_W'($signed(park_coef[lane])) - ERROR_W'($signed(d1_dequant[lane]));
      end
      d2_last <= d1_last;
    end
    // The top bits of each product are zero, because the checker bounds every error to 2^15.
    /* verilator lint_off UNUSEDSIGNAL */
    if (d2_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [2*ERROR_W-1:0] product;
        product = (2 * ERROR_W)'($signed(d2_error[lane])) * (2 * ERROR_W)'($signed(d2_error[lane]));
        d3_square[lane] <= SQUARE_W'(product);
      end
      d3_last <= d2_last;
    end
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // BEAT SUM
  // One tree level per register, because the sums are wider than 24 bits.
  for (genvar level = 0; level < TREE_LEVELS; level++) begin : g_tree
    localparam int SUMS = LANES >> (level + 1);
    localparam int SUM_W = SQUARE_W + level + 1;

    logic valid;
    logic last;
    logic [SUMS-1:0][SUM_W-1:0] sum;

    if (level == 0) begin : g_leaves
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid <= 1'b0;
        else valid <= d3_valid;
      end

      always_ff @(posedge clk) begin
        if (d3_valid) begin
          for (int pair = 0; pair < SUMS; pair++) begin
            sum[pair] <= SUM_W'(d3_square[2*pair]) + SUM_W'(d3_square[2*pair+1]);
          end
          last <= d3_last;
        end
      end
    end else begin : g_node
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) valid <= 1'b0;
        else valid <= g_tree[level-1].valid;
      end

      always_ff @(posedge clk) begin
        if (g_tree[level-1].valid) begin
          for (int pair = 0; pair < SUMS; pair++) begin
            sum[pair] <= SUM_W'(g_tree[level-1].sum[2*pair]) +
                SUM_W'(g_tree[level-1].sum[2*pair+1]);
          end
          last <= g_tree[level-1].last;
        end
      end
    end
  end

  // TU ACCUMULATION
  // Accumulation restarts after the last beat of every TU. The TU sum is registered before it
  // leaves, so the 39-bit add and the write setup of the cost unit's RAM never share a cycle.
  logic accumulate_fresh;
  logic [DIST_W-1:0] tu_distortion;
  logic beat_valid;
  logic beat_last;
  logic [BEAT_SUM_W-1:0] beat_sum;

  assign beat_valid = g_tree[TREE_LEVELS-1].valid;
  assign beat_last  = g_tree[TREE_LEVELS-1].last;
  assign beat_sum   = g_tree[TREE_LEVELS-1].sum[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_fresh      <= 1'b1;
      tu_distortion         <= '0;
      distortion_cost_valid <= 1'b0;
    end else begin
      distortion_cost_valid <= beat_valid && beat_last;
      if (beat_valid) begin
        tu_distortion <= (accumulate_fresh ? '0 : tu_distortion) + DIST_W'(beat_sum);
      end
      if (slot_start) accumulate_fresh <= 1'b1;
      else if (beat_valid) accumulate_fresh <= beat_last;
    end
  end

  assign distortion_cost_value = tu_distortion;

endmodule
