// Two-dimensional forward transform of one TU, rows in and coefficient rows out.
module bly_fwd_xform
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES,
    parameter bit FEEDS_INVERSE = 1'b1  // coefficients reach a bly_inv_xform at fixed latency
) (
    input logic clk,
    input logic rst_n,

    // residual rows
    input  logic                                               stage_fwd_valid,
    input  logic                                               stage_fwd_first,
    input  bly_xform_tu_t                                      stage_fwd_tu,
    input  logic signed   [SAMPLES_PER_CYCLE-1:0][RESID_W-1:0] stage_fwd_residual,
    output logic                                               fwd_stage_ready,

    // coefficient rows
    output logic                                              fwd_stage_valid,
    output logic                                              fwd_stage_first,
    output logic                                              fwd_stage_last,
    output bly_xform_tu_t                                     fwd_stage_tu,
    output logic signed   [SAMPLES_PER_CYCLE-1:0][COEF_W-1:0] fwd_stage_coef
);

  if (SAMPLES_PER_CYCLE != LANES) begin : g_lanes_check
    $error("bly_fwd_xform is built for %0d samples per cycle", LANES);
  end

  // BEAT FRAMING AND TU SPACING
  // With FEEDS_INVERSE the spacing rule is applied at twice its distance, so that the coefficient
  // rows also meet the same rule of bly_inv_xform when they are passed on through fixed-latency
  // stages. That costs cycles only where a TU follows a larger one.
  bly_xform_beat_t in_beat;

  bly_xform_framer #(
      .SPACING_SHIFT(FEEDS_INVERSE ? 2 : 1)
  ) u_framer (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_framer_valid(stage_fwd_valid),
      .stage_framer_first(stage_fwd_first),
      .stage_framer_tu   (stage_fwd_tu),
      .framer_stage_ready(fwd_stage_ready),
      .framer_pass_beat  (in_beat)
  );

  // HORIZONTAL PASS
  logic                                    rows_turn_valid;
  bly_xform_beat_t                         rows_turn_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] rows_turn_data;

  bly_xform_rows #(
      .INVERSE(1'b0),
      .IN_W   (RESID_W),
      .OUT_W  (COEF_W)
  ) u_rows (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_rows_valid (stage_fwd_valid),
      .pass_rows_beat  (in_beat),
      .pass_rows_kernel(stage_fwd_tu.hor),
      .pass_rows_shift (fwd_shift_first(stage_fwd_tu.depth, stage_fwd_tu.log2_size_m2)),
      .pass_rows_data  (stage_fwd_residual),
      .rows_pass_valid (rows_turn_valid),
      .rows_pass_beat  (rows_turn_beat),
      .rows_pass_data  (rows_turn_data)
  );

  // TRANSPOSE TO COLUMNS
  logic                                    turn_cols_valid;
  bly_xform_beat_t                         turn_cols_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] turn_cols_data;

  bly_xform_transpose u_turn_rows (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pass_transpose_valid(rows_turn_valid),
      .pass_transpose_beat (rows_turn_beat),
      .pass_transpose_data (rows_turn_data),
      .transpose_pass_valid(turn_cols_valid),
      .transpose_pass_beat (turn_cols_beat),
      .transpose_pass_data (turn_cols_data)
  );

  // VERTICAL PASS
  logic                                    cols_turn_valid;
  bly_xform_beat_t                         cols_turn_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] cols_turn_data;

  bly_xform_rows #(
      .INVERSE(1'b0),
      .IN_W   (COEF_W),
      .OUT_W  (COEF_W)
  ) u_cols (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_rows_valid (turn_cols_valid),
      .pass_rows_beat  (turn_cols_beat),
      .pass_rows_kernel(turn_cols_beat.tu.ver),
      .pass_rows_shift (fwd_shift_second(turn_cols_beat.tu.log2_size_m2)),
      .pass_rows_data  (turn_cols_data),
      .rows_pass_valid (cols_turn_valid),
      .rows_pass_beat  (cols_turn_beat),
      .rows_pass_data  (cols_turn_data)
  );

  // TRANSPOSE TO ROWS
  logic                                    turn_out_valid;
  bly_xform_beat_t                         turn_out_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] turn_out_data;

  bly_xform_transpose u_turn_cols (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pass_transpose_valid(cols_turn_valid),
      .pass_transpose_beat (cols_turn_beat),
      .pass_transpose_data (cols_turn_data),
      .transpose_pass_valid(turn_out_valid),
      .transpose_pass_beat (turn_out_beat),
      .transpose_pass_data (turn_out_data)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fwd_stage_valid <= 1'b0;
    else fwd_stage_valid <= turn_out_valid;
  end

  always_ff @(posedge clk) begin
    if (turn_out_valid) begin
      fwd_stage_first <= turn_out_beat.first;
      fwd_stage_last  <= turn_out_beat.last;
      fwd_stage_tu    <= turn_out_beat.tu;
      fwd_stage_coef  <= turn_out_data;
    end
  end

endmodule
