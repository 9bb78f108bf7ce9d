// Assertions of the trellis step, bound into every instance.
module bly_trellis_step_checker #(
    parameter int LATENCY = 14
) (
    input logic clk,
    input logic rst_n,

    input logic stage_step_valid,
    input logic stage_step_slot,
    input logic stage_step_first,
    input logic step_stage_valid
);

  // PAIR SPACING
  // The metric loop takes two cycles, so a slot's next pair must not follow in the next cycle.
  logic last_valid_q;
  logic last_slot_q;
  logic [1:0] started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_slot_q  <= 1'b0;
      started_q    <= '0;
    end else begin
      last_valid_q <= stage_step_valid;
      if (stage_step_valid) begin
        last_slot_q <= stage_step_slot;
        started_q[stage_step_slot] <= 1'b1;
      end
    end
  end

  slot_pairs_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_step_valid && last_valid_q |-> stage_step_slot != last_slot_q);

  // Every TU starts with its first pair, so a slot's metrics are never read before they are set.
  first_pair_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_step_valid && !started_q[stage_step_slot] |-> stage_step_first);

  // LATENCY
  step_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_step_valid |-> ##LATENCY step_stage_valid);

endmodule
