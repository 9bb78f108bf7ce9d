// One lane of the column pass: products, row group sums, accumulator, hold and readout.
module bly_xform_column
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,

    input logic signed [        COEF_W-1:0] cols_column_operand_s1[LANES],
    input logic signed [ KERNEL_COEF_W-1:0] cols_column_weight_s1 [LANES],
    input logic                             cols_column_valid_s1,
    input logic                             cols_column_valid_s2,
    input logic        [               1:0] cols_column_size_s2,
    input logic                             cols_column_valid_s3,
    input logic                             cols_column_first_s3,
    input logic signed [   XFORM_ACC_W-1:0] cols_column_rounding_s3,
    input logic                             cols_column_capture,
    input logic                             cols_column_reading,
    input logic        [       SHIFT_W-1:0] cols_column_shift,

    output logic signed [COEF_W-1:0] column_cols_data
);

  localparam int SLOTS = LANES;
  localparam int PRODUCT_BITS = COEF_W + KERNEL_COEF_W - 1;
  localparam int GROUP_W = PRODUCT_BITS + 2;
  localparam int OUT_MAX = (1 << (COEF_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (COEF_W - 1));

  typedef logic signed [XFORM_ACC_W-1:0] acc_t;

  // PRODUCTS
  logic signed [PRODUCT_BITS-1:0] products_s2[SLOTS];

  always_ff @(posedge clk) begin
    if (cols_column_valid_s1) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        products_s2[slot] <= cols_column_operand_s1[slot] * cols_column_weight_s1[slot];
      end
    end
  end

  // ROW GROUP SUMS
  logic signed [GROUP_W-1:0] groups_s3[SLOTS];

  always_ff @(posedge clk) begin
    if (cols_column_valid_s2) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (cols_column_size_s2 == SIZE_16) begin
          groups_s3[slot] <= GROUP_W'(products_s2[slot]);
        end else if (cols_column_size_s2 == SIZE_8) begin
          groups_s3[slot] <= (slot < 4) ?
              GROUP_W'(products_s2[slot]) + GROUP_W'(products_s2[slot+4]) : '0;
        end else begin
          groups_s3[slot] <= (slot == 0) ?
              GROUP_W'(products_s2[0]) + GROUP_W'(products_s2[4]) +
              GROUP_W'(products_s2[8]) + GROUP_W'(products_s2[12]) : '0;
        end
      end
    end
  end

  // ACCUMULATE
  // Slot s holds output beat s, and the rounding offset is the starting value.
  acc_t accumulator[SLOTS];
  acc_t hold       [SLOTS];
  acc_t total      [SLOTS];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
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
      for (int slot = 0; slot < SLOTS - 1; slot++) hold[slot] <= hold[slot+1];
    end
  end

  always_ff @(posedge clk) begin
    if (cols_column_reading) begin
      acc_t shifted;
      shifted = hold[0] >>> cols_column_shift;
      if (shifted > acc_t'(OUT_MAX)) column_cols_data <= COEF_W'(OUT_MAX);
      else if (shifted < acc_t'(OUT_MIN)) column_cols_data <= COEF_W'(OUT_MIN);
      else column_cols_data <= COEF_W'(shifted);
    end
  end

endmodule
