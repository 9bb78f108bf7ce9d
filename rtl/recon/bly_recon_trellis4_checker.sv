// Bound checker of the 4x4 loop trellis.
module bly_recon_trellis4_checker (
    input logic clk,
    input logic rst_n,
    input logic trellis_check_valid,  // cycle 9
    input logic trellis_check_steps_high
);

  // Whole steps of 52429 or more would need the cap on whole steps and levels, which the tree
  // does not apply.
  assert property (@(posedge clk) disable iff (!rst_n)
    trellis_check_valid |-> !trellis_check_steps_high);

endmodule

bind bly_recon_trellis4 bly_recon_trellis4_checker u_trellis4_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .trellis_check_valid     (valid_s9),
    .trellis_check_steps_high(steps_high_s9)
);
