// One-cycle forward row pass of the 4x4 loop with the horizontal kernel of the block.
module bly_recon_frow4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic loop_row_valid,
    input bly_kernel_e loop_row_kernel,
    input logic [SHIFT_W-1:0] loop_row_shift,  // bd - 7
    input logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][RESID_W-1:0] loop_row_residual,  // [y][x]
    output logic row_loop_valid,
    output logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] row_loop_coef  // [y][k]
);

  localparam int ACC_W = RESID_W + 9;  // 256 x residual plus rounding
  localparam int KERNELS = 3;

  typedef logic signed [ACC_W-1:0] acc_t;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_loop_valid <= 1'b0;
    else row_loop_valid <= loop_row_valid;
  end

  // KERNEL SUMS
  // Every kernel has its own sum of constant products, and the kernel of the block picks one. The
  // row pass of a valid residual never leaves 16 bits, so the result is taken without a clip.
  acc_t [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0] row_sum;  // [y][k], shifted

  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int k = 0; k < BLOCK4_SIZE; k++) begin
        acc_t rounding;
        acc_t [KERNELS-1:0] sum;
        rounding = acc_t'(1) <<< (loop_row_shift - 1'b1);
        for (int kernel = 0; kernel < KERNELS; kernel++) begin
          sum[kernel] = rounding;
          for (int j = 0; j < BLOCK4_SIZE; j++) begin
            sum[kernel] = sum[kernel] +
                acc_t'(kernel_coef(bly_kernel_e'(kernel), SIZE_4, 4'(k), 4'(j))) *
                acc_t'($signed(loop_row_residual[y][j]));
          end
        end
        row_sum[y][k] = sum[int'(loop_row_kernel)] >>> loop_row_shift;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (loop_row_valid) begin
      for (int y = 0; y < BLOCK4_SIZE; y++) begin
        for (int k = 0; k < BLOCK4_SIZE; k++) row_loop_coef[y][k] <= COEF_W'(row_sum[y][k]);
      end
    end
  end

endmodule
