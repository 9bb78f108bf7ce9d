// One lane of a column pass, from the products to the accumulated sums.
module bly_xform_sums
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,

    input logic signed [       COEF_W-1:0] lane_sums_operand_s1 [LANES],
    input logic signed [KERNEL_COEF_W-1:0] lane_sums_weight_s1  [LANES],
    input logic                            lane_sums_valid_s1,
    input logic                            lane_sums_valid_s2,
    input logic        [              1:0] lane_sums_size_s2,
    input logic                            lane_sums_valid_s3,
    input logic                            lane_sums_first_s3,
    input logic signed [  XFORM_ACC_W-1:0] lane_sums_rounding_s3,

    output logic signed [XFORM_ACC_W-1:0] sums_lane_total[LANES]  // slot s is output beat s
);

  // The module has no parameters of its own, so that synthesis can keep one netlist for all lanes.
  typedef logic signed [XFORM_ACC_W-1:0] acc_t;
  typedef logic signed [PRODUCT_W+1:0] group_t;  // sum of four products

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] products_s2[LANES];

  always_ff @(posedge clk) begin
    if (lane_sums_valid_s1) begin
      for (int slot = 0; slot < LANES; slot++) begin
        products_s2[slot] <= lane_sums_operand_s1[slot] * lane_sums_weight_s1[slot];
      end
    end
  end

  // ROW GROUP SUMS
  group_t groups_s3[LANES];

  always_ff @(posedge clk) begin
    if (lane_sums_valid_s2) begin
      for (int slot = 0; slot < LANES; slot++) begin
        if (lane_sums_size_s2 == SIZE_16) begin
          groups_s3[slot] <= group_t'(products_s2[slot]);
        end else if (lane_sums_size_s2 == SIZE_8) begin
          groups_s3[slot] <= (slot < 4) ?
              group_t'(products_s2[slot]) + group_t'(products_s2[slot+4]) : '0;
        end else begin
          groups_s3[slot] <= (slot == 0) ?
              group_t'(products_s2[0]) + group_t'(products_s2[4]) +
              group_t'(products_s2[8]) + group_t'(products_s2[12]) : '0;
        end
      end
    end
  end

  // ACCUMULATE
  acc_t accumulator[LANES];

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      sums_lane_total[slot] =
          (lane_sums_first_s3 ? lane_sums_rounding_s3 : accumulator[slot]) +
          acc_t'(groups_s3[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (lane_sums_valid_s3) accumulator <= sums_lane_total;
  end

endmodule
