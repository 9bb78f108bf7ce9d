// Assertions of the search stage: handoff counts, work finished on schedule, sorted lists.
module bly_search_checker
  import bly_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             busy,
    input logic          [SLOT_COUNT_W-1:0] count,
    input logic          [    BLOCK_ID_W:0] blocks_predicted,
    input logic                             request_pending,
    input logic                             satd_valid,
    input logic                             norm_valid,
    input logic                             search_decide_cand_valid,
    input bly_cand_set_t                    search_decide_cand,
    input logic                             search_rc_complexity_valid
);

  localparam int SATD_ISSUE_COUNT = 200;
  localparam int SATD_DONE_COUNT = 220;
  localparam int HANDOFF_COUNT = SLOT_CYCLES - 1;

  // HANDOFF COUNTS
  a_cand_at_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_decide_cand_valid |-> busy && count == SLOT_COUNT_W'(HANDOFF_COUNT));

  a_complexity_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_rc_complexity_valid |-> busy && count == SLOT_COUNT_W'(SEARCH_COMPLEXITY_COUNT));

  // SCHEDULE
  a_predictions_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(SATD_ISSUE_COUNT) |->
      blocks_predicted == (BLOCK_ID_W + 1)'(NUM_BLOCKS) && !request_pending);

  a_satd_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count >= SLOT_COUNT_W'(SATD_DONE_COUNT) |-> !satd_valid && !norm_valid);

  // CANDIDATE LISTS
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic lists_sorted(input bly_cand_set_t cand);
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      for (int rank = 1; rank < CANDS_PER_BLOCK; rank++) begin
        if (cand.luma[block][rank].cost < cand.luma[block][rank-1].cost) return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_lists_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) search_decide_cand_valid |-> lists_sorted(
      search_decide_cand
  ));

endmodule

bind bly_search_stage bly_search_checker u_search_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .busy                      (seq_search_slot.busy),
    .count                     (seq_search_slot.count),
    .blocks_predicted          (blocks_predicted),
    .request_pending           (request_pending),
    .satd_valid                (satd_valid),
    .norm_valid                (norm_valid),
    .search_decide_cand_valid  (search_decide_cand_valid),
    .search_decide_cand        (search_decide_cand),
    .search_rc_complexity_valid(search_rc_complexity_valid)
);
