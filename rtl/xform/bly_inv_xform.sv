// Two-dimensional inverse transform of one TU, coefficient rows in and residual rows out.
module bly_inv_xform
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES
) (
    input logic clk,
    input logic rst_n,

    // coefficient rows
    input  logic                                              stage_inv_valid,
    input  logic                                              stage_inv_first,
    input  bly_xform_tu_t                                     stage_inv_tu,
    input  logic signed   [SAMPLES_PER_CYCLE-1:0][COEF_W-1:0] stage_inv_coef,
    output logic                                              inv_stage_ready,

    // residual rows
    output logic                                               inv_stage_valid,
    output logic                                               inv_stage_first,
    output logic                                               inv_stage_last,
    output bly_xform_tu_t                                      inv_stage_tu,
    output logic signed   [SAMPLES_PER_CYCLE-1:0][RESID_W-1:0] inv_stage_residual
);

  if (SAMPLES_PER_CYCLE != LANES) begin : g_lanes_check
    $error("bly_inv_xform is built for %0d samples per cycle", LANES);
  end

  // BEAT FRAMING AND TU SPACING
  bly_xform_beat_t in_beat;

  bly_xform_framer #(
      .SPACING_SHIFT(1)
  ) u_framer (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_framer_valid(stage_inv_valid),
      .stage_framer_first(stage_inv_first),
      .stage_framer_tu   (stage_inv_tu),
      .framer_stage_ready(inv_stage_ready),
      .framer_pass_beat  (in_beat)
  );

  // TRANSPOSE TO COLUMNS
  logic                                    turn_cols_valid;
  bly_xform_beat_t                         turn_cols_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] turn_cols_data;

  bly_xform_transpose u_turn_in (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pass_transpose_valid(stage_inv_valid),
      .pass_transpose_beat (in_beat),
      .pass_transpose_data (stage_inv_coef),
      .transpose_pass_valid(turn_cols_valid),
      .transpose_pass_beat (turn_cols_beat),
      .transpose_pass_data (turn_cols_data)
  );

  // VERTICAL PASS
  logic                                    cols_turn_valid;
  bly_xform_beat_t                         cols_turn_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] cols_turn_data;

  bly_xform_rows #(
      .INVERSE(1'b1),
      .IN_W   (COEF_W),
      .OUT_W  (COEF_W)
  ) u_cols (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_rows_valid (turn_cols_valid),
      .pass_rows_beat  (turn_cols_beat),
      .pass_rows_kernel(turn_cols_beat.tu.ver),
      .pass_rows_shift (INV_SHIFT_FIRST),
      .pass_rows_data  (turn_cols_data),
      .rows_pass_valid (cols_turn_valid),
      .rows_pass_beat  (cols_turn_beat),
      .rows_pass_data  (cols_turn_data)
  );

  // TRANSPOSE TO ROWS
  logic                                    turn_rows_valid;
  bly_xform_beat_t                         turn_rows_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] turn_rows_data;

  bly_xform_transpose u_turn_cols (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pass_transpose_valid(cols_turn_valid),
      .pass_transpose_beat (cols_turn_beat),
      .pass_transpose_data (cols_turn_data),
      .transpose_pass_valid(turn_rows_valid),
      .transpose_pass_beat (turn_rows_beat),
      .transpose_pass_data (turn_rows_data)
  );

  // HORIZONTAL PASS
  // The second pass is narrowed to the residual width with saturation. Reconstruction clips
  // to the sample range afterwards, so the narrowing never changes a reconstructed sample.
  bly_xform_beat_t rows_out_beat;

  bly_xform_rows #(
      .INVERSE(1'b1),
      .IN_W   (COEF_W),
      .OUT_W  (RESID_W)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_rows_valid (turn_rows_valid),
      .pass_rows_beat  (turn_rows_beat),
      .pass_rows_kernel(turn_rows_beat.tu.hor),
      .pass_rows_shift (inv_shift_second(turn_rows_beat.tu.depth)),
      .pass_rows_data  (turn_rows_data),
      .rows_pass_valid (inv_stage_valid),
      .rows_pass_beat  (rows_out_beat),
      .rows_pass_data  (inv_stage_residual)
  );

  assign inv_stage_first = rows_out_beat.first;
  assign inv_stage_last  = rows_out_beat.last;
  assign inv_stage_tu    = rows_out_beat.tu;

endmodule
