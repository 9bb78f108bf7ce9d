// Chosen-pair feed of one decide path into its trellis slots, with the scalar levels beside it.
module bly_trellis_feed
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
  import bly_trellis_pkg::*;
  import bly_decide_table_pkg::*;
#(
    parameter  bly_decide_path_e PATH         = PATH_8X8,
    localparam int               SLOTS        = int'(FEED_SLOT_COUNT[PATH]),
    localparam int               WORDS        = int'(PATH_LEVEL_WORDS[PATH]),
    localparam int               LEVEL_ADDR_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_warn,  // only the pair store of the 16x16 path has a macro
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [SLOT_COUNT_W-1:0] stage_feed_count,
    input logic                    stage_feed_active,
    input logic [        QP_W-1:0] stage_feed_qp,
    input bly_depth_e              stage_feed_depth,

    input logic                     former_feed_valid,
    input logic [GROUP_INDEX_W-1:0] former_feed_group,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_mts_tu_t              former_feed_tu,  // the TU number selects the plan
    input bly_pair_group_t          former_feed_coef,

    input logic        select_feed_valid,
    input bly_mts_tu_t select_feed_tu,
    /* verilator lint_on UNUSEDSIGNAL */
    input bly_mts_t    select_feed_pair,

    output logic                                   feed_trellis_align,
    output logic            [SLOTS-1:0]            feed_trellis_valid,
    output logic            [SLOTS-1:0]            feed_trellis_first,
    output logic            [SLOTS-1:0]            feed_trellis_last,
    output bly_trellis_tu_t [SLOTS-1:0]            feed_trellis_tu,
    output logic [SLOTS-1:0][3:0][MAGNITUDE_W-1:0] feed_trellis_magnitude,
    output logic [SLOTS-1:0][3:0][           1:0]  feed_trellis_class,

    output logic                    feed_level_write,
    output logic [LEVEL_ADDR_W-1:0] feed_level_address,
    output bly_level_word_t         feed_level_data
);

  localparam int SLOT_W = $clog2(SLOTS);
  localparam int LOG2_SIZE_M2 = PATH == PATH_16X16 ? 2 : PATH == PATH_8X8 ? 1 : 0;
  localparam int TU_GROUPS = 1 << (2 * LOG2_SIZE_M2);
  localparam int TU_QUADS = 4 * TU_GROUPS;
  localparam int QUAD_W = $clog2(TU_QUADS);
  localparam int HELD_GROUPS = PATH == PATH_16X16 ? 1 : TU_GROUPS;
  localparam int HELD_W = HELD_GROUPS > 1 ? $clog2(HELD_GROUPS) : 1;
  localparam int LEAD = PATH == PATH_16X16 ? READ_LEAD : 0;
  localparam int LAST_TICK = LEAD + 2 * (TU_QUADS - 1);
  localparam int TICK_W = $clog2(LAST_TICK + 1);
  localparam int ALIGN_COUNT = 1;
  localparam int CLASS_CHROMA = 3;

  typedef logic [GROUP_SAMPLES-1:0][MAGNITUDE_W-1:0] magnitude_group_t;

  function automatic magnitude_group_t magnitudes(input bly_coef_group_t group);
    magnitude_group_t result;
    for (int index = 0; index < GROUP_SAMPLES; index++) begin
      result[index] = group[index][COEF_W-1] ? MAGNITUDE_W'(-group[index]) :
          MAGNITUDE_W'(group[index]);
    end
    return result;
  endfunction

  function automatic logic [LEVEL_ADDR_W-1:0] level_address(
      input logic [PATH_INDEX_W-1:0] index, input logic [GROUP_INDEX_W-1:0] group);
    return (LEVEL_ADDR_W'(index) << (2 * LOG2_SIZE_M2)) | LEVEL_ADDR_W'(group);
  endfunction

  logic ctu_start;

  assign ctu_start = stage_feed_active && stage_feed_count == '0;

  // The engines take turn 0 on even counts from here on, which every first quad of the table
  // assumes.
  assign feed_trellis_align = stage_feed_active && stage_feed_count == SLOT_COUNT_W'(ALIGN_COUNT);

  // SLOT SCHEDULE
  logic                [SLOTS-1:0][PATH_INDEX_W-1:0] next_index_q;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [SLOTS-1:0][PATH_INDEX_W-1:0] index_q;  // addresses the pair store
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [SLOTS-1:0]                   chroma_q;
  logic                [SLOTS-1:0]                   running_q;
  logic                [SLOTS-1:0][      TICK_W-1:0] tick_q;
  logic                [SLOTS-1:0]                   slot_start;
  bly_decide_tu_plan_t [SLOTS-1:0]                   next_plan;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      next_plan[slot] = DECIDE_PLAN[PATH_TU[PATH][next_index_q[slot]]];
      slot_start[slot] = stage_feed_active && next_index_q[slot] < PATH_TUS[PATH] &&
          stage_feed_count == next_plan[slot].first_quad - SLOT_COUNT_W'(LEAD + 1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) next_index_q[slot] <= PATH_INDEX_W'(slot);
      index_q   <= '0;
      chroma_q  <= '0;
      running_q <= '0;
      tick_q    <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (ctu_start) next_index_q[slot] <= PATH_INDEX_W'(slot);
        else if (slot_start[slot]) next_index_q[slot] <= next_index_q[slot] + PATH_INDEX_W'(SLOTS);
        if (slot_start[slot]) begin
          running_q[slot] <= 1'b1;
          tick_q[slot]    <= '0;
          index_q[slot]   <= next_index_q[slot];
          chroma_q[slot]  <= next_plan[slot].chroma;
        end else if (running_q[slot]) begin
          running_q[slot] <= tick_q[slot] != TICK_W'(LAST_TICK);
          tick_q[slot]    <= tick_q[slot] + TICK_W'(1);
        end
      end
    end
  end

  // Only a few fields of each plan entry are used here.
  /* verilator lint_off UNUSEDSIGNAL */

  // CHOICES
  bly_decide_tu_plan_t select_plan;
  bly_mts_t [SLOTS-1:0] choice_q;

  assign select_plan = DECIDE_PLAN[select_feed_tu.id];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      choice_q <= '0;
    end else if (select_feed_valid && select_plan.path == PATH) begin
      choice_q[select_plan.feed_slot] <= select_feed_pair;
    end
  end

  // GROUP SOURCES
  // The 16x16 path holds its TUs in the pair store and reads a group per slot every eight
  // cycles. The other paths delay every group until its choice is known and keep the whole TU in
  // the slot register.
  bly_decide_tu_plan_t former_plan;
  logic                former_take;

  /* verilator lint_on UNUSEDSIGNAL */

  assign former_plan = DECIDE_PLAN[former_feed_tu.id];
  assign former_take = former_feed_valid && former_plan.path == PATH;

  logic                                  held_write;
  logic             [SLOT_W-1:0]  held_slot;
  logic             [       HELD_W-1:0]  held_group;
  magnitude_group_t                      held_data;
  magnitude_group_t                      held_q     [SLOTS][HELD_GROUPS];
  logic                                  quant_valid;
  bly_coef_group_t                       quant_coef;
  logic             [ LEVEL_ADDR_W-1:0]  quant_address;

  if (PATH == PATH_16X16) begin : g_store

    localparam int STORE_WORDS = 48;
    localparam int STORE_ADDR_W = $clog2(STORE_WORDS);

    logic [SLOTS-1:0]        slot_read;
    logic                    read_enable;
    logic [STORE_ADDR_W-1:0] read_address;
    bly_pair_group_t         read_data;
    logic                    read_valid_q;
    logic [SLOT_W-1:0] read_slot;
    logic [SLOT_W-1:0] read_slot_q;
    logic [GROUP_INDEX_W-1:0] read_group;
    logic [GROUP_INDEX_W-1:0] read_group_q;
    logic [PATH_INDEX_W-1:0]  read_index_q;

    // Reads of the three slots fall on different counts, so an OR of the requests is enough.
    always_comb begin
      read_enable = 1'b0;
      read_slot = '0;
      read_group = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_read[slot] = running_q[slot] && tick_q[slot][2:0] == '0 &&
            tick_q[slot] < TICK_W'(8 * TU_GROUPS);
        if (slot_read[slot]) begin
          read_enable = 1'b1;
          read_slot   = SLOT_W'(slot);
          read_group  = GROUP_INDEX_W'(TU_GROUPS - 1) - GROUP_INDEX_W'(tick_q[slot] >> 3);
        end
      end
      read_address = STORE_ADDR_W'(level_address(index_q[read_slot], read_group));
    end

    bly_sram_1r1w #(
        .DEPTH(STORE_WORDS),
        .WIDTH($bits(bly_pair_group_t))
    ) u_pair_store (
        .clk          (clk),
        .rst_warn     (rst_warn),
        .read_enable  (read_enable),
        .read_address (read_address),
        .read_data    (read_data),
        .write_enable (former_take),
        .write_address(STORE_ADDR_W'(level_address(former_plan.path_index, former_feed_group))),
        .write_data   (former_feed_coef)
    );

    // CHOSEN PAIR
    logic                    chosen_valid_q;
    logic [SLOT_W-1:0] chosen_slot_q;
    logic [GROUP_INDEX_W-1:0] chosen_group_q;
    logic [PATH_INDEX_W-1:0]  chosen_index_q;
    bly_coef_group_t         chosen_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_valid_q   <= 1'b0;
        chosen_valid_q <= 1'b0;
      end else begin
        read_valid_q   <= read_enable;
        chosen_valid_q <= read_valid_q;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_slot_q  <= read_slot;
        read_group_q <= read_group;
        read_index_q <= index_q[read_slot];
      end
      if (read_valid_q) begin
        chosen_slot_q  <= read_slot_q;
        chosen_group_q <= read_group_q;
        chosen_index_q <= read_index_q;
        chosen_q       <= read_data[choice_q[read_slot_q]];
      end
    end

    assign held_write    = chosen_valid_q;
    assign held_slot     = chosen_slot_q;
    assign held_group    = '0;
    assign held_data     = magnitudes(chosen_q);
    assign quant_valid   = chosen_valid_q;
    assign quant_coef    = chosen_q;
    assign quant_address = level_address(chosen_index_q, chosen_group_q);

  end else begin : g_delay

    localparam int DELAY = PATH == PATH_8X8 ? LARGE_DELAY_GROUPS : SMALL_DELAY_GROUPS;

    typedef struct packed {
      logic [DECIDE_TU_W-1:0]   tu;
      logic [GROUP_INDEX_W-1:0] group;
      bly_pair_group_t          coef;
    } delay_entry_t;

    // DELAY LINE
    logic         [DELAY-1:0] delay_valid_q;
    delay_entry_t             delay_q       [DELAY];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_valid_q <= '0;
      end else begin
        delay_valid_q <= {delay_valid_q[DELAY-2:0], former_take};
      end
    end

    always_ff @(posedge clk) begin
      if (former_take) begin
        delay_q[0] <= '{tu: former_feed_tu.id, group: former_feed_group, coef: former_feed_coef};
      end
      for (int stage = 1; stage < DELAY; stage++) begin
        if (delay_valid_q[stage-1]) delay_q[stage] <= delay_q[stage-1];
      end
    end

    // EXIT
    /* verilator lint_off UNUSEDSIGNAL */
    bly_decide_tu_plan_t exit_plan;
    /* verilator lint_on UNUSEDSIGNAL */
    bly_coef_group_t     exit_coef;

    always_comb begin
      exit_plan = DECIDE_PLAN[delay_q[DELAY-1].tu];
      exit_coef = delay_q[DELAY-1].coef[choice_q[exit_plan.feed_slot]];
    end

    assign held_write    = delay_valid_q[DELAY-1];
    assign held_slot     = SLOT_W'(exit_plan.feed_slot);
    assign held_group    = HELD_W'(delay_q[DELAY-1].group);
    assign held_data     = magnitudes(exit_coef);
    assign quant_valid   = delay_valid_q[DELAY-1];
    assign quant_coef    = exit_coef;
    assign quant_address = level_address(exit_plan.path_index, delay_q[DELAY-1].group);

  end

  // SLOT REGISTERS
  always_ff @(posedge clk) begin
    if (held_write) held_q[held_slot][held_group] <= held_data;
  end

  // QUADS
  // Quads leave from the last of the scan down, one on every turn of the slot.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [TICK_W-1:0] offset;
      logic [QUAD_W-1:0] quad;
      logic [QUAD_W-1:0] scan_quad;
      logic [GROUP_INDEX_W-1:0] group;
      logic [1:0] class_code;
      offset = tick_q[slot] - TICK_W'(LEAD);
      quad = QUAD_W'(offset >> 1);
      scan_quad = QUAD_W'(TU_QUADS - 1) - quad;
      group = GROUP_INDEX_W'(scan_quad >> 2);
      class_code = chroma_q[slot] ? 2'(CLASS_CHROMA) : 2'(LOG2_SIZE_M2);
      feed_trellis_valid[slot] = running_q[slot] && int'(tick_q[slot]) >= LEAD && !offset[0];
      feed_trellis_first[slot] = quad == '0;
      feed_trellis_last[slot] = quad == QUAD_W'(TU_QUADS - 1);
      feed_trellis_tu[slot].log2_size_m2 = 2'(LOG2_SIZE_M2);
      feed_trellis_tu[slot].qp = stage_feed_qp;
      feed_trellis_tu[slot].depth = stage_feed_depth;
      feed_trellis_tu[slot].table_index = chroma_q[slot] ? TABLE_CHROMA8 :
          bly_trellis_table_e'(LOG2_SIZE_M2);
      for (int position = 0; position < 4; position++) begin
        logic [3:0] index;
        index = {scan_quad[1:0], 2'(position)};
        feed_trellis_magnitude[slot][position] =
            held_q[slot][PATH == PATH_16X16 ? '0 : HELD_W'(group)][index];
        feed_trellis_class[slot][position] = GROUP_CLASS[class_code][group][index];
      end
    end
  end

  // SCALAR LEVELS
  // The signs come from the coefficients, because a scalar level of 0 loses its sign and the
  // trellis can still choose a nonzero level there.
  localparam int QUANT_STAGES = QUANT_LATENCY;

  bly_quant_tu_t                                             quant_tu;
  logic                                                      level_valid;
  logic signed   [GROUP_SAMPLES-1:0][LEVEL_W-1:0]            level_value;
  logic          [ QUANT_STAGES-1:0][GROUP_SAMPLES-1:0]      sign_pipe;
  logic          [ QUANT_STAGES-1:0][ LEVEL_ADDR_W-1:0]      address_pipe;
  logic          [ QUANT_STAGES-1:0]                         pipe_valid_q;
  logic          [GROUP_SAMPLES-1:0]                         quant_sign;

  always_comb begin
    quant_tu.log2_size_m2 = 2'(LOG2_SIZE_M2);
    quant_tu.qp = stage_feed_qp;
    quant_tu.depth = stage_feed_depth;
    for (int index = 0; index < GROUP_SAMPLES; index++) begin
      quant_sign[index] = quant_coef[index][COEF_W-1];
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  logic level_first;
  logic level_last;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_quant #(
      .SAMPLES_PER_CYCLE(GROUP_SAMPLES)
  ) u_quant (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_quant_valid(quant_valid),
      .stage_quant_first(1'b0),
      .stage_quant_last (1'b0),
      .stage_quant_tu   (quant_tu),
      .stage_quant_coef (quant_coef),
      .quant_stage_valid(level_valid),
      .quant_stage_first(level_first),
      .quant_stage_last (level_last),
      .quant_stage_level(level_value)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[QUANT_STAGES-2:0], quant_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (quant_valid) begin
      sign_pipe[0]    <= quant_sign;
      address_pipe[0] <= quant_address;
    end
    for (int stage = 1; stage < QUANT_STAGES; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        sign_pipe[stage]    <= sign_pipe[stage-1];
        address_pipe[stage] <= address_pipe[stage-1];
      end
    end
  end

  // LEVEL RAM WRITE
  always_comb begin
    feed_level_write = level_valid;
    feed_level_address = address_pipe[QUANT_STAGES-1];
    feed_level_data.sign = sign_pipe[QUANT_STAGES-1];
    for (int index = 0; index < GROUP_SAMPLES; index++) begin
      logic signed [LEVEL_W-1:0] level;
      level = level_value[index];
      feed_level_data.magnitude[index] = level[LEVEL_W-1] ? (LEVEL_W - 1)'(-level) :
          (LEVEL_W - 1)'(level);
    end
  end

endmodule
