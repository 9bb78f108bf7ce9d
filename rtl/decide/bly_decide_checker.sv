// Assertions of the decide stage: work finished on schedule and a well-formed decision.
module bly_decide_checker
  import bly_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             busy,
    input logic          [SLOT_COUNT_W-1:0] count,
    input logic                             request_pending,
    input logic                             fwd_running,
    input logic          [    BLOCK_ID_W:0] tus_rated,
    input logic          [    BLOCK_ID_W:0] tus_measured,
    input logic                             queue_push,
    input logic                             queue_pop,
    input logic          [             5:0] queue_fill,
    input logic                             decision_valid,
    input bly_decision_t                    decision
);

  localparam int COST_COUNT = 300;
  localparam int QUEUE_DEPTH = 32;
  localparam int HANDOFF_COUNT = SLOT_CYCLES - 1;

  // SCHEDULE
  a_tus_done_before_costs :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(COST_COUNT) |->
      !request_pending && !fwd_running && tus_rated == (BLOCK_ID_W + 1)'(NUM_BLOCKS) &&
      tus_measured == (BLOCK_ID_W + 1)'(NUM_BLOCKS));

  // COEFFICIENT QUEUE
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_push && !queue_pop |-> queue_fill < 6'(QUEUE_DEPTH));

  a_queue_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_fill != '0);

  a_queue_empty_at_costs :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(COST_COUNT) |-> queue_fill == '0);

  a_decision_at_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> busy && count == SLOT_COUNT_W'(HANDOFF_COUNT));

  // DECISION RECORD
  // Every position that starts no CU holds zero in the mode and MTS fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic record_well_formed(input bly_decision_t record);
    logic [CTU_SIZE-1:0] starts;
    starts = '0;
    if (!record.split16) begin
      starts[0] = 1'b1;
      if (record.split8 != '0) return 1'b0;
    end else begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        starts[4*quadrant] = 1'b1;
        if (record.split8[quadrant]) starts[4*quadrant+:4] = 4'b1111;
      end
    end
    for (int position = 0; position < CTU_SIZE; position++) begin
      if (!starts[position] && (record.luma_mode[position] != '0 || record.mts[position] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_decision_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> record_well_formed(
      decision
  ));

endmodule

bind bly_decide_stage bly_decide_checker u_decide_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(seq_decide_slot.busy),
    .count(seq_decide_slot.count),
    .request_pending(request_pending),
    .fwd_running(fwd_running),
    .tus_rated(tus_rated),
    .tus_measured(tus_measured),
    .queue_push(dequant_valid),
    .queue_pop(inverse_issue),
    .queue_fill(queue_fill),
    .decision_valid (seq_decide_slot.busy && seq_decide_slot.count == SLOT_COUNT_W'(SLOT_CYCLES - 1)),
    .decision(decision)
);
