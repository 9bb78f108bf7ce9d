// One 4-point inverse DCT-II pass over the four vectors of a 4x4 block.
module bly_recon_idct4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter bit CLIP = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic loop_idct_valid,
    input logic [SHIFT_W-1:0] loop_idct_shift,
    input  logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] loop_idct_coef,  // [vector][frequency]
    output logic idct_loop_valid,
    output logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] idct_loop_samples  // [vector][sample]
);

  localparam int ACC_W = COEF_W + 8;  // 247 x input plus rounding
  localparam int COEF_MAX = 32767;

  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic acc_t times83(input acc_t value);
    return (value <<< 6) + (value <<< 4) + (value <<< 1) + value;
  endfunction

  function automatic acc_t times36(input acc_t value);
    return (value <<< 5) + (value <<< 2);
  endfunction

  // The row pass leaves the residual unclipped. It still fits 16 bits, because 247 x 32768 is
  // shifted right by at least 8.
  function automatic logic [COEF_W-1:0] output_sample(input acc_t value);
    if (CLIP && value > acc_t'(COEF_MAX)) return COEF_W'(COEF_MAX);
    if (CLIP && value < -acc_t'(COEF_MAX) - acc_t'(1)) return COEF_W'(-COEF_MAX - 1);
    return COEF_W'(value);
  endfunction

  // EVEN AND ODD PARTS
  // The rounding offset is a multiple of 64 in both passes, so it joins the even part.
  acc_t [BLOCK4_SIZE-1:0][1:0] even_s1;
  acc_t [BLOCK4_SIZE-1:0][1:0] odd_s1;
  logic [    SHIFT_W-1:0]      shift_s1;
  logic                        valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= loop_idct_valid;
  end

  always_ff @(posedge clk) begin
    if (loop_idct_valid) begin
      for (int v = 0; v < BLOCK4_SIZE; v++) begin
        acc_t d0, d1, d2, d3, rounding;
        d0       = acc_t'($signed(loop_idct_coef[v][0]));
        d1       = acc_t'($signed(loop_idct_coef[v][1]));
        d2       = acc_t'($signed(loop_idct_coef[v][2]));
        d3       = acc_t'($signed(loop_idct_coef[v][3]));
        rounding = acc_t'(1) <<< (loop_idct_shift - 1'b1);
        even_s1[v][0] <= ((d0 + d2) <<< 6) + rounding;
        even_s1[v][1] <= ((d0 - d2) <<< 6) + rounding;
        odd_s1[v][0]  <= times83(d1) + times36(d3);
        odd_s1[v][1]  <= times36(d1) - times83(d3);
      end
      shift_s1 <= loop_idct_shift;
    end
  end

  // OUTPUT SUMS, SHIFT AND CLIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) idct_loop_valid <= 1'b0;
    else idct_loop_valid <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int v = 0; v < BLOCK4_SIZE; v++) begin
        idct_loop_samples[v][0] <= output_sample((even_s1[v][0] + odd_s1[v][0]) >>> shift_s1);
        idct_loop_samples[v][1] <= output_sample((even_s1[v][1] + odd_s1[v][1]) >>> shift_s1);
        idct_loop_samples[v][2] <= output_sample((even_s1[v][1] - odd_s1[v][1]) >>> shift_s1);
        idct_loop_samples[v][3] <= output_sample((even_s1[v][0] - odd_s1[v][0]) >>> shift_s1);
      end
    end
  end

endmodule
