// Schedule and hand-off assertions of the reconstruct stage.
module bly_recon_checker
  import bly_pkg::*;
  import bly_recon_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start,
    input logic                    busy,
    input logic [SLOT_COUNT_W-1:0] count,
    input logic                    ec_recon_commit_valid,
    input logic                    recon_ec_fallback_valid,
    input logic                    recon_ec_level_valid,
    input logic                    recon_ec_tu_valid,
    input logic                    recon_nbr_bottom_valid,
    input logic                    recon_obs_valid,
    input logic                    luma_check_issue,
    input logic                    luma_check_engine_busy,
    input logic                    luma_check_rows_pending,
    input logic                    luma_check_stall,
    input logic                    luma_check_overflow,
    input logic                    chroma_check_issue,
    input logic                    chroma_check_engine_busy,
    input logic                    chroma_check_rows_pending,
    input logic                    chroma_check_stall,
    input logic                    chroma_check_overflow,
    input logic                    notice_overflow
);

  localparam int LUMA_DONE_COUNT = LUMA_START_COUNT + 16 * BLOCK4_CYCLES;
  localparam int CHROMA_DONE_COUNT = CR_ISSUE_COUNT + CHROMA_TU_CYCLES;
  localparam int HANDOFF_COUNT = COMMIT_COUNT + 1;

  // SLOT
  a_start_at_zero :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> busy && (count == '0));

  a_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && (count != SLOT_COUNT_W'(SLOT_CYCLES - 1)) |=> busy && (count == $past(
      count
  ) + 1'b1));

  // COMMIT AND HAND-OFF
  a_commit_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    ec_recon_commit_valid == (busy && (count == SLOT_COUNT_W'(COMMIT_COUNT))));

  a_fallback_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    recon_ec_fallback_valid == (busy && (count == SLOT_COUNT_W'(FALLBACK_COUNT))));

  a_handoff_on_time :
  assert property (@(posedge clk) disable iff (!rst_n)
    recon_obs_valid == (busy && (count == SLOT_COUNT_W'(HANDOFF_COUNT))));

  a_bottom_with_observation :
  assert property (@(posedge clk) disable iff (!rst_n) recon_nbr_bottom_valid == recon_obs_valid);

  a_levels_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    recon_ec_level_valid || recon_ec_tu_valid |-> busy);

  // LUMA WINDOWS
  a_luma_window_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_issue |-> !luma_check_engine_busy && !luma_check_rows_pending);

  a_luma_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && (count == SLOT_COUNT_W'(LUMA_DONE_COUNT)) |->
        !luma_check_engine_busy && !luma_check_rows_pending);

  // CHROMA WINDOWS
  a_chroma_window_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    chroma_check_issue |-> !chroma_check_engine_busy && !chroma_check_rows_pending);

  a_chroma_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && (count == SLOT_COUNT_W'(CHROMA_DONE_COUNT)) |->
        !chroma_check_engine_busy && !chroma_check_rows_pending);

  // QUEUES AND STALLS
  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) !luma_check_stall && !chroma_check_stall);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
    !luma_check_overflow && !chroma_check_overflow && !notice_overflow);

endmodule

bind bly_recon_stage bly_recon_checker u_recon_checker (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .start                    (seq_recon_slot.start),
    .busy                     (seq_recon_slot.busy),
    .count                    (seq_recon_slot.count),
    .ec_recon_commit_valid    (ec_recon_commit_valid),
    .recon_ec_fallback_valid  (recon_ec_fallback_valid),
    .recon_ec_level_valid     (recon_ec_level_valid),
    .recon_ec_tu_valid        (recon_ec_tu_valid),
    .recon_nbr_bottom_valid   (recon_nbr_bottom_valid),
    .recon_obs_valid          (recon_obs_valid),
    .luma_check_issue         (luma_check_issue),
    .luma_check_engine_busy   (luma_check_engine_busy),
    .luma_check_rows_pending  (luma_check_rows_pending),
    .luma_check_stall         (luma_check_stall),
    .luma_check_overflow      (luma_check_overflow),
    .chroma_check_issue       (chroma_check_issue),
    .chroma_check_engine_busy (chroma_check_engine_busy),
    .chroma_check_rows_pending(chroma_check_rows_pending),
    .chroma_check_stall       (chroma_check_stall),
    .chroma_check_overflow    (chroma_check_overflow),
    .notice_overflow          (notice_overflow)
);
