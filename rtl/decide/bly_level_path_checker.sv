// Assertions of a level path against the traceback counts of the decide table.
module bly_level_path_checker
  import bly_pkg::*;
  import bly_trellis_pkg::*;
  import bly_decide_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic stage_path_dq_en,

    input logic [DECIDE_ENGINES-1:0]                    taken,
    input logic [DECIDE_ENGINES-1:0][GROUP_INDEX_W-1:0] trellis_path_group,
    input logic                                         due_q,
    input logic [GROUP_INDEX_W-1:0]                     due_group
);

  logic [GROUP_INDEX_W-1:0] taken_group;

  always_comb begin
    taken_group = '0;
    for (int engine = 0; engine < DECIDE_ENGINES; engine++) begin
      if (taken[engine]) taken_group = taken_group | trellis_path_group[engine];
    end
  end

  one_group_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(taken));

  group_on_count :
  assert property (@(posedge clk) disable iff (!rst_n) |taken |-> due_q);

  due_group_arrives :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_q && stage_path_dq_en |-> |taken && taken_group == due_group);

endmodule
