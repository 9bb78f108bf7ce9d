module bly_reset_sync_formal (
    input logic clk,
    input logic rst_n_in
);

  logic rst_n_out;
  logic rst_warn;
  logic rst_gate;
  logic rst_warn_next;
  logic rst_gate_next;

  bly_reset_sync u_sync (
      .clk          (clk),
      .rst_n_in     (rst_n_in),
      .rst_n_out    (rst_n_out),
      .rst_warn     (rst_warn),
      .rst_gate     (rst_gate),
      .rst_warn_next(rst_warn_next),
      .rst_gate_next(rst_gate_next)
  );

  // HISTORY
  // The synchronizer has no reset, so the edge checks wait until the history covers four edges.
  // The look-ahead checks need one edge only, because the next cycle's warning and gate are a
  // function of the synchronizer's state, whatever it started from.
  logic [2:0] edges_q = 3'd0;
  logic [3:0] input_history_q;  // rst_n_in at the last four edges, newest in bit 0
  logic       warn_q;
  logic       out_q;
  logic       warn_next_q;
  logic       gate_next_q;

  always_ff @(posedge clk) begin
    if (edges_q != 3'd4) edges_q <= edges_q + 3'd1;
    input_history_q <= {input_history_q[2:0], rst_n_in};
    warn_q          <= rst_warn;
    out_q           <= rst_n_out;
    warn_next_q     <= rst_warn_next;
    gate_next_q     <= rst_gate_next;
  end

  // PROPERTIES
  always_comb begin
    if (edges_q == 3'd4) begin
      assert (rst_n_out == input_history_q[3]);  // fourth edge, both directions
      assert (rst_warn == (input_history_q[3] && !input_history_q[2]));  // third edge
      assert (!warn_q || !rst_n_out);
      assert (!(out_q && !rst_n_out) || warn_q);
      assert (!warn_q || !rst_warn);  // one cycle only
    end
    if (edges_q != 3'd0) begin
      assert (warn_next_q == rst_warn);
      assert (gate_next_q == rst_gate);
    end
    assert (rst_gate == (rst_n_out && !rst_warn));
  end

endmodule
