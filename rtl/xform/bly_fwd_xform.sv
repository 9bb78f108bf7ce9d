// Two-dimensional forward transform of one TU, rows in and coefficient rows out.
module bly_fwd_xform
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES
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

  // BEAT FRAMING
  bly_xform_beat_t       in_beat;
  logic            [4:0] in_count;
  logic            [4:0] in_index;

  assign in_index = stage_fwd_first ? 5'd0 : in_count;
  assign in_beat.first = stage_fwd_first;
  assign in_beat.last = (in_index + 5'd1 == xform_beats(stage_fwd_tu.log2_size_m2));
  assign in_beat.tu = stage_fwd_tu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
    end else if (stage_fwd_valid) begin
      in_count <= in_beat.last ? 5'd0 : in_index + 5'd1;
    end
  end

  // A TU may start once the readout of the previous one ends no later than its own last beat
  // reaches the accumulator, because both share the hold array. The counter runs at twice that
  // distance so that the coefficient stream also meets the same rule of bly_inv_xform when it is
  // passed on through fixed-latency stages. That costs cycles only where a TU follows a larger one.
  logic [5:0] spacing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing <= '0;
    end else if (stage_fwd_valid && in_beat.last) begin
      spacing <= {xform_beats(stage_fwd_tu.log2_size_m2), 1'b0};
    end else if (spacing != 6'd0) begin
      spacing <= spacing - 6'd1;
    end
  end

  assign fwd_stage_ready = (spacing <= {xform_beats(stage_fwd_tu.log2_size_m2), 1'b0});

  // HORIZONTAL PASS
  logic                                    rows_cols_valid;
  bly_xform_beat_t                         rows_cols_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] rows_cols_data;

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
      .rows_pass_valid (rows_cols_valid),
      .rows_pass_beat  (rows_cols_beat),
      .rows_pass_data  (rows_cols_data)
  );

  // VERTICAL PASS
  bly_xform_beat_t cols_out_beat;

  bly_xform_cols #(
      .INVERSE(1'b0)
  ) u_cols (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_cols_valid (rows_cols_valid),
      .pass_cols_beat  (rows_cols_beat),
      .pass_cols_kernel(rows_cols_beat.tu.ver),
      .pass_cols_shift (fwd_shift_second(rows_cols_beat.tu.log2_size_m2)),
      .pass_cols_data  (rows_cols_data),
      .cols_pass_valid (fwd_stage_valid),
      .cols_pass_beat  (cols_out_beat),
      .cols_pass_data  (fwd_stage_coef)
  );

  assign fwd_stage_first = cols_out_beat.first;
  assign fwd_stage_last  = cols_out_beat.last;
  assign fwd_stage_tu    = cols_out_beat.tu;

endmodule
