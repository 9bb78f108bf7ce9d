module bly_reset_sync_sva (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out,
    input logic rst_warn,
    input logic rst_gate
);

  // The synchronizer has no reset, so the checks wait for three edges of history.
  logic [1:0] edges_q = 2'd0;
  logic       warm;

  always_ff @(posedge clk) if (edges_q != 2'd3) edges_q <= edges_q + 2'd1;

  assign warm = (edges_q == 2'd3);

  a_out_third_edge :
  assert property (@(posedge clk) warm |-> rst_n_out == $past(rst_n_in, 3))
  else $error("reset output does not follow the input at the third edge");

  a_warn_second_edge :
  assert property (@(posedge clk) warm |-> rst_warn == ($past(rst_n_in, 3) && !$past(rst_n_in, 2)))
  else $error("reset warning not at the second edge after the input fell");

  a_warn_then_reset :
  assert property (@(posedge clk) warm && rst_warn |=> !rst_n_out)
  else $error("reset warning not followed by the reset");

  a_reset_after_warn :
  assert property (@(posedge clk) warm && $fell(rst_n_out) |-> $past(rst_warn))
  else $error("reset asserted without a warning cycle");

  a_warn_one_cycle :
  assert property (@(posedge clk) warm && rst_warn |=> !rst_warn)
  else $error("reset warning longer than one cycle");

  a_gate :
  assert property (@(posedge clk) warm |-> rst_gate == (rst_n_out && !rst_warn))
  else $error("reset gate is not out of reset and not warning");

endmodule

bind bly_reset_sync bly_reset_sync_sva u_reset_sync_sva (
    .clk      (clk),
    .rst_n_in (rst_n_in),
    .rst_n_out(rst_n_out),
    .rst_warn (rst_warn),
    .rst_gate (rst_gate)
);
