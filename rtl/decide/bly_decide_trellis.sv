// Dependent quantization of decide's luma TUs on two trellis engines at fixed counts.
module bly_decide_trellis
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    input logic [SLOT_COUNT_W-1:0] slot_count,
    input logic                    slot_active,
    input logic                    dq_en,  // frame context of the token
    input logic [        QP_W-1:0] tu_qp,
    input bly_depth_e              frame_depth,
    input bly_ctx_states_t         ec_decide_ctx_states,  // sampled at count 0

    // coefficient beats of the forward transform, beats 0 to 47 in the work order
    input logic                                coef_trellis_valid,
    input logic signed [LANES-1:0][COEF_W-1:0] coef_trellis_rows,

    // level beats in the work order, from LEVEL_READ_COUNT + 3
    output logic                                     trellis_level_valid,
    output logic                                     trellis_level_first,
    output logic                                     trellis_level_last,
    output logic               [              1:0]   trellis_level_size,
    output logic signed        [LANES-1:0][LEVEL_W-1:0] trellis_level_rows,
    output logic               [LANES-1:0]              trellis_level_q1,
    output logic               [LANES-1:0][      1:0]   trellis_level_group,  // state group

    // progress for the checker
    output logic [BEAT_INDEX_W:0]                          coef_beats_written,
    output logic [TRELLIS_FEEDS-1:0][4:0]                  feed_tus_started,
    output logic [TRELLIS_FEEDS-1:0][4:0]                  feed_tus_done,
    output logic                                           rates_ready,
    output logic [TRELLIS_FEEDS-1:0]                       feed_start,
    output logic [TRELLIS_FEEDS-1:0]                       feed_start_ready
);

  localparam int STORE_ROWS = CTU_SIZE;
  localparam int STORE_PLANES = 3;
  localparam int ENTRY_W = STATE_W + TRELLIS_LEVEL_W;  // state above the level magnitude

  typedef logic [PLANE_LANES-1:0][MAGNITUDE_W-1:0] group_magnitude_t;
  typedef logic [PLANE_LANES-1:0][ENTRY_W-1:0] group_entry_t;

  logic slot_start;

  assign slot_start = slot_active && slot_count == '0;

  // The feeds share the coefficient store's read port by their first reads modulo 8.
  for (genvar feed = 1; feed < TRELLIS_FEEDS; feed++) begin : g_feed_residue
    for (genvar other = 0; other < feed; other++) begin : g_other
      if (TRELLIS_FEED[feed].first_read % 8 == TRELLIS_FEED[other].first_read % 8) begin : g_clash
        $error("decide trellis feeds %0d and %0d read the coefficient store in one count", feed,
               other);
      end
    end
  end

  // RATE TABLES
  bly_trellis_rate_set_t rate_set;
  logic                  rates_valid;

  bly_trellis_rates u_rates (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_rates_start (slot_start),
      .stage_rates_states(ec_decide_ctx_states),
      .stage_rates_lambda(TRELLIS_LAMBDA_W'(decide_lambda(tu_qp))),
      .stage_rates_depth (frame_depth),
      .rates_stage_valid (rates_valid),
      .rates_stage_set   (rate_set)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rates_ready <= 1'b0;
    end else if (slot_start) begin
      rates_ready <= 1'b0;
    end else if (rates_valid) begin
      rates_ready <= 1'b1;
    end
  end

  // COEFFICIENT AND SIGN STORES
  // Each beat is written in its own shape, so the stores hold every TU at its CTU position, one
  // plane per partition level.
  logic [BEAT_INDEX_W-1:0]              write_beat;
  bly_plane_addr_t                      write_addr;
  logic [1:0]                           write_plane;
  logic [PLANE_LANES-1:0][MAGNITUDE_W-1:0] write_magnitude;
  logic [PLANE_LANES-1:0][0:0]          write_sign;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_beats_written <= '0;
    end else if (slot_start) begin
      coef_beats_written <= '0;
    end else if (coef_trellis_valid) begin
      coef_beats_written <= coef_beats_written + 1'b1;
    end
  end

  always_comb begin
    write_beat  = coef_beats_written[BEAT_INDEX_W-1:0];
    write_addr  = BEAT_ADDRESS[write_beat];
    write_plane = level_plane(block_geometry(order_block(beat_order(int'(write_beat)))).log2_size_m2);
    for (int lane = 0; lane < LANES; lane++) begin
      write_sign[lane] = coef_trellis_rows[lane][COEF_W-1];
      write_magnitude[lane] = write_sign[lane] ? MAGNITUDE_W'(-coef_trellis_rows[lane]) :
          MAGNITUDE_W'(coef_trellis_rows[lane]);
    end
  end

  logic             coef_read;
  bly_plane_addr_t  coef_read_addr;
  logic [1:0]       coef_read_plane;
  group_magnitude_t coef_read_data;

  bly_plane_ram #(
      .WIDTH (MAGNITUDE_W),
      .PLANES(STORE_PLANES),
      .ROWS  (STORE_ROWS)
  ) u_coef_store (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(coef_trellis_valid && dq_en),
      .write_plane (write_plane),
      .write_addr  (write_addr),
      .write_mask  ('1),
      .write_data  (write_magnitude),
      .read_enable (coef_read),
      .read_plane  (coef_read_plane),
      .read_addr   (coef_read_addr),
      .read_data   (coef_read_data)
  );

  logic                           level_read;
  bly_plane_addr_t                level_read_addr;
  logic [1:0]                     level_read_plane;
  logic [PLANE_LANES-1:0][0:0]    sign_read_data;

  bly_plane_ram #(
      .WIDTH (1),
      .PLANES(STORE_PLANES),
      .ROWS  (STORE_ROWS)
  ) u_sign_store (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(coef_trellis_valid && dq_en),
      .write_plane (write_plane),
      .write_addr  (write_addr),
      .write_mask  ('1),
      .write_data  (write_sign),
      .read_enable (level_read),
      .read_plane  (level_read_plane),
      .read_addr   (level_read_addr),
      .read_data   (sign_read_data)
  );

  // FEEDS
  // Every feed reads one group of its TU every eight counts, from the last group in scan order
  // down, and presents its four quads on the next four turns of its slot. The schedule places
  // the reads of the four feeds at different counts modulo 8, so the store port is never shared.
  logic [TRELLIS_FEEDS-1:0]                   feed_read;
  bly_plane_addr_t [TRELLIS_FEEDS-1:0]        feed_read_addr;
  logic [TRELLIS_FEEDS-1:0]                   feed_valid;
  logic [TRELLIS_FEEDS-1:0]                   feed_first;
  logic [TRELLIS_FEEDS-1:0]                   feed_last;
  logic [TRELLIS_FEEDS-1:0][3:0][MAGNITUDE_W-1:0] feed_magnitude;
  logic [TRELLIS_FEEDS-1:0][3:0][1:0]         feed_class;

  for (genvar feed = 0; feed < TRELLIS_FEEDS; feed++) begin : g_feed
    localparam bly_trellis_feed_t PLAN = TRELLIS_FEED[feed];
    localparam int PERIOD_W = $clog2(int'(PLAN.period));
    localparam int GROUPS = 1 << (2 * int'(PLAN.log2_size_m2));
    localparam int TICKS = int'(PLAN.tus) * int'(PLAN.period);
    localparam int TICK_W = $clog2(TICKS + 1);

    logic                    running;
    logic [TICK_W-1:0]       tick;
    logic [PERIOD_W-1:0]     phase;
    logic [4:0]              tu;
    logic [WORK_ORDER_W-1:0] order;
    /* verilator lint_off UNUSEDSIGNAL */
    bly_block_geom_t         geometry;  // the size is the feed's own
    /* verilator lint_on UNUSEDSIGNAL */
    logic [3:0]              group;

    assign phase   = tick[PERIOD_W-1:0];
    assign tu       = 5'(tick >> PERIOD_W);
    assign order    = PLAN.first_order + WORK_ORDER_W'(tu);
    assign geometry = block_geometry(order_block(order));
    assign group    = 4'(GROUPS - 1) - 4'(phase >> 3);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        running <= 1'b0;
        tick    <= '0;
      end else if (slot_active && slot_count == PLAN.first_read - 1'b1 && dq_en) begin
        running <= 1'b1;
        tick    <= '0;
      end else if (running) begin
        running <= tick != TICK_W'(TICKS - 1);
        tick    <= tick + 1'b1;
      end
    end

    assign feed_read[feed] = running && phase[2:0] == '0 && int'(phase) < 8 * GROUPS;

    always_comb begin
      feed_read_addr[feed] = '0;
      feed_read_addr[feed].shape = PLANE_BLOCK4;
      feed_read_addr[feed].x = geometry.x0 + {GROUP_X[PLAN.log2_size_m2][group], 2'b00};
      feed_read_addr[feed].y = PLANE_ROW_W'(geometry.y0) +
          PLANE_ROW_W'({GROUP_Y[PLAN.log2_size_m2][group], 2'b00});
    end

    // Group register
    logic [1:0]       read_pipe;
    logic [1:0][3:0]  group_pipe;
    group_magnitude_t magnitude_q;
    logic [3:0]       held_group;
    logic [2:0]       step;
    logic             stepping;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_pipe <= '0;
        stepping  <= 1'b0;
        step      <= '0;
      end else begin
        read_pipe <= {read_pipe[0], feed_read[feed]};
        if (read_pipe[1]) begin
          stepping <= 1'b1;
          step     <= '0;
        end else if (stepping) begin
          stepping <= step != 3'd7;
          step     <= step + 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (feed_read[feed]) group_pipe[0] <= group;
      if (read_pipe[0]) group_pipe[1] <= group_pipe[0];
      if (read_pipe[1]) begin
        magnitude_q <= coef_read_data;
        held_group  <= group_pipe[1];
      end
    end

    // Quads on the slot's turns
    logic [1:0] quad;
    logic [4:0] group_distance;  // 4 (gx + gy)

    assign quad = 2'd3 - step[2:1];
    assign group_distance = 5'({GROUP_X[PLAN.log2_size_m2][held_group], 2'b00}) +
        5'({GROUP_Y[PLAN.log2_size_m2][held_group], 2'b00});
    assign feed_valid[feed] = stepping && !step[0];
    assign feed_first[feed] = held_group == 4'(GROUPS - 1) && quad == 2'd3;
    assign feed_last[feed] = held_group == '0 && quad == '0;

    always_comb begin
      for (int position = 0; position < 4; position++) begin
        logic [3:0] lane;
        logic [4:0] distance;
        lane = GROUP_LANE[4*int'(quad)+position];
        distance = group_distance + 5'(lane[1:0]) + 5'(lane[3:2]);
        feed_magnitude[feed][position] = magnitude_q[lane];
        feed_class[feed][position] = distance < 5'd2 ? 2'd0 : distance < 5'd5 ? 2'd1 : 2'd2;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        feed_tus_started[feed] <= '0;
      end else if (slot_start) begin
        feed_tus_started[feed] <= '0;
      end else if (feed_valid[feed] && feed_first[feed]) begin
        feed_tus_started[feed] <= feed_tus_started[feed] + 1'b1;
      end
    end

    assign feed_start[feed] = feed_valid[feed] && feed_first[feed];
  end

  always_comb begin
    coef_read = |feed_read;
    coef_read_addr = '0;
    coef_read_plane = '0;
    for (int feed = 0; feed < TRELLIS_FEEDS; feed++) begin
      if (feed_read[feed]) begin
        coef_read_addr  = feed_read_addr[feed];
        coef_read_plane = level_plane(TRELLIS_FEED[feed].log2_size_m2);
      end
    end
  end

  // ENGINES
  logic                                                  [TRELLIS_ENGINES-1:0] out_valid;
  logic                                                  [TRELLIS_ENGINES-1:0] out_slot;
  logic                                                  [TRELLIS_ENGINES-1:0] out_last;
  logic [TRELLIS_ENGINES-1:0][GROUP_INDEX_W-1:0]                              out_group;
  logic [TRELLIS_ENGINES-1:0][GROUP_POSITIONS-1:0][TRELLIS_LEVEL_W-1:0]       out_level;
  logic [TRELLIS_ENGINES-1:0][GROUP_POSITIONS-1:0][STATE_W-1:0]               out_state;

  for (genvar engine = 0; engine < TRELLIS_ENGINES; engine++) begin : g_engine
    localparam int LOW = 2 * engine;
    localparam int HIGH = 2 * engine + 1;

    logic                                  turn;
    logic [TRELLIS_SLOTS-1:0]              ready;
    logic                                  present_slot;
    bly_trellis_tu_t                       tu;
    logic                                  out_first;

    assign present_slot = feed_valid[HIGH];

    always_comb begin
      logic [1:0] size;
      size = TRELLIS_FEED[present_slot ? HIGH : LOW].log2_size_m2;
      tu = '0;
      tu.log2_size_m2 = size;
      tu.qp = tu_qp;
      tu.depth = frame_depth;
      tu.table_index = bly_trellis_table_e'(size);
    end

    assign feed_start_ready[LOW]  = ready[0];
    assign feed_start_ready[HIGH] = ready[1];

    bly_trellis_engine #(
        .STEP_POSITIONS(4)
    ) u_engine (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .rst_warn               (rst_warn),
        .stage_trellis_rates    (rate_set),
        .stage_trellis_align    (slot_start),
        .trellis_stage_turn     (turn),
        .trellis_stage_ready    (ready),
        .stage_trellis_valid    (feed_valid[LOW] || feed_valid[HIGH]),
        .stage_trellis_slot     (present_slot),
        .stage_trellis_first    (present_slot ? feed_first[HIGH] : feed_first[LOW]),
        .stage_trellis_last     (present_slot ? feed_last[HIGH] : feed_last[LOW]),
        .stage_trellis_tu       (tu),
        .stage_trellis_magnitude(present_slot ? feed_magnitude[HIGH] : feed_magnitude[LOW]),
        .stage_trellis_class    (present_slot ? feed_class[HIGH] : feed_class[LOW]),
        .trellis_stage_valid    (out_valid[engine]),
        .trellis_stage_slot     (out_slot[engine]),
        .trellis_stage_first    (out_first),
        .trellis_stage_last     (out_last[engine]),
        .trellis_stage_group    (out_group[engine]),
        .trellis_stage_level    (out_level[engine]),
        .trellis_stage_state    (out_state[engine])
    );

    // The turn is only observed by the checker.
    logic unused;
    assign unused = turn ^ out_first;
  end

  // LEVEL STORES
  // Each engine writes its groups into a store of its own at their CTU positions, with the state
  // of every position beside its level magnitude.
  logic [TRELLIS_ENGINES-1:0][PLANE_LANES-1:0][ENTRY_W-1:0] level_read_data;

  for (genvar engine = 0; engine < TRELLIS_ENGINES; engine++) begin : g_level_store
    localparam int PLANES = engine == 0 ? 2 : 1;

    logic [4:0]              done_low;
    logic [4:0]              done_high;
    logic [4:0]              done;
    /* verilator lint_off UNUSEDSIGNAL */
    bly_trellis_feed_t       plan;
    bly_block_geom_t         geometry;
    /* verilator lint_on UNUSEDSIGNAL */
    bly_plane_addr_t         addr;
    logic [0:0]              plane;
    group_entry_t            entry;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_low  <= '0;
        done_high <= '0;
      end else if (slot_start) begin
        done_low  <= '0;
        done_high <= '0;
      end else if (out_valid[engine] && out_last[engine]) begin
        if (out_slot[engine]) done_high <= done_high + 1'b1;
        else done_low <= done_low + 1'b1;
      end
    end

    assign feed_tus_done[2*engine]   = done_low;
    assign feed_tus_done[2*engine+1] = done_high;

    always_comb begin
      plan = TRELLIS_FEED[2*engine+int'(out_slot[engine])];
      done = out_slot[engine] ? done_high : done_low;
      geometry = block_geometry(order_block(plan.first_order + WORK_ORDER_W'(done)));
      addr = '0;
      addr.shape = PLANE_BLOCK4;
      addr.x = geometry.x0 + {GROUP_X[plan.log2_size_m2][out_group[engine]], 2'b00};
      addr.y = PLANE_ROW_W'(geometry.y0) +
          PLANE_ROW_W'({GROUP_Y[plan.log2_size_m2][out_group[engine]], 2'b00});
      plane = engine == 0 ? out_slot[engine] : 1'b0;
      for (int index = 0; index < GROUP_POSITIONS; index++) begin
        entry[GROUP_LANE[index]] = {out_state[engine][index], out_level[engine][index]};
      end
    end

    bly_plane_ram #(
        .WIDTH (ENTRY_W),
        .PLANES(PLANES),
        .ROWS  (STORE_ROWS)
    ) u_level_store (
        .clk         (clk),
        .rst_warn    (rst_warn),
        .write_enable(out_valid[engine]),
        .write_plane (plane),
        .write_addr  (addr),
        .write_mask  ('1),
        .write_data  (entry),
        .read_enable (level_read),
        .read_plane  (engine == 0 ? level_read_plane[0] : 1'b0),
        .read_addr   (level_read_addr),
        .read_data   (level_read_data[engine])
    );
  end

  // LEVEL READER
  // Beat j is read at LEVEL_READ_COUNT + j and leaves three counts later.
  logic                    reading;
  logic [BEAT_INDEX_W-1:0] read_beat;
  logic [1:0]              read_pipe;
  logic [1:0][BEAT_INDEX_W-1:0] beat_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_beat <= '0;
      read_pipe <= '0;
    end else begin
      read_pipe <= {read_pipe[0], level_read};
      if (slot_active && slot_count == SLOT_COUNT_W'(LEVEL_READ_COUNT - 1) && dq_en) begin
        reading   <= 1'b1;
        read_beat <= '0;
      end else if (reading) begin
        reading   <= read_beat != BEAT_INDEX_W'(CTU_BEATS - 1);
        read_beat <= read_beat + 1'b1;
      end
    end
  end

  always_comb begin
    logic [1:0] size;
    size = block_geometry(order_block(beat_order(int'(read_beat)))).log2_size_m2;
    level_read = reading;
    level_read_addr = BEAT_ADDRESS[read_beat];
    level_read_plane = level_plane(size);
  end

  always_ff @(posedge clk) begin
    if (level_read) beat_pipe[0] <= read_beat;
    if (read_pipe[0]) beat_pipe[1] <= beat_pipe[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trellis_level_valid <= 1'b0;
    end else begin
      trellis_level_valid <= read_pipe[1];
    end
  end

  always_ff @(posedge clk) begin
    if (read_pipe[1]) begin
      logic [1:0] size;
      logic [3:0] in_block;
      size = block_geometry(order_block(beat_order(int'(beat_pipe[1])))).log2_size_m2;
      in_block = beat_in_block(int'(beat_pipe[1]));
      trellis_level_size  <= size;
      trellis_level_first <= in_block == '0;
      trellis_level_last  <= in_block == (size == SIZE_16 ? 4'd15 : size == SIZE_8 ? 4'd3 : 4'd0);
      for (int lane = 0; lane < LANES; lane++) begin
        logic [ENTRY_W-1:0] stored;
        logic [LEVEL_W-1:0] magnitude;
        stored = level_read_data[beat_pipe[1] >= BEAT_INDEX_W'(32) ? 1 : 0][lane];
        magnitude = LEVEL_W'(stored[TRELLIS_LEVEL_W-1:0]);
        trellis_level_rows[lane]  <= sign_read_data[lane][0] ? -magnitude : magnitude;
        trellis_level_q1[lane]    <= stored[ENTRY_W-1];
        trellis_level_group[lane] <= state_group(stored[ENTRY_W-1:TRELLIS_LEVEL_W]);
      end
    end
  end

endmodule
