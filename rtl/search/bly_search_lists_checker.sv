// Assertions of the search lists: word update spacing, block 20 angles on time, readout quiet.
module bly_search_lists_checker
  import bly_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    busy,
    input logic [SLOT_COUNT_W-1:0] count,
    input logic [1:0][3:0]         update_read,
    input logic [1:0][2:0]         update_read_word,
    input logic [1:0]              block20_done,
    input logic                    lists_stage_valid,
    input bly_cand_list_t          lists_stage_list
);

  localparam int A1_COUNT = 181;
  localparam int A2_COUNT = 218;
  localparam int STEP1_MODES_16 = 11;
  localparam int READOUT_COUNT = CAND_WRITE_COUNT - 3;

  // A word is read, changed and written over three cycles.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    for (genvar bank = 0; bank < 4; bank++) begin : g_bank
      a_word_spacing :
      assert property (@(posedge clk) disable iff (!rst_n)
          update_read[lane][bank] |->
          !($past(update_read[lane][bank], 1) &&
            $past(update_read_word[lane], 1) == update_read_word[lane]) &&
          !($past(update_read[lane][bank], 2) &&
            $past(update_read_word[lane], 2) == update_read_word[lane]));
    end

    a_quiet_at_readout :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy && count >= SLOT_COUNT_W'(READOUT_COUNT) |->
        update_read[lane] == '0 && !block20_done[lane]);
  end

  // Block 20 results of the predictor lane, counted from the start of the slot. The result written
  // at A1_COUNT is the last one the count after it may see.
  logic [4:0] done16;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done16 <= '0;
    end else if (busy && count == '0) begin
      done16 <= '0;
    end else if (block20_done[0]) begin
      done16 <= done16 + 1'b1;
    end
  end

  a_block20_a1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(A1_COUNT + 1) |-> done16 == 5'(STEP1_MODES_16));

  a_block20_a2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(A2_COUNT + 1) |-> done16 == 5'(STEP1_MODES_16 + 2));

  a_list_sorted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lists_stage_valid |->
      {lists_stage_list[0].cost, lists_stage_list[0].mode} <=
      {lists_stage_list[1].cost, lists_stage_list[1].mode} &&
      {lists_stage_list[1].cost, lists_stage_list[1].mode} <=
      {lists_stage_list[2].cost, lists_stage_list[2].mode});

endmodule

bind bly_search_lists bly_search_lists_checker u_search_lists_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .busy             (stage_lists_slot.busy),
    .count            (stage_lists_slot.count),
    .update_read      (update_read),
    .update_read_word (update_read_word),
    .block20_done     (block20_done),
    .lists_stage_valid(lists_stage_valid),
    .lists_stage_list (lists_stage_list)
);
