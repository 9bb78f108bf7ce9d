// One lane of the column pass, from the products to the clipped readout.
module bly_xform_column
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,

    input logic signed [       COEF_W-1:0] cols_column_operand_s1 [LANES],
    input logic signed [KERNEL_COEF_W-1:0] cols_column_weight_s1  [LANES],
    input logic                            cols_column_valid_s1,
    input logic                            cols_column_valid_s2,
    input logic        [              1:0] cols_column_size_s2,
    input logic                            cols_column_valid_s3,
    input logic                            cols_column_first_s3,
    input logic signed [  XFORM_ACC_W-1:0] cols_column_rounding_s3,
    input logic                            cols_column_capture,
    input logic                            cols_column_reading,
    input logic        [      SHIFT_W-1:0] cols_column_shift,

    output logic signed [COEF_W-1:0] column_cols_data
);

  // The module has no parameters of its own, so that synthesis can keep one netlist for all lanes.
  typedef logic signed [XFORM_ACC_W-1:0] acc_t;
  typedef logic signed [PRODUCT_W+1:0] group_t;  // sum of four products

  // PRODUCTS
  logic signed [PRODUCT_W-1:0] products_s2[LANES];

  always_ff @(posedge clk) begin
    if (cols_column_valid_s1) begin
      for (int slot = 0; slot < LANES; slot++) begin
        products_s2[slot] <= cols_column_operand_s1[slot] * cols_column_weight_s1[slot];
      end
    end
  end

  // ROW GROUP SUMS
  group_t groups_s3[LANES];

  always_ff @(posedge clk) begin
    if (cols_column_valid_s2) begin
      for (int slot = 0; slot < LANES; slot++) begin
        if (cols_column_size_s2 == SIZE_16) begin
          groups_s3[slot] <= group_t'(products_s2[slot]);
        end else if (cols_column_size_s2 == SIZE_8) begin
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
  // Slot s holds output beat s, and the rounding offset is the starting value.
  acc_t accumulator[LANES];
  acc_t hold       [LANES];
  acc_t total      [LANES];

  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      total[slot] = (cols_column_first_s3 ? cols_column_rounding_s3 : accumulator[slot]) +
                    acc_t'(groups_s3[slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (cols_column_valid_s3) accumulator <= total;
  end

  // HOLD AND READOUT
  always_ff @(posedge clk) begin
    if (cols_column_capture) begin
      hold <= total;
    end else if (cols_column_reading) begin
      for (int slot = 0; slot < LANES - 1; slot++) hold[slot] <= hold[slot+1];
    end
  end

  always_ff @(posedge clk) begin
    if (cols_column_reading) begin
      acc_t shifted;
      shifted = hold[0] >>> cols_column_shift;
      if (shifted > acc_t'(XFORM_COEF_MAX)) column_cols_data <= COEF_W'(XFORM_COEF_MAX);
      else if (shifted < acc_t'(XFORM_COEF_MIN)) column_cols_data <= COEF_W'(XFORM_COEF_MIN);
      else column_cols_data <= COEF_W'(shifted);
    end
  end

endmodule
