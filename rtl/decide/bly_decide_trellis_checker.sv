// Assertions of decide's trellis schedule: feeds on their counts and levels back in time.
module bly_decide_trellis_checker
  import bly_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic             [SLOT_COUNT_W-1:0] slot_count,
    input logic                                slot_active,
    input logic                                dq_en,
    input logic                                turn_low,  // turn of engine 0
    input logic                                turn_high,  // turn of engine 1
    input logic             [TRELLIS_FEEDS-1:0] feed_read,
    input logic             [TRELLIS_FEEDS-1:0] feed_valid,
    input logic             [TRELLIS_FEEDS-1:0] feed_start,
    input logic             [TRELLIS_FEEDS-1:0] feed_start_ready,
    input logic             [TRELLIS_FEEDS-1:0][4:0] feed_tus_started,
    input logic             [TRELLIS_FEEDS-1:0][4:0] feed_tus_done,
    input logic             [  BEAT_INDEX_W:0] coef_beats_written,
    input logic                                rates_ready,
    input logic                                level_read,
    input logic             [BEAT_INDEX_W-1:0] read_beat
);

  // Cycles from the last quad of a TU to its last level group, at most, by size code.
  localparam int DRAIN[3] = '{47, 29, LARGE_DRAIN};

  function automatic int feed_groups(input int feed);
    return 1 << (2 * int'(TRELLIS_FEED[feed].log2_size_m2));
  endfunction

  // Count in which TU i of a feed writes its last level group, at the latest.
  function automatic int done_count(input int feed, input int tu);
    return int'(TRELLIS_FEED[feed].first_read) + tu * int'(TRELLIS_FEED[feed].period) +
        8 * feed_groups(feed) + 1 + DRAIN[TRELLIS_FEED[feed].log2_size_m2];
  endfunction

  // Beats of the work order before and including TU order.
  function automatic int beats_through(input int order);
    if (order == 0) return 16;
    if (order <= QUADRANTS) return 16 + 4 * order;
    return 32 + order - QUADRANTS;
  endfunction

  function automatic int feed_of_beat(input int beat);
    int order;
    order = int'(beat_order(beat));
    for (int feed = 0; feed < TRELLIS_FEEDS; feed++) begin
      if (order >= int'(TRELLIS_FEED[feed].first_order) &&
          order < int'(TRELLIS_FEED[feed].first_order) + int'(TRELLIS_FEED[feed].tus)) begin
        return feed;
      end
    end
    return 0;
  endfunction

  // SLOT
  a_slot_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_active && slot_count != SLOT_COUNT_W'(SLOT_CYCLES - 1) |=>
      slot_count == $past(slot_count) + 1'b1);

  a_slot_wraps :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_active && slot_count == SLOT_COUNT_W'(SLOT_CYCLES - 1) |=> slot_count == '0);

  // FEEDS
  a_one_store_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(feed_read));

  a_feed_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      (feed_valid[0] |-> turn_low == 1'b0) and (feed_valid[1] |-> turn_low == 1'b1) and
      (feed_valid[2] |-> turn_high == 1'b0) and (feed_valid[3] |-> turn_high == 1'b1));

  a_rates_before_quads :
  assert property (@(posedge clk) disable iff (!rst_n) feed_valid != '0 |-> rates_ready);

  a_start_finds_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      (feed_start & ~feed_start_ready) == '0);

  for (genvar feed = 0; feed < TRELLIS_FEEDS; feed++) begin : g_feed
    // The read of a TU's first group follows the last write of its coefficients.
    a_coefficients_stored :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_read[feed] && slot_active && int'(slot_count) ==
        int'(TRELLIS_FEED[feed].first_read) +
        int'(feed_tus_started[feed]) * int'(TRELLIS_FEED[feed].period) |->
        int'(coef_beats_written) >=
        beats_through(int'(TRELLIS_FEED[feed].first_order) + int'(feed_tus_started[feed])));

    a_start_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_start[feed] |-> slot_active && int'(slot_count) ==
        int'(TRELLIS_FEED[feed].first_read) + FEED_READ_LEAD +
        int'(feed_tus_started[feed]) * int'(TRELLIS_FEED[feed].period));

    for (genvar tu = 0; tu < int'(TRELLIS_FEED[feed].tus); tu++) begin : g_tu
      a_levels_by_count :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_active && dq_en && int'(slot_count) == done_count(feed, tu) + 1 |->
          int'(feed_tus_done[feed]) > tu);
    end
  end

  // LEVEL READER
  a_levels_present :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_read |-> int'(feed_tus_done[feed_of_beat(int'(read_beat))]) >
      int'(beat_order(int'(read_beat))) -
      int'(TRELLIS_FEED[feed_of_beat(int'(read_beat))].first_order));

  a_all_levels_by_costs :
  assert property (@(posedge clk) disable iff (!rst_n)
      slot_active && dq_en && slot_count == SLOT_COUNT_W'(COST_COUNT) |->
      feed_tus_done[0] == 5'd1 && feed_tus_done[1] == 5'd4 && feed_tus_done[2] == 5'd8 &&
      feed_tus_done[3] == 5'd8);

endmodule

bind bly_decide_trellis bly_decide_trellis_checker u_trellis_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_count        (slot_count),
    .slot_active       (slot_active),
    .dq_en             (dq_en),
    .turn_low          (g_engine[0].turn),
    .turn_high         (g_engine[1].turn),
    .feed_read         (feed_read),
    .feed_valid        (feed_valid),
    .feed_start        (feed_start),
    .feed_start_ready  (feed_start_ready),
    .feed_tus_started  (feed_tus_started),
    .feed_tus_done     (feed_tus_done),
    .coef_beats_written(coef_beats_written),
    .rates_ready       (rates_ready),
    .level_read        (level_read),
    .read_beat         (read_beat)
);
