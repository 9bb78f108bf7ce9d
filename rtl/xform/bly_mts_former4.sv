// Forward transform of one 4x4 TU per cycle in all five MTS pairs.
module bly_mts_former4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
  import bly_ec_bin_pkg::SCAN4_X;
  import bly_ec_bin_pkg::SCAN4_Y;
(
    input logic clk,
    input logic rst_n,

    // residual in raster order, sample (x, y) in lane 4y + x
    input logic                                         stage_former4_valid,
    input bly_mts_tu_t                                  stage_former4_tu,
    input logic signed [GROUP_SAMPLES-1:0][RESID_W-1:0] stage_former4_residual,

    // coefficients of every pair in scan order, five cycles later
    output logic            former4_stage_valid,
    output bly_mts_tu_t     former4_stage_tu,
    output bly_pair_group_t former4_stage_coef
);

  localparam int STAGES = 5;
  localparam int SIDE = 4;
  localparam int KERNELS = 3;
  localparam int ROW_SUM_W = RESID_W + KERNEL_COEF_W + 2;
  localparam int COLUMN_SUM_W = COEF_W + KERNEL_COEF_W + 2;
  localparam int SECOND_SHIFT = 8;  // log2 4 + 6
  localparam int COEF_HIGH = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_LOW = -(1 << (COEF_W - 1));

  typedef logic signed [ROW_SUM_W-1:0] row_sum_t;
  typedef logic signed [COLUMN_SUM_W-1:0] column_sum_t;
  typedef logic signed [COEF_W-1:0] coef_t;

  function automatic coef_t clip_coef(input logic signed [COLUMN_SUM_W-1:0] value);
    if (value > COLUMN_SUM_W'(COEF_HIGH)) return coef_t'(COEF_HIGH);
    if (value < COLUMN_SUM_W'(COEF_LOW)) return coef_t'(COEF_LOW);
    return coef_t'(value);
  endfunction

  // SIDEBAND
  localparam int TU_W = $bits(bly_mts_tu_t);

  logic                   valid_pipe   [STAGES];
  logic        [TU_W-1:0] sideband_pipe[STAGES];
  bly_mts_tu_t            tu_s2;

  bly_xform_delay #(
      .STAGES(STAGES),
      .WIDTH (TU_W)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_former4_valid),
      .pass_delay_sideband(stage_former4_tu),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_pipe)
  );

  assign tu_s2 = bly_mts_tu_t'(sideband_pipe[1]);

  // INPUT
  logic signed [GROUP_SAMPLES-1:0][RESID_W-1:0] residual_s1;

  always_ff @(posedge clk) begin
    if (stage_former4_valid) residual_s1 <= stage_former4_residual;
  end

  // ROW PASS
  // Output k of row y in kernel h, before the first shift. The kernel entries are constants, so
  // every product is a shift-add network.
  row_sum_t [KERNELS-1:0][SIDE-1:0][SIDE-1:0] row_sum_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int kernel = 0; kernel < KERNELS; kernel++) begin
        for (int y = 0; y < SIDE; y++) begin
          for (int k = 0; k < SIDE; k++) begin
            row_sum_t sum;
            sum = '0;
            for (int n = 0; n < SIDE; n++) begin
              sum += row_sum_t'(kernel_coef(bly_kernel_e'(kernel), SIZE_4, 4'(k), 4'(n))) *
                  row_sum_t'($signed(residual_s1[SIDE*y+n]));
            end
            row_sum_s2[kernel][y][k] <= sum;
          end
        end
      end
    end
  end

  // FIRST SHIFT
  // The shift is bd - 7 for 4 points, so 1, 3 or 5.
  coef_t [KERNELS-1:0][SIDE-1:0][SIDE-1:0] row_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int kernel = 0; kernel < KERNELS; kernel++) begin
        for (int y = 0; y < SIDE; y++) begin
          for (int k = 0; k < SIDE; k++) begin
            row_sum_t shifted;
            case (tu_s2.depth)
              DEPTH_10: shifted = (row_sum_s2[kernel][y][k] + row_sum_t'(4)) >>> 3;
              DEPTH_12: shifted = (row_sum_s2[kernel][y][k] + row_sum_t'(16)) >>> 5;
              default:  shifted = (row_sum_s2[kernel][y][k] + row_sum_t'(1)) >>> 1;
            endcase
            row_s3[kernel][y][k] <= clip_coef(COLUMN_SUM_W'(shifted));
          end
        end
      end
    end
  end

  // COLUMN PASS
  // Pair p takes the rows of its horizontal kernel and applies its vertical kernel.
  column_sum_t [MTS_PAIRS-1:0][SIDE-1:0][SIDE-1:0] column_sum_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int v = 0; v < SIDE; v++) begin
          for (int x = 0; x < SIDE; x++) begin
            column_sum_t sum;
            sum = column_sum_t'(1 << (SECOND_SHIFT - 1));
            for (int y = 0; y < SIDE; y++) begin
              sum += column_sum_t'(kernel_coef(mts_ver(bly_mts_t'(pair)), SIZE_4, 4'(v), 4'(y))) *
                  column_sum_t'(row_s3[mts_hor(bly_mts_t'(pair))][y][x]);
            end
            column_sum_s4[pair][v][x] <= sum;
          end
        end
      end
    end
  end

  // SECOND SHIFT AND SCAN ORDER
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int position = 0; position < GROUP_SAMPLES; position++) begin
          former4_stage_coef[pair][position] <=
              clip_coef(column_sum_s4[pair][SCAN4_Y[position]][SCAN4_X[position]] >>> SECOND_SHIFT);
        end
      end
    end
  end

  assign former4_stage_valid = valid_pipe[STAGES-1];
  assign former4_stage_tu = bly_mts_tu_t'(sideband_pipe[STAGES-1]);

endmodule
