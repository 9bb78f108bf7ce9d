// Levels of one decide path from its trellis engines or its level RAM, signed and dequantized.
module bly_level_path
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
  import bly_trellis_pkg::*;
  import bly_decide_table_pkg::*;
#(
    parameter  bly_decide_path_e PATH         = PATH_8X8,
    localparam int               WORDS        = int'(PATH_LEVEL_WORDS[PATH]),
    localparam int               LEVEL_ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic [SLOT_COUNT_W-1:0] stage_path_count,
    input logic                    stage_path_active,
    input logic                    stage_path_dq_en,
    input logic [        QP_W-1:0] stage_path_qp,
    input bly_depth_e              stage_path_depth,

    input logic [DECIDE_ENGINES-1:0]                                           trellis_path_valid,
    input logic [DECIDE_ENGINES-1:0]                                           trellis_path_slot,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [DECIDE_ENGINES-1:0][  GROUP_INDEX_W-1:0]                      trellis_path_group,  // checker only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [DECIDE_ENGINES-1:0][GROUP_POSITIONS-1:0][TRELLIS_LEVEL_W-1:0] trellis_path_level,
    input logic [DECIDE_ENGINES-1:0][GROUP_POSITIONS-1:0][        STATE_W-1:0] trellis_path_state,

    output logic                    path_level_read,
    output logic [LEVEL_ADDR_W-1:0] path_level_address,
    input  bly_level_word_t         level_path_data,

    output logic                     path_rate_valid,
    output logic                     path_rate_first,
    output logic                     path_rate_last,
    output logic [  DECIDE_TU_W-1:0] path_rate_tu,
    output logic [GROUP_INDEX_W-1:0] path_rate_group,
    output bly_level_group_t         path_rate_levels,

    output logic                     path_queue_valid,
    output logic                     path_queue_first,
    output logic                     path_queue_last,
    output logic [  DECIDE_TU_W-1:0] path_queue_tu,
    output logic [GROUP_INDEX_W-1:0] path_queue_group,
    output bly_coef_group_t          path_queue_coef  // raster order of the 4x4 block
);

  localparam int LOG2_SIZE_M2 = PATH == PATH_16X16 ? 2 : PATH == PATH_8X8 ? 1 : 0;
  localparam int TU_GROUPS = 1 << (2 * LOG2_SIZE_M2);
  localparam int LAST_TICK = 2 * (TU_GROUPS - 1);
  localparam int TICK_W = $clog2(LAST_TICK + 2);
  localparam int LIST_W = $clog2(TRACE_LIST_MAX + 1);
  localparam int DEQUANT_STAGES = 4;

  typedef struct packed {
    logic [DECIDE_TU_W-1:0]   tu;
    logic [GROUP_INDEX_W-1:0] group;
    logic                     first;
    logic                     last;
  } group_tag_t;

  typedef struct packed {
    logic [DECIDE_TU_W-1:0]   tu;
    logic [GROUP_INDEX_W-1:0] group;
  } queue_tag_t;

  function automatic logic [DECIDE_ENGINES-1:0][1:0] engine_slots();
    logic [DECIDE_ENGINES-1:0][1:0] slots;
    slots = '0;
    for (int slot = 0; slot < int'(FEED_SLOT_COUNT[PATH]); slot++) begin
      slots[FEED_SLOT_ENGINE[PATH][slot][3:1]][FEED_SLOT_ENGINE[PATH][slot][0]] = 1'b1;
    end
    return slots;
  endfunction

  localparam logic [DECIDE_ENGINES-1:0][1:0] ENGINE_SLOTS = engine_slots();

  // ENGINE GROUPS
  // The table gives the path at most one group per cycle, so the engines are merged by an OR.
  logic [DECIDE_ENGINES-1:0]                                      taken;
  logic [ GROUP_POSITIONS-1:0][TRELLIS_LEVEL_W-1:0]               engine_level;
  logic [ GROUP_POSITIONS-1:0][        STATE_W-1:0]               engine_state;

  always_comb begin
    engine_level = '0;
    engine_state = '0;
    for (int engine = 0; engine < DECIDE_ENGINES; engine++) begin
      taken[engine] = trellis_path_valid[engine] &&
          ENGINE_SLOTS[engine][trellis_path_slot[engine]];
      if (taken[engine]) begin
        engine_level = engine_level | trellis_path_level[engine];
        engine_state = engine_state | trellis_path_state[engine];
      end
    end
  end

  // TRACEBACK SCHEDULE
  // Groups leave the engines every second cycle, and the TUs whose groups leave on odd counts
  // never meet those on even counts, so each parity has a list of its own.
  logic [1:0][     LIST_W-1:0] position_q;
  logic [1:0]                  running_q;
  logic [1:0][     TICK_W-1:0] tick_q;
  logic [1:0][DECIDE_TU_W-1:0] tu_q;
  logic [1:0]                  lane_start;
  logic [1:0][DECIDE_TU_W-1:0] lane_tu;
  logic [1:0]                  lane_read;

  /* verilator lint_off UNUSEDSIGNAL */
  bly_decide_tu_plan_t [1:0] lane_plan;
  bly_decide_tu_plan_t       read_plan;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int parity = 0; parity < 2; parity++) begin
      lane_tu[parity] = TRACE_LIST[PATH][parity][position_q[parity]];
      lane_plan[parity] = DECIDE_PLAN[lane_tu[parity]];
      lane_start[parity] = stage_path_active &&
          position_q[parity] < LIST_W'(TRACE_LIST_LENGTH[PATH][parity]) &&
          stage_path_count == lane_plan[parity].trace_first - SLOT_COUNT_W'(LEVEL_READ_LEAD + 1);
      lane_read[parity] = running_q[parity] && !tick_q[parity][0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position_q <= '0;
      running_q  <= '0;
      tick_q     <= '0;
      tu_q       <= '0;
    end else begin
      for (int parity = 0; parity < 2; parity++) begin
        if (stage_path_active && stage_path_count == '0) position_q[parity] <= '0;
        else if (lane_start[parity]) position_q[parity] <= position_q[parity] + LIST_W'(1);
        if (lane_start[parity]) begin
          running_q[parity] <= 1'b1;
          tick_q[parity]    <= '0;
          tu_q[parity]      <= lane_tu[parity];
        end else if (running_q[parity]) begin
          running_q[parity] <= tick_q[parity] != TICK_W'(LAST_TICK);
          tick_q[parity]    <= tick_q[parity] + TICK_W'(1);
        end
      end
    end
  end

  // LEVEL RAM READ
  // The two lanes read on counts of opposite parity.
  group_tag_t read_tag;

  always_comb begin
    logic parity;
    logic [GROUP_INDEX_W-1:0] group;
    parity = lane_read[1];
    group = GROUP_INDEX_W'(tick_q[parity] >> 1);
    read_plan = DECIDE_PLAN[tu_q[parity]];
    read_tag.tu = tu_q[parity];
    read_tag.group = group;
    read_tag.first = group == '0;
    read_tag.last = group == GROUP_INDEX_W'(TU_GROUPS - 1);
    path_level_read = |lane_read;
    path_level_address = (LEVEL_ADDR_W'(read_plan.path_index) << (2 * LOG2_SIZE_M2)) |
        LEVEL_ADDR_W'(group);
  end

  logic       due_q;
  group_tag_t due_tag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due_q <= 1'b0;
    end else begin
      due_q <= path_level_read;
    end
  end

  always_ff @(posedge clk) begin
    if (path_level_read) due_tag_q <= read_tag;
  end

  // SIGNS AND STATES
  // Without dependent quantization the scalar levels of the level RAM stand in for the engine
  // with every state 0.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_rate_valid <= 1'b0;
    end else begin
      path_rate_valid <= due_q;
    end
  end

  always_ff @(posedge clk) begin
    if (due_q) begin
      path_rate_first <= due_tag_q.first;
      path_rate_last  <= due_tag_q.last;
      path_rate_tu    <= due_tag_q.tu;
      path_rate_group <= due_tag_q.group;
      for (int index = 0; index < GROUP_POSITIONS; index++) begin
        logic [TRELLIS_LEVEL_W-1:0] magnitude;
        magnitude = stage_path_dq_en ? engine_level[index] : level_path_data.magnitude[index];
        path_rate_levels.magnitude[index] <= magnitude;
        path_rate_levels.sign[index] <= level_path_data.sign[index] && magnitude != '0;
        path_rate_levels.state[index] <= stage_path_dq_en ? engine_state[index] : '0;
      end
    end
  end

  // DEQUANTIZATION
  bly_quant_tu_t                                           dequant_tu;
  logic signed   [GROUP_POSITIONS-1:0][LEVEL_W-1:0]        dequant_level;
  logic          [GROUP_POSITIONS-1:0]                     dequant_q1;
  logic                                                    dequant_valid;
  logic                                                    dequant_first;
  logic                                                    dequant_last;
  logic signed   [GROUP_POSITIONS-1:0][ COEF_W-1:0]        dequant_coef;
  queue_tag_t    [ DEQUANT_STAGES-1:0]                     tag_pipe;
  logic          [ DEQUANT_STAGES-1:0]                     tag_valid_q;

  always_comb begin
    dequant_tu.log2_size_m2 = 2'(LOG2_SIZE_M2);
    dequant_tu.qp = stage_path_qp;
    dequant_tu.depth = stage_path_depth;
    for (int index = 0; index < GROUP_POSITIONS; index++) begin
      logic [LEVEL_W-1:0] magnitude;
      magnitude = LEVEL_W'(path_rate_levels.magnitude[index]);
      dequant_level[index] = path_rate_levels.sign[index] ? -magnitude : magnitude;
      dequant_q1[index] = path_rate_levels.state[index][1];
    end
  end

  bly_dequant #(
      .SAMPLES_PER_CYCLE(GROUP_POSITIONS)
  ) u_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_dequant_valid(path_rate_valid),
      .stage_dequant_first(path_rate_first),
      .stage_dequant_last (path_rate_last),
      .stage_dequant_tu   (dequant_tu),
      .stage_dequant_dq_en(stage_path_dq_en),
      .stage_dequant_q1   (dequant_q1),
      .stage_dequant_level(dequant_level),
      .dequant_stage_valid(dequant_valid),
      .dequant_stage_first(dequant_first),
      .dequant_stage_last (dequant_last),
      .dequant_stage_coef (dequant_coef)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[DEQUANT_STAGES-2:0], path_rate_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (path_rate_valid) begin
      tag_pipe[0] <= '{tu: path_rate_tu, group: path_rate_group};
    end
    for (int stage = 1; stage < DEQUANT_STAGES; stage++) begin
      if (tag_valid_q[stage-1]) tag_pipe[stage] <= tag_pipe[stage-1];
    end
  end

  // COEFFICIENT QUEUE WRITE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_queue_valid <= 1'b0;
    end else begin
      path_queue_valid <= dequant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (dequant_valid) begin
      path_queue_first <= dequant_first;
      path_queue_last  <= dequant_last;
      path_queue_tu    <= tag_pipe[DEQUANT_STAGES-1].tu;
      path_queue_group <= tag_pipe[DEQUANT_STAGES-1].group;
      for (int index = 0; index < GROUP_POSITIONS; index++) begin
        path_queue_coef[GROUP_RASTER[index]] <= dequant_coef[index];
      end
    end
  end

endmodule
