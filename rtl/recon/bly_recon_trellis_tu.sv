// Trellis of the TU engine: coefficient groups chained into the cheapest path of an 8x8 or 16x16 TU.
module bly_recon_trellis_tu
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    input bly_trellis_rate_set_t rates_trellis_set,  // valid through the slot

    input logic                                           tu_trellis_valid,
    input logic                                           tu_trellis_first,
    input logic                                           tu_trellis_last,
    input bly_trellis_tu_t                                tu_trellis_tu,     // with the first beat
    input logic signed     [BEAT_SAMPLES-1:0][COEF_W-1:0] tu_trellis_coef,

    output logic                                        trellis_tu_valid,
    output logic                                        trellis_tu_first,
    output logic                                        trellis_tu_last,
    output logic signed [BEAT_SAMPLES-1:0][LEVEL_W-1:0] trellis_tu_level,
    output logic        [BEAT_SAMPLES-1:0]              trellis_tu_q1,     // state 2 or 3
    output logic                                        trellis_tu_busy
);

  localparam int DEPTHS = 3;
  localparam int SIZES = 2;  // 8x8 and 16x16
  localparam int Q_ENTRIES = 77;  // q = QP' + 1 up to 76
  localparam int MAX_GROUPS = 16;
  localparam int TICK_W = 6;
  localparam int STEPS_PER_GROUP = GROUP_POSITIONS;
  localparam int COST_KEY_W = METRIC_W + 2 * GROUP_PATH_STATES;

  typedef logic [STATE_W-1:0] state_t;

  // Start state and inner states of the chosen entry of one group.
  typedef struct packed {
    state_t                                    start;
    logic [GROUP_PATH_STATES-1:0][STATE_W-1:0] path;
  } choice_t;

  // CLIP TABLE
  // Smallest multiple w whose dequantized magnitude reaches 32768, per size, bit depth and q.
  typedef logic [SIZES-1:0][DEPTHS-1:0][Q_ENTRIES-1:0][TU_STEPS_W-1:0] clip_table_t;

  function automatic clip_table_t clip_multiples();
    clip_table_t table_value;
    for (int size = 0; size < SIZES; size++) begin
      for (int depth = 0; depth < DEPTHS; depth++) begin
        for (int q = 0; q < Q_ENTRIES; q++) begin
          longint shift_t;
          longint limit;
          longint step;
          longint first;
          shift_t = 2 * longint'(depth) + longint'(size) + 2;  // bd + log2 N - 9
          limit = (longint'(1) << (shift_t + 16)) - (longint'(1) << shift_t);
          step = longint'(DEQUANT_SCALE[q%6]) << (q / 6);
          first = (limit + step - 1) / step;
          if (first >= (longint'(1) << TU_STEPS_W)) first = (longint'(1) << TU_STEPS_W) - 1;
          table_value[size][depth][q] = TU_STEPS_W'(first);
        end
      end
    end
    return table_value;
  endfunction

  localparam clip_table_t CLIP_MULTIPLE = clip_multiples();

  // GROUP PLACES
  // Scan index of every group, then the group and step of every position of a raster beat. Lane
  // l of beat b holds raster position 16 b + l at both sizes.
  typedef logic [MAX_GROUPS-1:0][1:0] group_axis_t;

  function automatic group_axis_t group_axis(input int size, input int axis);
    group_axis_t table_value;
    int grid;
    int index;
    grid = size == 0 ? 2 : 4;
    index = 0;
    table_value = '0;
    for (int diagonal = 0; diagonal <= 2 * (grid - 1); diagonal++) begin
      for (int x = 0; x < grid; x++) begin
        if (diagonal - x >= 0 && diagonal - x < grid) begin
          table_value[index] = 2'(axis == 0 ? x : diagonal - x);
          index++;
        end
      end
    end
    return table_value;
  endfunction

  localparam group_axis_t GROUP_X8 = group_axis(0, 0);
  localparam group_axis_t GROUP_Y8 = group_axis(0, 1);
  localparam group_axis_t GROUP_X16 = group_axis(1, 0);
  localparam group_axis_t GROUP_Y16 = group_axis(1, 1);

  typedef logic [BEAT_SAMPLES-1:0][BEAT_SAMPLES-1:0][GROUP_INDEX_W-1:0] lane_group_t;
  typedef logic [BEAT_SAMPLES-1:0][BEAT_SAMPLES-1:0][3:0] lane_step_t;

  function automatic int inner_step(input int inner_x, input int inner_y);
    int index;
    index = 0;
    for (int diagonal = 0; diagonal < 7; diagonal++) begin
      for (int x = 0; x < 4; x++) begin
        if (diagonal - x >= 0 && diagonal - x < 4) begin
          if (x == inner_x && diagonal - x == inner_y) return STEPS_PER_GROUP - 1 - index;
          index++;
        end
      end
    end
    return 0;
  endfunction

  function automatic lane_group_t lane_groups(input int size);
    lane_group_t table_value;
    for (int beat = 0; beat < BEAT_SAMPLES; beat++) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        int width;
        int x;
        int y;
        width = size == 0 ? 8 : 16;
        x = (16 * beat + lane) % width;
        y = (16 * beat + lane) / width;
        table_value[beat][lane] = '0;
        for (int group = 0; group < (size == 0 ? 4 : 16); group++) begin
          if ((size == 0 ? int'(GROUP_X8[group]) : int'(GROUP_X16[group])) == x / 4 &&
              (size == 0 ? int'(GROUP_Y8[group]) : int'(GROUP_Y16[group])) == y / 4) begin
            table_value[beat][lane] = GROUP_INDEX_W'(group);
          end
        end
      end
    end
    return table_value;
  endfunction

  function automatic lane_step_t lane_steps(input int size);
    lane_step_t table_value;
    for (int beat = 0; beat < BEAT_SAMPLES; beat++) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        int width;
        width = size == 0 ? 8 : 16;
        table_value[beat][lane] =
            4'(inner_step(((16 * beat + lane) % width) % 4, ((16 * beat + lane) / width) % 4));
      end
    end
    return table_value;
  endfunction

  localparam lane_group_t LANE_GROUP8 = lane_groups(0);
  localparam lane_group_t LANE_GROUP16 = lane_groups(1);
  localparam lane_step_t LANE_STEP8 = lane_steps(0);
  localparam lane_step_t LANE_STEP16 = lane_steps(1);

  // TU CONSTANTS
  // q = QP' + 1. Whole steps are the scaled magnitude shifted right by 28 + q / 6 - bd - log2 N.
  // The dequantizer net shift r = bd + log2 N - 8 - q / 6 is applied to |C| when positive and to
  // the multiple when not.
  bly_trellis_tu_t          tu_q;
  bly_recon_trellis_scale_t scale;
  logic                     size16;
  bly_trellis_rates_t       rates;

  always_ff @(posedge clk) begin
    if (tu_trellis_valid && tu_trellis_first) begin
      logic [QP_W-1:0] q;
      logic [3:0] exponent;
      logic [4:0] log2_size;
      logic signed [6:0] net;
      q = tu_trellis_tu.qp + 1'b1;
      exponent = qp_div6(q);
      log2_size = 5'(tu_trellis_tu.log2_size_m2) + 5'd2;
      net = 7'(depth_bits(tu_trellis_tu.depth)) + 7'(log2_size) - 7'sd8 - 7'(exponent);
      tu_q <= tu_trellis_tu;
      scale.quant_scale <= QUANT_SCALE[qp_mod6(q)];
      scale.level_scale <= DEQUANT_SCALE[qp_mod6(q)];
      scale.steps_shift <= 5'(5'd28 + 5'(exponent) - 5'(depth_bits(
          tu_trellis_tu.depth
      )) - log2_size);
      scale.right_shift <= (net > 0) ? 4'(net) : '0;
      scale.left_shift <= (net > 0) ? '0 : 3'(-net);
      scale.rounding <= (net > 0) ? 8'((32'd1 << (net - 1)) - 32'd1) : '0;
      scale.clip_multiple <= CLIP_MULTIPLE[tu_trellis_tu.log2_size_m2 == 2'd2][tu_trellis_tu.depth][q];
      scale.square_shift <= (distortion_shift(
          tu_trellis_tu.depth, tu_trellis_tu.log2_size_m2
      ) != '0);
      scale.chroma <= (tu_trellis_tu.table_index == TABLE_CHROMA8);
    end
  end

  assign size16 = (tu_q.log2_size_m2 == 2'd2);

  // The TU's table is selected from the set into a register, because the set arrives on a port
  // and the group stage fans it out to every lane. The group stage reads it only after the TU's
  // last beat.
  always_ff @(posedge clk) begin
    rates <= rates_trellis_set[tu_q.table_index];
  end

  // COEFFICIENT STORE
  // The forward beats are written in raster order and read back one 4x4 group at a time.
  logic                                              write_size16;
  beat_index_t                                       write_beat;
  beat_index_t                                       write_count;
  bly_plane_addr_t                                   coef_write_addr;
  logic                                              coef_read;
  bly_plane_addr_t                                   coef_read_addr;
  logic            [GROUP_POSITIONS-1:0][COEF_W-1:0] coef_read_data;

  assign write_size16 = tu_trellis_first ? (tu_trellis_tu.log2_size_m2 == 2'd2) : size16;
  assign write_beat   = tu_trellis_first ? '0 : write_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_count <= '0;
    else if (tu_trellis_valid) write_count <= write_beat + 1'b1;
  end

  always_comb begin
    coef_write_addr = '0;
    coef_write_addr.shape = write_size16 ? PLANE_ROW : PLANE_BEAT8;
    coef_write_addr.y = write_size16 ? PLANE_ROW_W'(write_beat) : PLANE_ROW_W'({write_beat, 1'b0});
  end

  bly_plane_ram #(
      .WIDTH (COEF_W),
      .PLANES(1),
      .ROWS  (BEAT_SAMPLES)
  ) u_coef_store (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(tu_trellis_valid),
      .write_plane (1'b0),
      .write_addr  (coef_write_addr),
      .write_mask  ('1),
      .write_data  (tu_trellis_coef),
      .read_enable (coef_read),
      .read_plane  (1'b0),
      .read_addr   (coef_read_addr),
      .read_data   (coef_read_data)
  );

  // GROUP READS
  // Group j of the coding order is read at tick 1 for j = 1 and at tick 2j - 2 after it, counted
  // from the last beat, so every group matrix meets the chain in the cycle of its add.
  logic                     read_active;
  logic [       TICK_W-1:0] read_tick;
  logic [  GROUP_INDEX_W:0] read_order;  // j, from 1
  logic [  GROUP_INDEX_W:0] group_count;
  logic [GROUP_INDEX_W-1:0] read_group;  // scan index G - j
  logic                     read_last;

  assign group_count = size16 ? (GROUP_INDEX_W + 1)'(16) : (GROUP_INDEX_W + 1)'(4);
  assign coef_read = read_active && (read_tick == TICK_W'(1) || !read_tick[0]);
  assign read_order  = (read_tick == TICK_W'(1)) ? (GROUP_INDEX_W + 1)'(1)
                                                 : (GROUP_INDEX_W + 1)'(read_tick >> 1) + 1'b1;
  assign read_group = GROUP_INDEX_W'(group_count - read_order);
  assign read_last = (read_order == group_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active <= 1'b0;
      read_tick   <= '0;
    end else if (tu_trellis_valid && tu_trellis_last) begin
      read_active <= 1'b1;
      read_tick   <= TICK_W'(1);
    end else if (read_active) begin
      read_tick <= read_tick + 1'b1;
      if (coef_read && read_last) read_active <= 1'b0;
    end
  end

  always_comb begin
    coef_read_addr = '0;
    coef_read_addr.shape = PLANE_BLOCK4;
    coef_read_addr.x = size16 ? {GROUP_X16[read_group], 2'b00} : {GROUP_X8[read_group], 2'b00};
    coef_read_addr.y     = size16 ? PLANE_ROW_W'({GROUP_Y16[read_group], 2'b00})
                                  : PLANE_ROW_W'({GROUP_Y8[read_group], 2'b00});
  end

  // The group's tags follow its read through the store's latency.
  logic [PLANE_READ_LATENCY-1:0]                    read_valid_pipe;
  logic [PLANE_READ_LATENCY-1:0]                    read_first_pipe;
  logic [PLANE_READ_LATENCY-1:0]                    read_last_pipe;
  logic [PLANE_READ_LATENCY-1:0][GROUP_INDEX_W-1:0] read_group_pipe;
  logic [                   1:0]                    group_place;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_valid_pipe <= '0;
    else read_valid_pipe <= {read_valid_pipe[PLANE_READ_LATENCY-2:0], coef_read};
  end

  always_ff @(posedge clk) begin
    read_first_pipe <= {read_first_pipe[PLANE_READ_LATENCY-2:0], read_order == 1};
    read_last_pipe  <= {read_last_pipe[PLANE_READ_LATENCY-2:0], read_last};
    read_group_pipe <= {read_group_pipe[PLANE_READ_LATENCY-2:0], read_group};
  end

  always_comb begin
    logic [GROUP_INDEX_W-1:0] group;
    group = read_group_pipe[PLANE_READ_LATENCY-1];
    group_place = (group == '0) ? 2'd0 : (group <= GROUP_INDEX_W'(2)) ? 2'd1 : 2'd2;
  end

  // GROUP MATRICES
  logic                                                             pick_valid;
  logic                   [  GROUP_INDEX_W-1:0]                     pick_group;
  bly_recon_pick_t        [GROUP_POSITIONS-1:0]                     pick_write_data;
  logic                                                             matrix_valid;
  logic                                                             matrix_first;
  logic                                                             matrix_last;
  bly_recon_group_entry_t [ TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] matrix;

  bly_recon_trellis_group u_group (
      .clk                  (clk),
      .rst_n                (rst_n),
      .tu_group_scale       (scale),
      .tu_group_rates       (rates),
      .tu_group_valid       (read_valid_pipe[PLANE_READ_LATENCY-1]),
      .tu_group_first       (read_first_pipe[PLANE_READ_LATENCY-1]),
      .tu_group_last        (read_last_pipe[PLANE_READ_LATENCY-1]),
      .tu_group_index       (read_group_pipe[PLANE_READ_LATENCY-1]),
      .tu_group_place       (group_place),
      .tu_group_coef        (coef_read_data),
      .group_tu_pick_valid  (pick_valid),
      .group_tu_pick_index  (pick_group),
      .group_tu_pick        (pick_write_data),
      .group_tu_matrix_valid(matrix_valid),
      .group_tu_matrix_first(matrix_first),
      .group_tu_matrix_last (matrix_last),
      .group_tu_matrix      (matrix)
  );

  // PICK STORE
  // A group's picks are one write, and a raster beat of the TU one read.
  logic                                  pick_read;
  beat_index_t                           pick_read_beat;
  bly_plane_addr_t                       pick_write_addr;
  bly_plane_addr_t                       pick_read_addr;
  bly_recon_pick_t [GROUP_POSITIONS-1:0] pick_read_data;

  always_comb begin
    pick_write_addr = '0;
    pick_write_addr.shape = PLANE_BLOCK4;
    pick_write_addr.x = size16 ? {GROUP_X16[pick_group], 2'b00} : {GROUP_X8[pick_group], 2'b00};
    pick_write_addr.y     = size16 ? PLANE_ROW_W'({GROUP_Y16[pick_group], 2'b00})
                                   : PLANE_ROW_W'({GROUP_Y8[pick_group], 2'b00});
    pick_read_addr = '0;
    pick_read_addr.shape = size16 ? PLANE_ROW : PLANE_BEAT8;
    pick_read_addr.y = size16 ? PLANE_ROW_W'(pick_read_beat) : PLANE_ROW_W'({pick_read_beat, 1'b0});
  end

  bly_plane_ram #(
      .WIDTH ($bits(bly_recon_pick_t)),
      .PLANES(1),
      .ROWS  (BEAT_SAMPLES)
  ) u_pick_store (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(pick_valid),
      .write_plane (1'b0),
      .write_addr  (pick_write_addr),
      .write_mask  ('1),
      .write_data  (pick_write_data),
      .read_enable (pick_read),
      .read_plane  (1'b0),
      .read_addr   (pick_read_addr),
      .read_data   (pick_read_data)
  );

  // CHAIN
  // The first group's row from state 0 starts the path costs. Every later group is added in one
  // cycle and selected in the next, ties going to the lower entry key and then the lower start
  // state. Each end state keeps the choices of its whole path, newest group first, so the path
  // is known as soon as the cheapest end state is.
  logic add_valid;
  logic add_last;
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][METRIC_W-1:0] add_sum;  // [from][to]
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][GROUP_PATH_STATES-1:0][STATE_W-1:0] add_path;
  logic [TRELLIS_STATES-1:0][METRIC_W-1:0] path_cost;
  choice_t [TRELLIS_STATES-1:0][MAX_GROUPS-1:0] survivor;
  logic chain_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid  <= 1'b0;
      add_last   <= 1'b0;
      chain_done <= 1'b0;
    end else begin
      add_valid  <= matrix_valid && !matrix_first;
      add_last   <= matrix_valid && !matrix_first && matrix_last;
      chain_done <= add_valid && add_last;
    end
  end

  always_ff @(posedge clk) begin
    if (matrix_valid && !matrix_first) begin
      for (int from = 0; from < TRELLIS_STATES; from ++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          add_sum[from][to]  <= path_cost[from] + METRIC_W'(matrix[from][to].cost);
          add_path[from][to] <= matrix[from][to].path;
        end
      end
    end
  end

  function automatic logic [1:0] lowest_start(input logic [3:0][COST_KEY_W-1:0] rank);
    logic [1:0] best;
    best = '0;
    for (int index = 1; index < 4; index++) begin
      logic beaten;
      beaten = 1'b1;
      for (int other = 0; other < 4; other++) begin
        if (other < index && rank[other] <= rank[index]) beaten = 1'b0;
        if (other > index && rank[other] < rank[index]) beaten = 1'b0;
      end
      if (beaten) best = 2'(index);
    end
    return best;
  endfunction

  always_ff @(posedge clk) begin
    if (matrix_valid && matrix_first) begin
      for (int to = 0; to < TRELLIS_STATES; to++) begin
        path_cost[to]   <= METRIC_W'(matrix[0][to].cost);
        survivor[to][0] <= '{start: '0, path: matrix[0][to].path};
      end
    end else if (add_valid) begin
      for (int to = 0; to < TRELLIS_STATES; to++) begin
        logic [3:0][COST_KEY_W-1:0] rank;
        logic [1:0] best;
        for (int from = 0; from < TRELLIS_STATES; from ++) begin
          rank[from] = {add_sum[from][to], add_path[from][to]};
        end
        best = lowest_start(rank);
        path_cost[to] <= add_sum[best][to];
        survivor[to] <= {
          survivor[best][MAX_GROUPS-2:0], choice_t'({state_t'(best), add_path[best][to]})
        };
      end
    end
  end

  // CHEAPEST END STATE
  // Ties go to the lower end state. Entry g of the kept choices then belongs to scan group g.
  choice_t [MAX_GROUPS-1:0] final_choice;
  state_t                   final_end;

  always_ff @(posedge clk) begin
    if (chain_done) begin
      logic [3:0][METRIC_W+1:0] rank;
      logic [1:0] best;
      for (int to = 0; to < TRELLIS_STATES; to++) rank[to] = {path_cost[to], 2'(to)};
      best = '0;
      for (int to = 1; to < TRELLIS_STATES; to++) begin
        logic beaten;
        beaten = 1'b1;
        for (int other = 0; other < TRELLIS_STATES; other++) begin
          if (other != to && rank[other] < rank[to]) beaten = 1'b0;
        end
        if (beaten) best = 2'(to);
      end
      final_end    <= best;
      final_choice <= survivor[best];
    end
  end

  // PICK READS
  // Beat 0 is read in the cycle of the last select, so its picks return with the path.
  logic        pick_active;
  beat_index_t pick_count;
  beat_index_t beat_total;

  assign beat_total     = last_beat(tu_q.log2_size_m2);
  assign pick_read      = pick_active;
  assign pick_read_beat = pick_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_active <= 1'b0;
      pick_count  <= '0;
    end else if (matrix_valid && !matrix_first && matrix_last) begin
      pick_active <= 1'b1;
      pick_count  <= '0;
    end else if (pick_active) begin
      pick_count <= pick_count + 1'b1;
      if (pick_count == beat_total) pick_active <= 1'b0;
    end
  end

  logic        [PLANE_READ_LATENCY-1:0] level_valid_pipe;
  beat_index_t [PLANE_READ_LATENCY-1:0] level_beat_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_valid_pipe <= '0;
    else level_valid_pipe <= {level_valid_pipe[PLANE_READ_LATENCY-2:0], pick_read};
  end

  always_ff @(posedge clk) begin
    level_beat_pipe <= {level_beat_pipe[PLANE_READ_LATENCY-2:0], pick_read_beat};
  end

  // POSITION STATES
  // The state before every step of every group, from the group's start, its inner pair
  // boundaries and its end, which is the start of the next group coded.
  state_t [MAX_GROUPS-1:0][STEPS_PER_GROUP:0] step_state;

  always_comb begin
    for (int group = 0; group < MAX_GROUPS; group++) begin
      state_t group_end;
      group_end = (group == 0) ? final_end : final_choice[group-1].start;
      step_state[group][0] = final_choice[group].start;
      step_state[group][STEPS_PER_GROUP] = group_end;
      for (int pair = 0; pair < GROUP_PATH_STATES; pair++) begin
        step_state[group][2*pair+2] = final_choice[group].path[pair];
      end
      for (int pair = 0; pair < STEPS_PER_GROUP / 2; pair++) begin
        step_state[group][2*pair+1] =
            middle_state(step_state[group][2*pair], step_state[group][2*pair+2]);
      end
    end
  end

  // LEVELS
  // Q0 takes its candidates from k = m >> 1, Q1 from (m + 1) >> 1. The parity of the step picks
  // the candidate, and an even step takes level 0 unless the even candidate won its pick.
  always_ff @(posedge clk) begin
    if (level_valid_pipe[PLANE_READ_LATENCY-1]) begin
      beat_index_t beat;
      beat = level_beat_pipe[PLANE_READ_LATENCY-1];
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        logic [GROUP_INDEX_W-1:0] group;
        logic [3:0] step;
        state_t state;
        state_t after;
        logic odd;
        logic [TU_STEPS_W-1:0] base;
        logic [TU_STEPS_W-1:0] level;
        bly_recon_pick_t pick;
        group = size16 ? LANE_GROUP16[beat][lane] : LANE_GROUP8[beat][lane];
        step  = size16 ? LANE_STEP16[beat][lane] : LANE_STEP8[beat][lane];
        state = step_state[group][step];
        after = step_state[group][step+1];
        odd   = step_parity(state, after);
        pick  = pick_read_data[lane];
        base  = state[1] ? (pick.steps + 1'b1) >> 1 : pick.steps >> 1;
        level = (base[0] == odd) ? base : base + 1'b1;
        if (level > TU_STEPS_W'(TRELLIS_LEVEL_MAX)) level = TU_STEPS_W'(TRELLIS_LEVEL_MAX);
        if (!odd && !pick.even_wins[state_group(state)]) level = '0;
        trellis_tu_level[lane] <= pick.negative ? -LEVEL_W'(level) : LEVEL_W'(level);
        trellis_tu_q1[lane] <= state[1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trellis_tu_valid <= 1'b0;
      trellis_tu_first <= 1'b0;
      trellis_tu_last  <= 1'b0;
      trellis_tu_busy  <= 1'b0;
    end else begin
      trellis_tu_valid <= level_valid_pipe[PLANE_READ_LATENCY-1];
      trellis_tu_first <= level_valid_pipe[PLANE_READ_LATENCY-1] &&
          level_beat_pipe[PLANE_READ_LATENCY-1] == '0;
      trellis_tu_last <= level_valid_pipe[PLANE_READ_LATENCY-1] &&
          level_beat_pipe[PLANE_READ_LATENCY-1] == beat_total;
      if (tu_trellis_valid && tu_trellis_first) trellis_tu_busy <= 1'b1;
      else if (trellis_tu_valid && trellis_tu_last) trellis_tu_busy <= 1'b0;
    end
  end

  logic unused;
  assign unused = ^{tu_q.qp, tu_q.depth};

endmodule
