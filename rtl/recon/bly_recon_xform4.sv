// Two-cycle 4-point pass of the 4x4 loop with DCT-II, DST-VII or DCT-VIII, forward or inverse.
module bly_recon_xform4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter bit CLIP = 1'b1,
    parameter int IN_W = COEF_W
) (
    input logic clk,
    input logic rst_n,
    input logic loop_xform_valid,
    input bly_kernel_e loop_xform_kernel,
    input logic [SHIFT_W-1:0] loop_xform_shift,
    input logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][IN_W-1:0] loop_xform_vectors,  // [vector][input]
    output logic xform_loop_valid,
    output logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] xform_loop_vectors  // [vector][output]
);

  localparam int ACC_W = IN_W + 10;  // 242 x three inputs plus rounding
  localparam int TERMS = 5;
  localparam int COEF_MAX = 32767;

  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic logic [COEF_W-1:0] output_sample(input acc_t value);
    if (CLIP && value > acc_t'(COEF_MAX)) return COEF_W'(COEF_MAX);
    if (CLIP && value < -acc_t'(COEF_MAX) - acc_t'(1)) return COEF_W'(-COEF_MAX - 1);
    return COEF_W'(value);
  endfunction

  // BUTTERFLIES AND PRE-ADDS
  // DCT-VIII is DST-VII on reversed inputs with every odd output negated, so its pre-adds take the
  // inputs in reverse order and the negation goes into the signs of the sums below.
  acc_t        [BLOCK4_SIZE-1:0][TERMS-1:0] term_s1;
  bly_kernel_e                              kernel_s1;
  logic        [    SHIFT_W-1:0]            shift_s1;
  logic                                     valid_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= loop_xform_valid;
  end

  always_ff @(posedge clk) begin
    if (loop_xform_valid) begin
      for (int v = 0; v < BLOCK4_SIZE; v++) begin
        acc_t x0, x1, x2, x3;
        x0 = acc_t'($signed(loop_xform_vectors[v][0]));
        x1 = acc_t'($signed(loop_xform_vectors[v][1]));
        x2 = acc_t'($signed(loop_xform_vectors[v][2]));
        x3 = acc_t'($signed(loop_xform_vectors[v][3]));
        term_s1[v] <= '0;
        case ({
          INVERSE, loop_xform_kernel
        })
          {
            1'b0, KERNEL_DST7
          } : begin
            term_s1[v][0] <= x0 + x3;
            term_s1[v][1] <= x1 + x3;
            term_s1[v][2] <= x0 - x1;
            term_s1[v][3] <= x0 + x1 - x3;
            term_s1[v][4] <= x2;
          end
          {
            1'b0, KERNEL_DCT8
          } : begin
            term_s1[v][0] <= x3 + x0;
            term_s1[v][1] <= x2 + x0;
            term_s1[v][2] <= x3 - x2;
            term_s1[v][3] <= x0 - x3 - x2;
            term_s1[v][4] <= x1;
          end
          {
            1'b1, KERNEL_DCT2
          } : begin
            term_s1[v][0] <= x0 + x2;
            term_s1[v][1] <= x0 - x2;
            term_s1[v][2] <= x1;
            term_s1[v][3] <= x3;
          end
          {
            1'b1, KERNEL_DST7
          } : begin
            term_s1[v][0] <= x0 + x2;
            term_s1[v][1] <= x2 + x3;
            term_s1[v][2] <= x0 - x3;
            term_s1[v][3] <= x0 - x2 + x3;
            term_s1[v][4] <= x1;
          end
          {
            1'b1, KERNEL_DCT8
          } : begin
            term_s1[v][0] <= x0 + x2;
            term_s1[v][1] <= x2 - x3;
            term_s1[v][2] <= x0 + x3;
            term_s1[v][3] <= x0 - x2 - x3;
            term_s1[v][4] <= x1;
          end
          default: begin
            term_s1[v][0] <= x0 + x3;
            term_s1[v][1] <= x1 + x2;
            term_s1[v][2] <= x0 - x3;
            term_s1[v][3] <= x1 - x2;
          end
        endcase
      end
      kernel_s1 <= loop_xform_kernel;
      shift_s1  <= loop_xform_shift;
    end
  end

  // PRODUCT SUMS, SHIFT AND CLIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) xform_loop_valid <= 1'b0;
    else xform_loop_valid <= valid_s1;
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int v = 0; v < BLOCK4_SIZE; v++) begin
        acc_t p0, p1, p2, p3, p4, rounding;
        acc_t [BLOCK4_SIZE-1:0] sum;
        p0       = term_s1[v][0];
        p1       = term_s1[v][1];
        p2       = term_s1[v][2];
        p3       = term_s1[v][3];
        p4       = term_s1[v][4];
        rounding = acc_t'(1) <<< (shift_s1 - 1'b1);
        case ({
          INVERSE, kernel_s1
        })
          {
            1'b0, KERNEL_DST7
          } : begin
            sum[0] = acc_t'(29) * p0 + acc_t'(55) * p1 + acc_t'(74) * p4;
            sum[1] = acc_t'(74) * p3;
            sum[2] = acc_t'(29) * p2 + acc_t'(55) * p0 - acc_t'(74) * p4;
            sum[3] = acc_t'(55) * p2 - acc_t'(29) * p1 + acc_t'(74) * p4;
          end
          {
            1'b0, KERNEL_DCT8
          } : begin
            sum[0] = acc_t'(29) * p0 + acc_t'(55) * p1 + acc_t'(74) * p4;
            sum[1] = acc_t'(74) * p3;
            sum[2] = acc_t'(29) * p2 + acc_t'(55) * p0 - acc_t'(74) * p4;
            sum[3] = acc_t'(29) * p1 - acc_t'(55) * p2 - acc_t'(74) * p4;
          end
          {
            1'b1, KERNEL_DCT2
          } : begin
            sum[0] = acc_t'(64) * p0 + acc_t'(83) * p2 + acc_t'(36) * p3;
            sum[1] = acc_t'(64) * p1 + acc_t'(36) * p2 - acc_t'(83) * p3;
            sum[2] = acc_t'(64) * p1 - acc_t'(36) * p2 + acc_t'(83) * p3;
            sum[3] = acc_t'(64) * p0 - acc_t'(83) * p2 - acc_t'(36) * p3;
          end
          {
            1'b1, KERNEL_DST7
          } : begin
            sum[0] = acc_t'(29) * p0 + acc_t'(55) * p1 + acc_t'(74) * p4;
            sum[1] = acc_t'(55) * p2 - acc_t'(29) * p1 + acc_t'(74) * p4;
            sum[2] = acc_t'(74) * p3;
            sum[3] = acc_t'(55) * p0 + acc_t'(29) * p2 - acc_t'(74) * p4;
          end
          {
            1'b1, KERNEL_DCT8
          } : begin
            sum[0] = acc_t'(55) * p0 + acc_t'(29) * p2 + acc_t'(74) * p4;
            sum[1] = acc_t'(74) * p3;
            sum[2] = acc_t'(55) * p2 - acc_t'(29) * p1 - acc_t'(74) * p4;
            sum[3] = acc_t'(29) * p0 + acc_t'(55) * p1 - acc_t'(74) * p4;
          end
          default: begin
            sum[0] = acc_t'(64) * (p0 + p1);
            sum[1] = acc_t'(83) * p2 + acc_t'(36) * p3;
            sum[2] = acc_t'(64) * (p0 - p1);
            sum[3] = acc_t'(36) * p2 - acc_t'(83) * p3;
          end
        endcase
        for (int k = 0; k < BLOCK4_SIZE; k++) begin
          xform_loop_vectors[v][k] <= output_sample((sum[k] + rounding) >>> shift_s1);
        end
      end
    end
  end

endmodule
