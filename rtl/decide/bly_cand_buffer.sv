// Candidate set of the CTU in decide, loaded from search at the handoff.
module bly_cand_buffer
  import bly_pkg::*;
(
    input logic clk,

    input logic          search_decide_cand_valid,
    input bly_cand_set_t search_decide_cand,

    output bly_cand_set_t buffer_decide_cand
);

  // Search keeps its own working copy, so this register is the second bank. It holds data only,
  // and decide reads it only in a slot that follows a load, so it has no reset.
  always_ff @(posedge clk) begin
    if (search_decide_cand_valid) begin
      buffer_decide_cand <= search_decide_cand;
    end
  end

endmodule
