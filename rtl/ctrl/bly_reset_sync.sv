// Reset synchronizer that times assertion as well as release.
module bly_reset_sync (
    input  logic clk,
    input  logic rst_n_in,
    output logic rst_n_out,
    output logic rst_warn,
    output logic rst_gate,       // out of reset and not warning, for use as data
    output logic rst_warn_next,  // rst_warn of the next cycle
    output logic rst_gate_next   // rst_gate of the next cycle
);

  // SYNCHRONIZER
  // No flop here has an asynchronous reset, so assertion also reaches the logic on a clock edge
  // and the warning can precede it by exactly one cycle. clk must run while rst_n_in is low.
  // sample_q[0] can be metastable, so nothing but sample_q[1] reads it.
  logic [2:0] sample_q;
  logic       reset_n_q;

  always_ff @(posedge clk) begin
    sample_q  <= {sample_q[1:0], rst_n_in};
    reset_n_q <= sample_q[2];
  end

  assign rst_n_out = reset_n_q;
  assign rst_warn = reset_n_q & ~sample_q[2];
  assign rst_gate = reset_n_q & sample_q[2];

  // LOOK-AHEAD
  // The third sampling flop exists so that the next cycle's warning and gate come from resolved
  // stages only. Units load flops of their own from these to gate output ports.
  assign rst_warn_next = sample_q[2] & ~sample_q[1];
  assign rst_gate_next = sample_q[2] & sample_q[1];

endmodule
