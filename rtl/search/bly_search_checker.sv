// Assertions of the search stage: write counts, work finished on schedule, sorted lists.
module bly_search_checker
  import bly_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              busy,
    input logic           [SLOT_COUNT_W-1:0] count,
    input logic           [  BLOCK_ID_W-1:0] cand_block,
    input logic                              lane_valid,
    input logic                              complexity_valid,
    input logic                              satd_valid,
    input logic           [             3:0] ref_valid,
    input logic           [             3:0] ref_chroma,
    input logic                              search_decide_cand_valid,
    input bly_cand_list_t                    search_decide_cand_list,
    input logic                              search_rc_complexity_valid,
    input logic                              mip_en,
    input logic                              mip_table_read,
    input logic                              mip_valid,
    input logic                              mip_job_valid,
    input logic                              mip_satd_valid
);

  localparam int COMPLEXITY_FIRST = 3;
  localparam int COMPLEXITY_JOBS = 4;
  localparam int LUMA_REF_COUNT = 17;  // last left luma sample registered at 16
  localparam int CHROMA_REF_COUNT = 25;  // last chroma left sample registered at 24
  localparam int SATD_DONE_COUNT = 254;  // last result at 253, in the lists at 255
  localparam int MIP_READ_FIRST = 28;
  localparam int MIP_READS_8X8 = 76;  // one row every four cycles from here
  localparam int MIP_READS_4X4 = 140;  // one row every 16 cycles from here
  localparam int MIP_READ_LAST = 395;
  localparam int MIP_SAMPLE_FIRST = 34;
  localparam int MIP_SAMPLE_LAST = 401;
  localparam int MIP_JOB_FIRST = 45;  // first job of the first 16x16 group at the Hadamard unit
  localparam int MIP_JOB_LAST = 412;  // block 15, so its list word is written at 421
  localparam int MIP_RESULT_LAST = 417;

  // WRITE COUNTS
  a_slot_length :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> count < SLOT_COUNT_W'(SLOT_CYCLES));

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
  // The complexity words and the lane's jobs share the Hadamard unit at disjoint counts.
  a_complexity_jobs :
  assert property (@(posedge clk) disable iff (!rst_n)
      complexity_valid |-> busy && count >= SLOT_COUNT_W'(COMPLEXITY_FIRST) &&
      count < SLOT_COUNT_W'(COMPLEXITY_FIRST + COMPLEXITY_JOBS) && !lane_valid);

  a_references_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_valid != '0 |-> busy && count >= SLOT_COUNT_W'(NBR_READY_COUNT) &&
      count >= SLOT_COUNT_W'(LUMA_REF_COUNT));

  a_chroma_references_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ref_valid & ref_chroma) != '0 |-> count >= SLOT_COUNT_W'(CHROMA_REF_COUNT));

  a_satd_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count >= SLOT_COUNT_W'(SATD_DONE_COUNT) |-> !satd_valid);

  // MIP LANE
  // The table is read 80 times a slot in its byte order, and the last job's list word is written
  // nine cycles after the job reaches the Hadamard unit.
  function automatic logic mip_read_expected(input logic [SLOT_COUNT_W-1:0] value);
    if (value < SLOT_COUNT_W'(MIP_READ_FIRST) || value > SLOT_COUNT_W'(MIP_READ_LAST)) return 1'b0;
    if (value < SLOT_COUNT_W'(MIP_READS_8X8)) return 1'b1;
    if (value < SLOT_COUNT_W'(MIP_READS_4X4)) return value[1:0] == 2'(MIP_READS_8X8 % 4);
    return value[3:0] == 4'(MIP_READS_4X4 % 16);
  endfunction

  a_mip_table_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      mip_table_read == (busy && mip_read_expected(count)));

  a_mip_samples_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      mip_valid |-> busy && count >= SLOT_COUNT_W'(MIP_SAMPLE_FIRST) &&
      count <= SLOT_COUNT_W'(MIP_SAMPLE_LAST));

  a_mip_last_sample :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(MIP_SAMPLE_LAST) |-> mip_valid);

  a_mip_jobs_in_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      mip_job_valid |-> busy && count >= SLOT_COUNT_W'(MIP_JOB_FIRST) &&
      count <= SLOT_COUNT_W'(MIP_JOB_LAST));

  a_mip_last_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(MIP_JOB_LAST) |-> mip_job_valid);

  a_mip_lists_final :
  assert property (@(posedge clk) disable iff (!rst_n)
      mip_satd_valid |-> busy && count <= SLOT_COUNT_W'(MIP_RESULT_LAST));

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

  // With MIP off the MIP jobs are empty, so every listed mode is a regular one.
  a_list_regular :
  assert property (@(posedge clk) disable iff (!rst_n)
      search_decide_cand_valid && !mip_en |-> !search_decide_cand_list[0].mode.mip &&
      !search_decide_cand_list[1].mode.mip && !search_decide_cand_list[2].mode.mip);

endmodule

bind bly_search_stage bly_search_checker u_search_checker (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .busy                      (seq_search_slot.busy),
    .count                     (seq_search_slot.count),
    .cand_block                (search_decide_cand_block),
    .lane_valid                (lane_valid),
    .complexity_valid          (complexity_valid),
    .satd_valid                (satd_valid),
    .ref_valid                 (ref_valid),
    .ref_chroma                (ref_chroma),
    .search_decide_cand_valid  (search_decide_cand_valid),
    .search_decide_cand_list   (search_decide_cand_list),
    .search_rc_complexity_valid(search_rc_complexity_valid),
    .mip_en                    (frame_ctx.mip_en),
    .mip_table_read            (mip_table_read),
    .mip_valid                 (mip_valid),
    .mip_job_valid             (mip_job_valid),
    .mip_satd_valid            (mip_satd_valid)
);
