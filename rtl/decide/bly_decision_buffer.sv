// Decision record of the CTU in reconstruct, loaded from decide at the handoff.
module bly_decision_buffer
  import bly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic          decide_buffer_valid,
    input bly_decision_t decide_buffer_decision,

    output bly_decision_t decide_recon_decision
);

  // Decide keeps its own working copy, so this register is the second bank.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide_recon_decision <= '0;
    end else if (decide_buffer_valid) begin
      decide_recon_decision <= decide_buffer_decision;
    end
  end

endmodule
