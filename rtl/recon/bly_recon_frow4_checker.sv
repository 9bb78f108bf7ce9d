// Range assertion of the 4x4 loop's forward row pass.
module bly_recon_frow4_checker
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter int ACC_W = RESID_W + 9
) (
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               loop_row_valid,
    input logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][ACC_W-1:0] row_sum
);

  // The pass drops the clip of the Forward transform, which is only safe while every residual is
  // the difference of two samples.
  logic in_range;

  always_comb begin
    in_range = 1'b1;
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int k = 0; k < BLOCK4_SIZE; k++) begin
        if ($signed(row_sum[y][k]) > 32767 || $signed(row_sum[y][k]) < -32768) in_range = 1'b0;
      end
    end
  end

  a_row_pass_in_16_bits :
  assert property (@(posedge clk) disable iff (!rst_n) loop_row_valid |-> in_range);

endmodule

bind bly_recon_frow4 bly_recon_frow4_checker #(
    .ACC_W(ACC_W)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .loop_row_valid(loop_row_valid),
    .row_sum       (row_sum)
);
