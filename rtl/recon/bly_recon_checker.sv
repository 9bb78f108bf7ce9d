// Schedule and hand-off assertions of the reconstruct stage.
module bly_recon_checker
  import bly_pkg::*;
  import bly_recon_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              start,
    input logic                              busy,
    input logic           [SLOT_COUNT_W-1:0] count,
    input logic                              ec_recon_commit_valid,
    input logic                              recon_ec_fallback_valid,
    input logic                              recon_ec_level_valid,
    input logic                              recon_ec_tu_valid,
    input logic                              recon_nbr_bottom_valid,
    input logic                              loop_copy_read,
    input logic                              fallback_copy_read,
    input logic                              chroma_copy_read,
    input logic                              engine_copy_read,
    input logic                              luma_check_issue,
    input logic                              luma_check_engine_busy,
    input logic                              luma_check_rows_pending,
    input logic                              luma_check_stall,
    input logic                              luma_check_overflow,
    input logic                              luma_check_loop_prepare,
    input bly_luma_mode_t                    luma_check_prep_mode,
    input logic                              luma_check_loop_table,
    input logic                              luma_check_engine_table,
    input logic                              luma_check_loop_issue,
    input bly_luma_mode_t                    luma_check_loop_mode,
    input logic                              luma_check_loop_level,
    input logic                              luma_check_loop_done,
    input logic                              chroma_check_issue,
    input logic                              chroma_check_engine_busy,
    input logic                              chroma_check_trellis_busy,
    input logic                              chroma_check_rows_pending,
    input logic                              chroma_check_stall,
    input logic                              chroma_check_overflow,
    input logic                              notice_overflow,
    input logic                              dq_en,
    input logic                              rates_valid
);

  localparam int LUMA_DONE_COUNT = LUMA_START_COUNT + 16 * BLOCK4_CYCLES;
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
    recon_nbr_bottom_valid == (busy && (count == SLOT_COUNT_W'(HANDOFF_COUNT))));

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

  // 4X4 LOOP
  // The next block gathers its references from this one at the start of its window.
  if (LOOP4_CYCLES > BLOCK4_CYCLES) begin : g_loop4_budget
    $error(
        "4x4 loop of %0d cycles exceeds the %0d-cycle block window", LOOP4_CYCLES, BLOCK4_CYCLES
    );
  end

  // Age of the block in the loop, 1 in the cycle after its issue.
  localparam int AGE_W = $clog2(BLOCK4_CYCLES);
  localparam int LOOP4_BLOCKS = 16;

  logic [AGE_W-1:0] loop_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loop_age <= '0;
    else if (luma_check_loop_issue) loop_age <= AGE_W'(1);
    else if (loop_age != '0 && loop_age < AGE_W'(BLOCK4_CYCLES - 1)) loop_age <= loop_age + 1'b1;
    else loop_age <= '0;
  end

  a_loop4_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_loop_done == (loop_age == AGE_W'(LOOP4_CYCLES - 1)));

  a_loop4_levels :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_loop_level == (loop_age == AGE_W'(LOOP4_LEVEL_CYCLE)));

  // Window counts of the loop: preparation at 21 + 20 b, issue at 24 + 20 b.
  function automatic logic window_count(input logic [SLOT_COUNT_W-1:0] value, input int first);
    logic found;
    found = 1'b0;
    for (int b = 0; b < LOOP4_BLOCKS; b++) begin
      if (value == SLOT_COUNT_W'(first + b * BLOCK4_CYCLES)) found = 1'b1;
    end
    return found;
  endfunction

  a_loop4_issue_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_loop_issue |-> busy && window_count(count, LUMA_START_COUNT));

  a_loop4_prepare_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_loop_prepare |->
        busy && window_count(count, LUMA_START_COUNT - LOOP4_PREP_CYCLES));

  // Every block runs with the values prepared for its own mode.
  a_loop4_prepared :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_loop_issue |-> $past(luma_check_loop_prepare, LOOP4_PREP_CYCLES) &&
        (luma_check_loop_mode == $past(luma_check_prep_mode, LOOP4_PREP_CYCLES)));

  // MIP TABLE PORT
  // The port returns one row for one request, so a second reader in the same cycle would take the
  // other's weights.
  a_loop4_table_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    luma_check_loop_table |-> luma_check_loop_prepare);

  a_table_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(luma_check_loop_table && luma_check_engine_table));

  // RATE TABLES
  // The loop's first trellis reads its table in cycle 8 of block 0, after count 24.
  a_rates_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && dq_en && (count >= SLOT_COUNT_W'(LUMA_START_COUNT)) |-> rates_valid);

  // CHROMA WINDOWS
  // With dependent quantization the Cr TU may enter the engine once the Cb TU has left the
  // trellis, so the engine holds at most two TUs.
  a_chroma_window_closed :
  assert property (@(posedge clk) disable iff (!rst_n)
    chroma_check_issue && !dq_en |-> !chroma_check_engine_busy && !chroma_check_rows_pending);

  a_chroma_trellis_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    chroma_check_issue && dq_en |-> !chroma_check_trellis_busy);

  a_chroma_done :
  assert property (@(posedge clk) disable iff (!rst_n)
    busy && (count == SLOT_COUNT_W'(dq_en ? DQ_CHROMA_DONE_COUNT : CHROMA_DONE_COUNT)) |->
        !chroma_check_engine_busy && !chroma_check_rows_pending);

  // CTU COPY READ PORT
  // Every reader expects its beat exactly PLANE_READ_LATENCY cycles after its request, so a
  // request that loses the port would leave its beat late.
  a_copy_read_alone :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {loop_copy_read, fallback_copy_read, chroma_copy_read, engine_copy_read}
  ));

  a_copy_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    loop_copy_read || fallback_copy_read || chroma_copy_read || engine_copy_read |-> busy);

  // The TU engine reads beat b at issue + 8 + b in every mode, MIP included, which keeps its reads
  // clear of the chroma lane's.
  localparam int ENGINE_READ_DELAY = 8;

  logic engine_issue;

  assign engine_issue = luma_check_issue && !luma_check_loop_issue;

  a_engine_first_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_issue |-> ##ENGINE_READ_DELAY engine_copy_read);

  a_engine_read_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_copy_read && !$past(engine_copy_read) |-> $past(engine_issue, ENGINE_READ_DELAY));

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
    .loop_copy_read           (luma_top_loop_read),
    .fallback_copy_read       (fallback_top_read),
    .chroma_copy_read         (chroma_top_read),
    .engine_copy_read         (luma_top_engine_read),
    .luma_check_issue         (luma_check_issue),
    .luma_check_engine_busy   (luma_check_engine_busy),
    .luma_check_rows_pending  (luma_check_rows_pending),
    .luma_check_stall         (luma_check_stall),
    .luma_check_overflow      (luma_check_overflow),
    .luma_check_loop_prepare  (luma_check_loop_prepare),
    .luma_check_prep_mode     (luma_check_prep_mode),
    .luma_check_loop_table    (luma_check_loop_table),
    .luma_check_engine_table  (luma_check_engine_table),
    .luma_check_loop_issue    (luma_check_loop_issue),
    .luma_check_loop_mode     (luma_check_loop_mode),
    .luma_check_loop_level    (luma_check_loop_level),
    .luma_check_loop_done     (luma_check_loop_done),
    .chroma_check_issue       (chroma_check_issue),
    .chroma_check_engine_busy (chroma_check_engine_busy),
    .chroma_check_trellis_busy(chroma_check_trellis_busy),
    .chroma_check_rows_pending(chroma_check_rows_pending),
    .chroma_check_stall       (chroma_check_stall),
    .chroma_check_overflow    (chroma_check_overflow),
    .notice_overflow          (notice_overflow),
    .dq_en                    (frame_ctx.dq_en),
    .rates_valid              (rates_top_valid)
);
