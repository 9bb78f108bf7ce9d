// Context snapshot held from decide's slot start and the trellis rate tables built from it.
module bly_recon_rates
  import bly_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bly_slot_t       seq_decide_slot,
    input bly_ctx_states_t ec_recon_ctx_states,

    input logic                  top_rates_start,  // count 0 of a reconstruct slot with a token
    input logic       [QP_W-1:0] top_rates_qp,
    input bly_depth_e            top_rates_depth,

    output logic                  rates_top_valid,
    output bly_trellis_rate_set_t rates_top_set
);

  // SNAPSHOT
  // Decide takes the same states at the same pulse. Reconstruct receives this CTU exactly one
  // slot later, when the builder takes the held value and decide may already take the next one.
  bly_ctx_states_t held_states;

  always_ff @(posedge clk) begin
    if (seq_decide_slot.start) held_states <= ec_recon_ctx_states;
  end

  // RATE TABLES
  bly_trellis_rates u_builder (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_rates_start (top_rates_start),
      .stage_rates_states(held_states),
      .stage_rates_lambda(bly_decide_pkg::decide_lambda(top_rates_qp)),
      .stage_rates_depth (top_rates_depth),
      .rates_stage_valid (rates_top_valid),
      .rates_stage_set   (rates_top_set)
  );

  logic unused;
  assign unused = ^{seq_decide_slot.busy, seq_decide_slot.count, seq_decide_slot.token};

endmodule
