module bly_reset_sync_formal (
    input logic clk,
    input logic rst_n_in
);

  logic rst_n_out;
  logic rst_warn;
  logic rst_gate;

  bly_reset_sync u_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out),
      .rst_warn (rst_warn),
      .rst_gate (rst_gate)
  );

  // HISTORY
  // The synchronizer has no reset, so every check waits until the history covers three edges.
  logic [1:0] edges_q = 2'd0;
  logic [2:0] input_history_q;  // rst_n_in at the last three edges, newest in bit 0
  logic       warn_q;
  logic       out_q;

  always_ff @(posedge clk) begin
    if (edges_q != 2'd3) edges_q <= edges_q + 2'd1;
    input_history_q <= {input_history_q[1:0], rst_n_in};
    warn_q          <= rst_warn;
    out_q           <= rst_n_out;
  end

  // PROPERTIES
  always_comb begin
    if (edges_q == 2'd3) begin
      assert (rst_n_out == input_history_q[2]);  // third edge, both directions
      assert (rst_warn == (input_history_q[2] && !input_history_q[1]));  // second edge
      assert (!warn_q || !rst_n_out);
      assert (!(out_q && !rst_n_out) || warn_q);
      assert (!warn_q || !rst_warn);  // one cycle only
    end
    assert (rst_gate == (rst_n_out && !rst_warn));
  end

endmodule
