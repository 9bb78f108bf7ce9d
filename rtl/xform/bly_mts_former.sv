// Forward transform of one TU in all five MTS pairs, rows in and coefficient groups out.
module bly_mts_former
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
  import bly_ec_bin_pkg::SCAN4_X;
  import bly_ec_bin_pkg::SCAN4_Y;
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
  localparam int ROW_STAGES = FWD_PASS_STAGES;  // latency of bly_xform_rows
  localparam int STAGES = ROW_STAGES + 3;  // operands, products, row group sums
  localparam int SLOTS = LANES;
  localparam int GROUPS = 16;

  typedef logic signed [XFORM_ACC_W-1:0] acc_t;
  typedef logic signed [KERNEL_COEF_W-1:0] weight_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  typedef struct packed {
    logic        first;
    logic        last;
    logic [3:0]  beat;
    bly_mts_tu_t tu;
  } sideband_t;

  // BEAT FRAMING
  logic [4:0] in_count;
  logic [4:0] in_index;
  logic       in_last;

  assign in_index = stage_former_first ? 5'd0 : in_count;
  assign in_last  = (in_index + 5'd1 == xform_beats(stage_former_tu.log2_size_m2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count <= '0;
    end else if (stage_former_valid) begin
      in_count <= in_last ? 5'd0 : in_index + 5'd1;
    end
  end

  // The hold registers are shared by consecutive TUs, so the ready rule of bly_fwd_xform applies
  // unchanged. The readout of a TU takes as many cycles as its input beats.
  logic [5:0] spacing;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing <= '0;
    end else if (stage_former_valid && in_last) begin
      spacing <= {xform_beats(stage_former_tu.log2_size_m2), 1'b0};
    end else if (spacing != 6'd0) begin
      spacing <= spacing - 6'd1;
    end
  end

  assign former_stage_ready = (spacing <= {xform_beats(stage_former_tu.log2_size_m2), 1'b0});

  // SIDEBAND
  localparam int SIDEBAND_W = $bits(sideband_t);

  sideband_t                  in_sideband;
  logic                       valid_pipe   [STAGES];
  logic      [SIDEBAND_W-1:0] sideband_bits[STAGES];
  sideband_t                  sideband_pipe[STAGES];

  assign in_sideband.first = stage_former_first;
  assign in_sideband.last  = in_last;
  assign in_sideband.beat  = in_index[3:0];
  assign in_sideband.tu    = stage_former_tu;

  bly_xform_delay #(
      .STAGES(STAGES),
      .WIDTH (SIDEBAND_W)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_former_valid),
      .pass_delay_sideband(in_sideband),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_bits)
  );

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++)
    sideband_pipe[stage] = sideband_t'(sideband_bits[stage]);
  end

  // ROW PASS
  // One pass per horizontal kernel on the same beat. The kernel input of each is a constant, so
  // synthesis keeps only the products that the kernel uses.
  bly_xform_beat_t                         row_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                    row_valid   [KERNELS];
  bly_xform_beat_t                         row_out_beat[KERNELS];  // the delay line carries it
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed     [LANES-1:0][COEF_W-1:0] row_data    [KERNELS];

  assign row_beat.first = stage_former_first;
  assign row_beat.last = in_last;
  assign row_beat.tu.log2_size_m2 = stage_former_tu.log2_size_m2;
  assign row_beat.tu.hor = KERNEL_DCT2;
  assign row_beat.tu.ver = KERNEL_DCT2;
  assign row_beat.tu.depth = stage_former_tu.depth;

  for (genvar kernel = 0; kernel < KERNELS; kernel++) begin : g_rows
    bly_xform_rows #(
        .INVERSE(1'b0),
        .IN_W   (RESID_W),
        .OUT_W  (COEF_W)
    ) u_rows (
        .clk             (clk),
        .rst_n           (rst_n),
        .pass_rows_valid (stage_former_valid),
        .pass_rows_beat  (row_beat),
        .pass_rows_kernel(bly_kernel_e'(kernel)),
        .pass_rows_shift (fwd_shift_first(stage_former_tu.depth, stage_former_tu.log2_size_m2)),
        .pass_rows_data  (stage_former_residual),
        .rows_pass_valid (row_valid[kernel]),
        .rows_pass_beat  (row_out_beat[kernel]),
        .rows_pass_data  (row_data[kernel])
    );
  end

  // COLUMN OPERANDS
  // The operands of a horizontal kernel feed every pair that starts from it, and the weights of a
  // vertical kernel every pair that ends in it. Multiplier (s, l) serves output row s of column l
  // at 16 points, and the smaller sizes pair the slots as bly_xform_sums adds them.
  /* verilator lint_off UNUSEDSIGNAL */
  sideband_t rows_sideband;  // each stage reads only some fields
  /* verilator lint_on UNUSEDSIGNAL */
  logic rows_valid;
  logic signed [COEF_W-1:0] operand_s1[KERNELS][LANES][SLOTS];
  weight_t weight_s1[KERNELS][LANES][SLOTS];

  assign rows_valid    = valid_pipe[ROW_STAGES-1];
  assign rows_sideband = sideband_pipe[ROW_STAGES-1];

  always_ff @(posedge clk) begin
    if (rows_valid) begin
      for (int kernel = 0; kernel < KERNELS; kernel++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          weight_t weight16;
          weight_t weight8  [2];
          weight_t weight4  [4];
          weight16 = kernel_coef(bly_kernel_e'(kernel), SIZE_16, 4'(slot), rows_sideband.beat);
          for (int half = 0; half < 2; half++) begin
            weight8[half] = kernel_coef(
              bly_kernel_e'(kernel),
              SIZE_8,
              4'(2 * (slot % 4) + half),
              4'({rows_sideband.beat[2:0], 1'b0} + 4'(slot / 4))
            );
          end
          for (int quarter = 0; quarter < 4; quarter++) begin
            weight4[quarter] =
                kernel_coef(bly_kernel_e'(kernel), SIZE_4, 4'(quarter), 4'(slot / 4));
          end
          for (int lane = 0; lane < LANES; lane++) begin
            case (rows_sideband.tu.log2_size_m2)
              SIZE_16: begin
                operand_s1[kernel][lane][slot] <= $signed(row_data[kernel][lane]);
                weight_s1[kernel][lane][slot]  <= weight16;
              end
              SIZE_8: begin
                operand_s1[kernel][lane][slot] <= (slot < 8) ? $signed(
                    row_data[kernel][lane%8+8*(slot/4)]
                ) : '0;
                weight_s1[kernel][lane][slot] <= (slot < 8) ? weight8[lane/8] : '0;
              end
              default: begin
                operand_s1[kernel][lane][slot] <= (slot % 4 == 0) ? $signed(
                    row_data[kernel][lane%4+slot]
                ) : '0;
                weight_s1[kernel][lane][slot] <= (slot % 4 == 0) ? weight4[lane/4] : '0;
              end
            endcase
          end
        end
      end
    end
  end

  // COLUMN PASSES
  /* verilator lint_off UNUSEDSIGNAL */
  sideband_t sideband_s2;
  sideband_t sideband_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      capture;
  acc_t      rounding;
  acc_t      total       [MTS_PAIRS][LANES][SLOTS];

  assign sideband_s2 = sideband_pipe[STAGES-2];
  assign sideband_s3 = sideband_pipe[STAGES-1];
  assign capture = valid_pipe[STAGES-1] && sideband_s3.last;
  assign rounding = acc_t'(1) <<< (fwd_shift_second(sideband_s3.tu.log2_size_m2) - SHIFT_W'(1));

  for (genvar pair = 0; pair < MTS_PAIRS; pair++) begin : g_pair
    localparam int HOR = int'(mts_hor(bly_mts_t'(pair)));
    localparam int VER = int'(mts_ver(bly_mts_t'(pair)));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      bly_xform_sums u_sums (
          .clk                      (clk),
          .lane_sums_operand_s1 (operand_s1[HOR][lane]),
          .lane_sums_weight_s1  (weight_s1[VER][lane]),
          .lane_sums_valid_s1   (valid_pipe[STAGES-3]),
          .lane_sums_valid_s2   (valid_pipe[STAGES-2]),
          .lane_sums_size_s2    (sideband_s2.tu.log2_size_m2),
          .lane_sums_valid_s3   (valid_pipe[STAGES-1]),
          .lane_sums_first_s3   (sideband_s3.first),
          .lane_sums_rounding_s3(rounding),
          .sums_lane_total      (total[pair][lane])
      );
    end
  end

  // HOLD REGISTERS
  // Depth d of output lane o holds position o of the d-th group to leave. A 16x16 TU keeps output
  // row y in slot y, an 8x8 TU rows 2s and 2s + 1 in slot s, and a 4x4 TU its rows in slot 0.
  acc_t hold[MTS_PAIRS][GROUP_SAMPLES][GROUPS];
  logic reading;

  always_ff @(posedge clk) begin
    if (capture) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int position = 0; position < GROUP_SAMPLES; position++) begin
          for (int depth = 0; depth < GROUPS; depth++) begin
            logic [3:0] x16;
            logic [3:0] y16;
            logic [2:0] x8;
            logic [2:0] y8;
            x16 = {SCAN4_X[GROUPS-1-depth], SCAN4_X[position]};
            y16 = {SCAN4_Y[GROUPS-1-depth], SCAN4_Y[position]};
            x8  = {1'((3 - depth % 4) / 2), SCAN4_X[position]};
            y8  = {1'((3 - depth % 4) % 2), SCAN4_Y[position]};
            case (sideband_s3.tu.log2_size_m2)
              SIZE_16: hold[pair][position][depth] <= total[pair][x16][y16];
              SIZE_8: hold[pair][position][depth] <= total[pair][{y8[0], x8}][{2'b00, y8[2:1]}];
              default:
              hold[pair][position][depth] <= total[pair][{SCAN4_Y[position], SCAN4_X[position]}][0];
            endcase
          end
        end
      end
    end else if (reading) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int position = 0; position < GROUP_SAMPLES; position++) begin
          for (int depth = 0; depth < GROUPS - 1; depth++) begin
            hold[pair][position][depth] <= hold[pair][position][depth+1];
          end
        end
      end
    end
  end

  // READOUT CONTROL
  logic        [3:0] read_group;
  bly_mts_tu_t       hold_tu;
  logic        [3:0] hold_shift;
  logic        [3:0] group_last;

  assign group_last = 4'(xform_beats(hold_tu.log2_size_m2) - 5'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      read_group <= '0;
    end else if (capture) begin
      reading    <= 1'b1;
      read_group <= 4'(xform_beats(sideband_s3.tu.log2_size_m2) - 5'd1);
    end else if (reading) begin
      reading    <= (read_group != 4'd0);
      read_group <= read_group - 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      hold_tu    <= sideband_s3.tu;
      hold_shift <= fwd_shift_second(sideband_s3.tu.log2_size_m2);
    end
  end

  // SHIFT AND CLIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) former_stage_valid <= 1'b0;
    else former_stage_valid <= reading;
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      former_stage_first <= (read_group == group_last);
      former_stage_last  <= (read_group == 4'd0);
      former_stage_group <= read_group;
      former_stage_tu    <= hold_tu;
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int position = 0; position < GROUP_SAMPLES; position++) begin
          acc_t shifted;
          shifted = hold[pair][position][0] >>> hold_shift;
          if (shifted > acc_t'(XFORM_COEF_MAX))
            former_stage_coef[pair][position] <= coef_t'(XFORM_COEF_MAX);
          else if (shifted < acc_t'(XFORM_COEF_MIN))
            former_stage_coef[pair][position] <= coef_t'(XFORM_COEF_MIN);
          else former_stage_coef[pair][position] <= coef_t'(shifted);
        end
      end
    end
  end

endmodule
