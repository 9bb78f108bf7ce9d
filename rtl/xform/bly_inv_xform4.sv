// Inverse transform of one 4x4 TU per cycle in the pair chosen for it.
module bly_inv_xform4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
  import bly_ec_bin_pkg::SCAN4_X;
  import bly_ec_bin_pkg::SCAN4_Y;
(
    input logic clk,
    input logic rst_n,

    input logic            stage_inv4_valid,
    input bly_mts_tu_t     stage_inv4_tu,
    input bly_mts_t        stage_inv4_pair,
    input bly_coef_group_t stage_inv4_coef,   // scan order

    output logic                                         inv4_stage_valid,
    output bly_mts_tu_t                                  inv4_stage_tu,
    output logic signed [GROUP_SAMPLES-1:0][RESID_W-1:0] inv4_stage_residual  // raster order
);

  localparam int STAGES = 6;
  localparam int SIDE = 4;
  localparam int KERNELS = 3;
  localparam int SUM_W = COEF_W + KERNEL_COEF_W + 2;
  localparam int COEF_HIGH = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_LOW = -(1 << (COEF_W - 1));
  localparam int RESID_HIGH = (1 << (RESID_W - 1)) - 1;
  localparam int RESID_LOW = -(1 << (RESID_W - 1));

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [RESID_W-1:0] resid_t;

  typedef struct packed {
    bly_mts_tu_t tu;
    bly_mts_t    pair;
  } sideband_t;

  function automatic coef_t clip_coef(input sum_t value);
    if (value > sum_t'(COEF_HIGH)) return coef_t'(COEF_HIGH);
    if (value < sum_t'(COEF_LOW)) return coef_t'(COEF_LOW);
    return coef_t'(value);
  endfunction

  function automatic resid_t clip_residual(input sum_t value);
    if (value > sum_t'(RESID_HIGH)) return resid_t'(RESID_HIGH);
    if (value < sum_t'(RESID_LOW)) return resid_t'(RESID_LOW);
    return resid_t'(value);
  endfunction

  // SIDEBAND
  localparam int SIDEBAND_W = $bits(sideband_t);

  logic                       valid_pipe                                        [STAGES];
  logic      [SIDEBAND_W-1:0] sideband_pipe                                     [STAGES];
  /* verilator lint_off UNUSEDSIGNAL */
  sideband_t                  sideband_s2;  // each stage reads only some fields
  sideband_t                  sideband_s4;
  sideband_t                  sideband_s6;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_xform_delay #(
      .STAGES(STAGES),
      .WIDTH (SIDEBAND_W)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_inv4_valid),
      .pass_delay_sideband({stage_inv4_tu, stage_inv4_pair}),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_pipe)
  );

  assign sideband_s2 = sideband_t'(sideband_pipe[1]);
  assign sideband_s4 = sideband_t'(sideband_pipe[3]);
  assign sideband_s6 = sideband_t'(sideband_pipe[STAGES-1]);

  // INPUT IN RASTER ORDER
  coef_t [SIDE-1:0][SIDE-1:0] coef_s1;  // [row][column]

  always_ff @(posedge clk) begin
    if (stage_inv4_valid) begin
      for (int position = 0; position < GROUP_SAMPLES; position++) begin
        coef_s1[SCAN4_Y[position]][SCAN4_X[position]] <= stage_inv4_coef[position];
      end
    end
  end

  // COLUMN PASS
  // Output row n of column x in kernel v, with the first rounding offset. Every kernel is formed,
  // because constant products are smaller than products with a selected kernel entry.
  sum_t [KERNELS-1:0][SIDE-1:0][SIDE-1:0] column_sum_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int kernel = 0; kernel < KERNELS; kernel++) begin
        for (int n = 0; n < SIDE; n++) begin
          for (int x = 0; x < SIDE; x++) begin
            sum_t sum;
            sum = sum_t'(1 << (INV_SHIFT_FIRST - 1));
            for (int k = 0; k < SIDE; k++) begin
              sum += sum_t'(kernel_coef(bly_kernel_e'(kernel), SIZE_4, 4'(k), 4'(n))) *
                  sum_t'(coef_s1[k][x]);
            end
            column_sum_s2[kernel][n][x] <= sum;
          end
        end
      end
    end
  end

  // FIRST SHIFT
  coef_t [SIDE-1:0][SIDE-1:0] column_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int n = 0; n < SIDE; n++) begin
        for (int x = 0; x < SIDE; x++) begin
          column_s3[n][x] <=
              clip_coef(column_sum_s2[mts_ver(sideband_s2.pair)][n][x] >>> INV_SHIFT_FIRST);
        end
      end
    end
  end

  // ROW PASS
  // The second rounding offset is added after the sum, because it depends on the bit depth.
  sum_t [KERNELS-1:0][SIDE-1:0][SIDE-1:0] row_sum_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int kernel = 0; kernel < KERNELS; kernel++) begin
        for (int y = 0; y < SIDE; y++) begin
          for (int n = 0; n < SIDE; n++) begin
            sum_t sum;
            sum = '0;
            for (int k = 0; k < SIDE; k++) begin
              sum += sum_t'(kernel_coef(bly_kernel_e'(kernel), SIZE_4, 4'(k), 4'(n))) *
                  sum_t'(column_s3[y][k]);
            end
            row_sum_s4[kernel][y][n] <= sum;
          end
        end
      end
    end
  end

  // SECOND SHIFT
  // The shift is 20 - bd, so 12, 10 or 8.
  sum_t [GROUP_SAMPLES-1:0] shifted_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int y = 0; y < SIDE; y++) begin
        for (int n = 0; n < SIDE; n++) begin
          sum_t sum;
          sum = row_sum_s4[mts_hor(sideband_s4.pair)][y][n];
          case (sideband_s4.tu.depth)
            DEPTH_10: shifted_s5[SIDE*y+n] <= (sum + sum_t'(1 << 9)) >>> 10;
            DEPTH_12: shifted_s5[SIDE*y+n] <= (sum + sum_t'(1 << 7)) >>> 8;
            default:  shifted_s5[SIDE*y+n] <= (sum + sum_t'(1 << 11)) >>> 12;
          endcase
        end
      end
    end
  end

  // RESIDUAL CLIP
  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int lane = 0; lane < GROUP_SAMPLES; lane++) begin
        inv4_stage_residual[lane] <= clip_residual(shifted_s5[lane]);
      end
    end
  end

  assign inv4_stage_valid = valid_pipe[STAGES-1];
  assign inv4_stage_tu = sideband_s6.tu;

endmodule
