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

  // SUMS
  // Slot s holds output beat s, and the rounding offset is the starting value.
  acc_t total[LANES];

  bly_xform_sums u_sums (
      .clk                  (clk),
      .lane_sums_operand_s1 (cols_column_operand_s1),
      .lane_sums_weight_s1  (cols_column_weight_s1),
      .lane_sums_valid_s1   (cols_column_valid_s1),
      .lane_sums_valid_s2   (cols_column_valid_s2),
      .lane_sums_size_s2    (cols_column_size_s2),
      .lane_sums_valid_s3   (cols_column_valid_s3),
      .lane_sums_first_s3   (cols_column_first_s3),
      .lane_sums_rounding_s3(cols_column_rounding_s3),
      .sums_lane_total      (total)
  );

  // HOLD AND READOUT
  acc_t hold[LANES];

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
