// Assertions of the search stage: write counts, work finished on schedule, sorted lists.
module bly_search_checker
  import bly_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              busy,
    input logic           [SLOT_COUNT_W-1:0] count,
    input logic           [  BLOCK_ID_W-1:0] cand_block,
    input logic           [    BLOCK_ID_W:0] blocks_predicted,
    input logic                              gather_active,
    input logic           [             3:0] gather_valid_pipe,
    input logic                              pred_request,
    input logic                              pred_ready,
    input logic                              job_read,
    input logic                              satd_valid,
    input logic                              norm_valid,
    input logic                              search_decide_cand_valid,
    input bly_cand_list_t                    search_decide_cand_list,
    input logic                              search_rc_complexity_valid
);

  localparam int SATD_READ_COUNT = 198;
  localparam int SATD_DONE_COUNT = 220;

  // WRITE COUNTS
  a_cand_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_decide_cand_valid |->
      busy && count == SLOT_COUNT_W'(CAND_WRITE_COUNT) + SLOT_COUNT_W'(cand_block));

  a_cand_every_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count >= SLOT_COUNT_W'(CAND_WRITE_COUNT) &&
      count < SLOT_COUNT_W'(CAND_WRITE_COUNT + NUM_BLOCKS) |-> search_decide_cand_valid);

  a_complexity_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_rc_complexity_valid |-> busy && count == SLOT_COUNT_W'(SEARCH_COMPLEXITY_COUNT));

  // SCHEDULE
  // The copy has one read port, so the gather must be over before the jobs read it again.
  a_request_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) pred_request |-> pred_ready);

  a_gather_apart_from_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_read |-> !gather_active && gather_valid_pipe[0] == 1'b0);

  a_predictions_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(SATD_READ_COUNT) |->
      blocks_predicted == (BLOCK_ID_W + 1)'(NUM_BLOCKS) && !gather_active &&
      gather_valid_pipe == '0);

  a_satd_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count >= SLOT_COUNT_W'(SATD_DONE_COUNT) |-> !satd_valid && !norm_valid);

  // CANDIDATE LISTS
  function automatic logic list_sorted(input bly_cand_list_t list);
    for (int rank = 1; rank < CANDS_PER_BLOCK; rank++) begin
      if (list[rank].cost < list[rank-1].cost) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_list_sorted :
  assert property (@(posedge clk) disable iff (!rst_n) search_decide_cand_valid |-> list_sorted(
      search_decide_cand_list
  ));

endmodule

bind bly_search_stage bly_search_checker u_search_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .busy                      (seq_search_slot.busy),
    .count                     (seq_search_slot.count),
    .cand_block                (search_decide_cand_block),
    .blocks_predicted          (blocks_predicted),
    .gather_active             (gather_active),
    .gather_valid_pipe         (gather_valid_pipe),
    .pred_request              (pred_request),
    .pred_ready                (pred_ready),
    .job_read                  (job_read),
    .satd_valid                (satd_valid),
    .norm_valid                (norm_valid),
    .search_decide_cand_valid  (search_decide_cand_valid),
    .search_decide_cand_list   (search_decide_cand_list),
    .search_rc_complexity_valid(search_rc_complexity_valid)
);
