// Assertions of the trellis engine, bound into every instance.
module bly_trellis_checker
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                     turn_q,
    input logic [TRELLIS_SLOTS-1:0]                 trellis_stage_ready,
    input logic                                     stage_trellis_valid,
    input logic                                     stage_trellis_slot,
    input logic                                     stage_trellis_first,
    input logic                                     stage_trellis_last,
    input logic                                     final_valid_q,
    input logic                                     final_slot_q,
    input logic                                     final_bank_q,
    input logic [TRELLIS_SLOTS-1:0][1:0]            pending_q,
    input logic                                     read_enable,
    input logic [5:0]                               read_address,
    input logic                                     write_enable,
    input bly_trellis_tu_t                          step_tu,
    input logic                                     step_valid,
    input logic                                     step_slot,
    input logic                                     write_bank,
    input logic [PAIR_INDEX_W-1:0]                  write_pair,
    input logic                                     trellis_stage_valid,
    input logic                                     trellis_stage_slot,
    input logic                                     trellis_stage_first,
    input logic [GROUP_INDEX_W-1:0]                 trellis_stage_group
);

  // INPUT RULES
  pair_on_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_trellis_valid |-> stage_trellis_slot == turn_q);

  first_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_trellis_valid && stage_trellis_first |-> trellis_stage_ready[stage_trellis_slot]);

  // The rate table must be the one of the TU's size and component.
  table_of_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid |-> (step_tu.table_index == TABLE_CHROMA8 ? step_tu.log2_size_m2 == 2'd1 :
                      step_tu.log2_size_m2 == 2'(step_tu.table_index)));

  // A TU of a single pair would be first and last at once, which no TU size gives.
  no_single_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_trellis_valid |-> !(stage_trellis_first && stage_trellis_last));

  // DECISION RAM
  read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable && write_enable |->
      read_address != {step_slot, write_bank, write_pair[PAIR_INDEX_W-1:3]});

  pending_not_lost :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid_q |-> !pending_q[final_slot_q][final_bank_q]);

  // LEVEL ORDER
  logic [TRELLIS_SLOTS-1:0][GROUP_INDEX_W-1:0] next_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_group_q <= '0;
    end else if (trellis_stage_valid) begin
      next_group_q[trellis_stage_slot] <= trellis_stage_group + GROUP_INDEX_W'(1);
    end
  end

  groups_ascend :
  assert property (@(posedge clk) disable iff (!rst_n)
      trellis_stage_valid && !trellis_stage_first |->
      trellis_stage_group == next_group_q[trellis_stage_slot]);

  first_group_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      trellis_stage_valid && trellis_stage_first |-> trellis_stage_group == '0);

endmodule
