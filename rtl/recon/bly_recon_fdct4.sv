// One 4-point forward DCT-II pass over the four vectors of a 4x4 block.
module bly_recon_fdct4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter int IN_W = RESID_W
) (
    input logic clk,
    input logic rst_n,
    input logic loop_fdct_valid,
    input logic [SHIFT_W-1:0] loop_fdct_shift,
    input logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][IN_W-1:0] loop_fdct_samples,  // [vector][sample]
    input logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][IN_W:0] loop_fdct_less,  // butterflies taken off
    output logic fdct_loop_valid,
    output logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] fdct_loop_coef  // [vector][frequency]
);

  localparam int ACC_W = IN_W + 9;  // 119 x input plus rounding
  localparam int COEF_MAX = 32767;

  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic acc_t times83(input acc_t value);
    return (value <<< 6) + (value <<< 4) + (value <<< 1) + value;
  endfunction

  function automatic acc_t times36(input acc_t value);
    return (value <<< 5) + (value <<< 2);
  endfunction

  function automatic logic [COEF_W-1:0] clip16(input acc_t value);
    if (value > acc_t'(COEF_MAX)) return COEF_W'(COEF_MAX);
    if (value < -acc_t'(COEF_MAX) - acc_t'(1)) return COEF_W'(-COEF_MAX - 1);
    return COEF_W'(value);
  endfunction

  // BUTTERFLY AND PRODUCTS
  acc_t [BLOCK4_SIZE-1:0][1:0] even_s1;
  acc_t [BLOCK4_SIZE-1:0][3:0] odd_s1;
  logic [    SHIFT_W-1:0]      shift_s1;
  logic                        valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= loop_fdct_valid;
  end

  always_ff @(posedge clk) begin
    if (loop_fdct_valid) begin
      for (int v = 0; v < BLOCK4_SIZE; v++) begin
        acc_t x0, x1, x2, x3, odd0, odd1;
        x0   = acc_t'($signed(loop_fdct_samples[v][0]));
        x1   = acc_t'($signed(loop_fdct_samples[v][1]));
        x2   = acc_t'($signed(loop_fdct_samples[v][2]));
        x3   = acc_t'($signed(loop_fdct_samples[v][3]));
        odd0 = x0 - x3 - acc_t'($signed(loop_fdct_less[v][2]));
        odd1 = x1 - x2 - acc_t'($signed(loop_fdct_less[v][3]));
        even_s1[v][0] <= x0 + x3 - acc_t'($signed(loop_fdct_less[v][0]));
        even_s1[v][1] <= x1 + x2 - acc_t'($signed(loop_fdct_less[v][1]));
        odd_s1[v][0]  <= times83(odd0);
        odd_s1[v][1]  <= times36(odd1);
        odd_s1[v][2]  <= times36(odd0);
        odd_s1[v][3]  <= times83(odd1);
      end
      shift_s1 <= loop_fdct_shift;
    end
  end

  // SUMS, SHIFT AND CLIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fdct_loop_valid <= 1'b0;
    else fdct_loop_valid <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int v = 0; v < BLOCK4_SIZE; v++) begin
        acc_t rounding;
        rounding = acc_t'(1) <<< (shift_s1 - 1'b1);
        fdct_loop_coef[v][0] <= clip16(
            (((even_s1[v][0] + even_s1[v][1]) <<< 6) + rounding) >>> shift_s1
        );
        fdct_loop_coef[v][1] <= clip16((odd_s1[v][0] + odd_s1[v][1] + rounding) >>> shift_s1);
        fdct_loop_coef[v][2] <= clip16(
            (((even_s1[v][0] - even_s1[v][1]) <<< 6) + rounding) >>> shift_s1
        );
        fdct_loop_coef[v][3] <= clip16((odd_s1[v][2] - odd_s1[v][3] + rounding) >>> shift_s1);
      end
    end
  end

endmodule
