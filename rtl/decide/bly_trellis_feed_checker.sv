// Assertions of the trellis feed against the decide table, bound into every instance.
module bly_trellis_feed_checker
  import bly_pkg::*;
  import bly_tools_pkg::*;
  import bly_trellis_pkg::*;
  import bly_decide_table_pkg::*;
#(
    parameter  bly_decide_path_e PATH  = PATH_8X8,
    localparam int               SLOTS = int'(FEED_SLOT_COUNT[PATH])
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOT_COUNT_W-1:0] stage_feed_count,
    input logic                    stage_feed_active,

    input logic                     former_feed_valid,
    input logic [GROUP_INDEX_W-1:0] former_feed_group,
    input bly_mts_tu_t              former_feed_tu,
    input logic                     select_feed_valid,
    input bly_mts_tu_t              select_feed_tu,

    input logic [SLOTS-1:0]                   feed_trellis_valid,
    input logic [SLOTS-1:0]                   feed_trellis_first,
    input logic [SLOTS-1:0][PATH_INDEX_W-1:0] index_q
);

  bly_decide_tu_plan_t former_plan;
  bly_decide_tu_plan_t select_plan;

  assign former_plan = DECIDE_PLAN[former_feed_tu.id];
  assign select_plan = DECIDE_PLAN[select_feed_tu.id];

  // INPUT COUNTS
  former_on_count :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_feed_active)
      former_feed_valid && former_plan.path == PATH |->
      stage_feed_count == former_plan.last_group - SLOT_COUNT_W'(former_feed_group));

  choice_on_count :
  assert property (@(posedge clk) disable iff (!rst_n || !stage_feed_active)
      select_feed_valid && select_plan.path == PATH |-> stage_feed_count == select_plan.choice);

  // QUADS
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam logic TURN = FEED_SLOT_ENGINE[PATH][slot][0];

    quad_on_turn :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_trellis_valid[slot] |-> stage_feed_count[0] == TURN);

    first_quad_on_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed_trellis_valid[slot] && feed_trellis_first[slot] |->
        stage_feed_count == DECIDE_PLAN[PATH_TU[PATH][index_q[slot]]].first_quad);
  end

endmodule
