// Forward transform of one TU in all five MTS pairs, rows in and coefficient groups out.
module bly_mts_former
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // residual rows, beats as in bly_fwd_xform
    input  logic                                 stage_former_valid,
    input  logic                                 stage_former_first,
    input  bly_mts_tu_t                          stage_former_tu,
    input  logic signed [LANES-1:0][RESID_W-1:0] stage_former_residual,
    output logic                                 former_stage_ready,

    // groups from the last of the scan down to group 0, each in scan order
    output logic                  former_stage_valid,
    output logic                  former_stage_first,
    output logic                  former_stage_last,
    output logic            [3:0] former_stage_group,
    output bly_mts_tu_t           former_stage_tu,
    output bly_pair_group_t       former_stage_coef
);

  localparam int KERNELS = 3;
  localparam int TU_W = $bits(bly_mts_tu_t);

  if (MTS_FORMER_LEAD != 2 * FWD_PASS_STAGES + 1) begin : g_latency_check
    $error("MTS_FORMER_LEAD is %0d, the passes and the group store give %0d", MTS_FORMER_LEAD,
           2 * FWD_PASS_STAGES + 1);
  end

  // BEAT FRAMING AND TU SPACING
  // The groups of a TU leave over as many cycles as it has beats, so the spacing rule of a
  // transform with two stores in series keeps the outputs of two TUs apart.
  bly_xform_tu_t   in_tu;
  bly_xform_beat_t in_beat;

  assign in_tu.log2_size_m2 = stage_former_tu.log2_size_m2;
  assign in_tu.hor = KERNEL_DCT2;
  assign in_tu.ver = KERNEL_DCT2;
  assign in_tu.depth = stage_former_tu.depth;

  bly_xform_framer #(
      .SPACING_SHIFT(1)
  ) u_framer (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_framer_valid(stage_former_valid),
      .stage_framer_first(stage_former_first),
      .stage_framer_tu   (in_tu),
      .framer_stage_ready(former_stage_ready),
      .framer_pass_beat  (in_beat)
  );

  // ROW PASSES
  // One pass per horizontal kernel on the same beat, each with its kernel tied off.
  logic                                    rows_valid[KERNELS];
  bly_xform_beat_t                         rows_beat [KERNELS];
  logic signed     [LANES-1:0][COEF_W-1:0] rows_data [KERNELS];

  for (genvar kernel = 0; kernel < KERNELS; kernel++) begin : g_rows
    bly_xform_rows #(
        .INVERSE(1'b0),
        .IN_W   (RESID_W),
        .OUT_W  (COEF_W)
    ) u_rows (
        .clk             (clk),
        .rst_n           (rst_n),
        .pass_rows_valid (stage_former_valid),
        .pass_rows_beat  (in_beat),
        .pass_rows_kernel(bly_kernel_e'(kernel)),
        .pass_rows_shift (fwd_shift_first(stage_former_tu.depth, stage_former_tu.log2_size_m2)),
        .pass_rows_data  (stage_former_residual),
        .rows_pass_valid (rows_valid[kernel]),
        .rows_pass_beat  (rows_beat[kernel]),
        .rows_pass_data  (rows_data[kernel])
    );
  end

  // TRANSPOSE STORES
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    turn_valid[KERNELS];  // the passes run in step
  bly_xform_beat_t                         turn_beat [KERNELS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed     [LANES-1:0][COEF_W-1:0] turn_data [KERNELS];

  for (genvar kernel = 0; kernel < KERNELS; kernel++) begin : g_turn
    bly_xform_transpose u_turn (
        .clk                 (clk),
        .rst_n               (rst_n),
        .pass_transpose_valid(rows_valid[kernel]),
        .pass_transpose_beat (rows_beat[kernel]),
        .pass_transpose_data (rows_data[kernel]),
        .transpose_pass_valid(turn_valid[kernel]),
        .transpose_pass_beat (turn_beat[kernel]),
        .transpose_pass_data (turn_data[kernel])
    );
  end

  // TU RECORDS
  // The record follows the beats through the row passes, waits beside the transpose stores while
  // its TU drains and follows the columns through the column passes.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  record_rows_valid[FWD_PASS_STAGES];
  logic                  record_cols_valid[FWD_PASS_STAGES];
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [TU_W-1:0] record_rows      [FWD_PASS_STAGES];
  logic       [TU_W-1:0] record_cols      [FWD_PASS_STAGES];
  logic                  turn_start;
  bly_mts_tu_t           drain_record;
  bly_mts_tu_t           turn_record;

  bly_xform_delay #(
      .STAGES(FWD_PASS_STAGES),
      .WIDTH (TU_W)
  ) u_record_rows (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_former_valid),
      .pass_delay_sideband(stage_former_tu),
      .delay_pass_valid   (record_rows_valid),
      .delay_pass_sideband(record_rows)
  );

  assign turn_start  = rows_valid[0] && rows_beat[0].last;
  assign turn_record = turn_start ? bly_mts_tu_t'(record_rows[FWD_PASS_STAGES-1]) : drain_record;

  always_ff @(posedge clk) begin
    if (turn_start) drain_record <= bly_mts_tu_t'(record_rows[FWD_PASS_STAGES-1]);
  end

  bly_xform_delay #(
      .STAGES(FWD_PASS_STAGES),
      .WIDTH (TU_W)
  ) u_record_cols (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (turn_valid[0]),
      .pass_delay_sideband(turn_record),
      .delay_pass_valid   (record_cols_valid),
      .delay_pass_sideband(record_cols)
  );

  // COLUMN PASSES
  // The DCT-II rows take a DCT-II column pass. The DST-VII and DCT-VIII rows each take one sine
  // network, which gives the DST-VII and DCT-VIII columns from the same products.
  logic                                    cols_valid;
  bly_xform_beat_t                         cols_beat;
  logic signed     [LANES-1:0][COEF_W-1:0] cols_data [KERNELS][KERNELS];  // horizontal, vertical

  bly_xform_rows #(
      .INVERSE(1'b0),
      .IN_W   (COEF_W),
      .OUT_W  (COEF_W)
  ) u_cols_dct2 (
      .clk             (clk),
      .rst_n           (rst_n),
      .pass_rows_valid (turn_valid[KERNEL_DCT2]),
      .pass_rows_beat  (turn_beat[KERNEL_DCT2]),
      .pass_rows_kernel(KERNEL_DCT2),
      .pass_rows_shift (fwd_shift_second(turn_beat[KERNEL_DCT2].tu.log2_size_m2)),
      .pass_rows_data  (turn_data[KERNEL_DCT2]),
      .rows_pass_valid (cols_valid),
      .rows_pass_beat  (cols_beat),
      .rows_pass_data  (cols_data[KERNEL_DCT2][KERNEL_DCT2])
  );

  for (genvar kernel = 1; kernel < KERNELS; kernel++) begin : g_cols_sine
    /* verilator lint_off UNUSEDSIGNAL */
    logic            sines_valid;  // in step with the DCT-II pass
    bly_xform_beat_t sines_beat;
    /* verilator lint_on UNUSEDSIGNAL */

    bly_xform_sines #(
        .IN_W(COEF_W)
    ) u_cols (
        .clk             (clk),
        .rst_n           (rst_n),
        .pass_sines_valid(turn_valid[kernel]),
        .pass_sines_beat (turn_beat[kernel]),
        .pass_sines_shift(fwd_shift_second(turn_beat[kernel].tu.log2_size_m2)),
        .pass_sines_data (turn_data[kernel]),
        .sines_pass_valid(sines_valid),
        .sines_pass_beat (sines_beat),
        .sines_pass_dst7 (cols_data[kernel][KERNEL_DST7]),
        .sines_pass_dct8 (cols_data[kernel][KERNEL_DCT8])
    );
  end

  // Pairs that the columns never form stay zero.
  for (genvar kernel = 1; kernel < KERNELS; kernel++) begin : g_cols_unused
    assign cols_data[KERNEL_DCT2][kernel] = '0;
    assign cols_data[kernel][KERNEL_DCT2] = '0;
  end

  logic signed [MTS_PAIRS-1:0][LANES-1:0][COEF_W-1:0] pair_data;

  always_comb begin
    for (int pair = 0; pair < MTS_PAIRS; pair++) begin
      pair_data[pair] = cols_data[mts_hor(bly_mts_t'(pair))][mts_ver(bly_mts_t'(pair))];
    end
  end

  // GROUP STORE
  bly_mts_group_store u_groups (
      .clk              (clk),
      .rst_n            (rst_n),
      .pass_store_valid (cols_valid),
      .pass_store_first (cols_beat.first),
      .pass_store_last  (cols_beat.last),
      .pass_store_size  (cols_beat.tu.log2_size_m2),
      .pass_store_tu    (bly_mts_tu_t'(record_cols[FWD_PASS_STAGES-1])),
      .pass_store_coef  (pair_data),
      .store_stage_valid(former_stage_valid),
      .store_stage_first(former_stage_first),
      .store_stage_last (former_stage_last),
      .store_stage_group(former_stage_group),
      .store_stage_tu   (former_stage_tu),
      .store_stage_coef (former_stage_coef)
  );

endmodule
