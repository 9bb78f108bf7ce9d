// Assertions of the search lane: requests taken, beats on their table counts, gathers not overrun.
module bly_search_lane_checker
  import bly_pkg::*;
  import bly_tools_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [3:0]                               request_valid,
    input logic [3:0]                               pred_ready,
    input logic [3:0]                               pred_valid,
    input logic [3:0]                               pred_first,
    input logic [3:0]                               beat_expected,
    input logic [3:0]                               first_expected,
    input logic [3:0][3:0]                          gather_written,
    input logic [3:0][3:0]                          gather_taken,
    input logic [3:0][3:0]                          gather_full,
    input logic [3:0]                               angle_read,
    input logic [3:0][BLOCK_ID_W-1:0]               angle_block
);

  for (genvar i = 0; i < 4; i++) begin : g_predictor
    a_request_taken :
    assert property (@(posedge clk) disable iff (!rst_n) request_valid[i] |-> pred_ready[i]);

    a_beat_on_table :
    assert property (@(posedge clk) disable iff (!rst_n) pred_valid[i] == beat_expected[i]);

    a_first_on_table :
    assert property (@(posedge clk) disable iff (!rst_n)
        pred_valid[i] |-> pred_first[i] == first_expected[i]);

    // Predictor i reads the angle store of bank i, or block 20.
    a_angle_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        angle_read[i] |-> angle_block[i] == BLOCK_ID_W'(20) ||
        angle_block[i] == BLOCK_ID_W'(16 + i) ||
        (angle_block[i] < BLOCK_ID_W'(16) && angle_block[i][1:0] == 2'(i)));

    for (genvar g = 0; g < 4; g++) begin : g_gather
      a_gather_taken_before_write :
      assert property (@(posedge clk) disable iff (!rst_n)
          gather_written[i][g] && gather_full[i][g] |-> gather_taken[i][g]);

      a_gather_taken_when_full :
      assert property (@(posedge clk) disable iff (!rst_n)
          gather_taken[i][g] |-> gather_full[i][g]);
    end
  end

endmodule

bind bly_search_lane bly_search_lane_checker u_search_lane_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .request_valid (valid_s2),
    .pred_ready    (pred_ready),
    .pred_valid    (pred_valid),
    .pred_first    (pred_first),
    .beat_expected ({write_entry[3].valid, write_entry[2].valid, write_entry[1].valid,
                     write_entry[0].valid}),
    .first_expected({write_entry[3].beat == '0, write_entry[2].beat == '0,
                     write_entry[1].beat == '0, write_entry[0].beat == '0}),
    .gather_written(gather_written),
    .gather_taken  (gather_taken),
    .gather_full   (gather_full),
    .angle_read    (lane_lists_angle_read),
    .angle_block   (lane_lists_angle_block)
);
