module bly_reset_sync_sva (
    input logic clk,
    input logic rst_n_in,
    input logic rst_n_out,
    input logic rst_warn,
    input logic rst_gate,
    input logic rst_warn_next,
    input logic rst_gate_next
);

  // The synchronizer has no reset, so the checks wait for four edges of history.
  logic [2:0] edges_q = 3'd0;
  logic       warm;

  always_ff @(posedge clk) if (edges_q != 3'd4) edges_q <= edges_q + 3'd1;

  assign warm = (edges_q == 3'd4);

  a_out_fourth_edge :
  assert property (@(posedge clk) warm |-> rst_n_out == $past(rst_n_in, 4))
  else $error("reset output does not follow the input at the fourth edge");

  a_warn_third_edge :
  assert property (@(posedge clk) warm |-> rst_warn == ($past(rst_n_in, 4) && !$past(rst_n_in, 3)))
  else $error("reset warning not at the third edge after the input fell");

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

  // LOOK-AHEAD
  a_warn_next :
  assert property (@(posedge clk) warm |-> ##1 rst_warn == $past(rst_warn_next))
  else $error("rst_warn_next differs from the warning of the next cycle");

  a_gate_next :
  assert property (@(posedge clk) warm |-> ##1 rst_gate == $past(rst_gate_next))
  else $error("rst_gate_next differs from the gate of the next cycle");

endmodule

bind bly_reset_sync bly_reset_sync_sva u_reset_sync_sva (
    .clk          (clk),
    .rst_n_in     (rst_n_in),
    .rst_n_out    (rst_n_out),
    .rst_warn     (rst_warn),
    .rst_gate     (rst_gate),
    .rst_warn_next(rst_warn_next),
    .rst_gate_next(rst_gate_next)
);
