// Reset synchronizer that times assertion as well as release.
module bly_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic rst_warn,
    output logic rst_gate    // out of reset and not warning, for use as data
);

  // SYNCHRONIZER
  // No flop here has an asynchronous reset, so assertion also reaches the logic on a clock edge
  // and the warning can precede it by exactly one cycle. clk must run while rst_n_in is low.
  // sample_q[0] can be metastable, so nothing but sample_q[1] reads it.
  logic [1:0] sample_q;
  logic       reset_n_q;

  always_ff @(posedge clk) begin
    sample_q  <= {sample_q[0], rst_n_in};
    reset_n_q <= sample_q[1];
  end

  assign rst_n_out = reset_n_q;
  assign rst_warn  = reset_n_q & ~sample_q[1];
  assign rst_gate  = reset_n_q & sample_q[1];

endmodule
