// Feeds, engines and level paths of decide on the constant table against the C model.
module tb_bly_trellis_feed;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
  import bly_trellis_pkg::*;
  import bly_decide_table_pkg::*;

  import "DPI-C" function void feed_ref_state(
    input int index,
    input int value
  );
  import "DPI-C" function int feed_ref_initial_state(input int index);
  import "DPI-C" function longint feed_ref_lambda(
    input int qp,
    input int bit_depth
  );
  import "DPI-C" function void feed_ref_coefficient(
    input int raster,
    input int value
  );
  import "DPI-C" function int feed_ref_run(
    input int size,
    input int luma,
    input int qp,
    input int bit_depth,
    input int dq
  );
  import "DPI-C" function int feed_ref_level(input int raster);
  import "DPI-C" function int feed_ref_dequantized(input int raster);
  import "DPI-C" function int feed_ref_scan(
    input int size,
    input int i
  );

  localparam int MODEL_CONTEXTS = 117;
  localparam int MAX_SLOTS = 8;
  localparam int LEVEL_WORDS_MAX = 72;

  localparam int SNAPSHOT_RANDOM = 0;
  localparam int SNAPSHOT_INITIAL = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // STAGE SIGNALS
  logic [SLOT_COUNT_W-1:0] count;
  logic                    active;
  logic                    dq_en;
  logic [        QP_W-1:0] qp;
  bly_depth_e              depth;

  logic                     large_valid;
  logic [GROUP_INDEX_W-1:0] large_group;
  bly_mts_tu_t              large_tu;
  bly_pair_group_t          large_coef;
  logic                     small_valid;
  bly_mts_tu_t              small_tu;
  bly_pair_group_t          small_coef;
  logic                     large_select;
  bly_mts_tu_t              large_select_tu;
  bly_mts_t                 large_select_pair;
  logic                     small_select;
  bly_mts_tu_t              small_select_tu;
  bly_mts_t                 small_select_pair;

  // RATE TABLES
  logic                                        rates_start;
  bly_ctx_states_t                             rates_states;
  logic                  [TRELLIS_LAMBDA_W-1:0] rates_lambda;
  logic                                        rates_valid;
  bly_trellis_rate_set_t                       rates_set;

  bly_trellis_rates u_rates (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_rates_start (rates_start),
      .stage_rates_states(rates_states),
      .stage_rates_lambda(rates_lambda),
      .stage_rates_depth (depth),
      .rates_stage_valid (rates_valid),
      .rates_stage_set   (rates_set)
  );

  // FEEDS
  logic            [DECIDE_PATHS-1:0]                               align;
  logic            [DECIDE_PATHS-1:0][MAX_SLOTS-1:0]                slot_valid;
  logic            [DECIDE_PATHS-1:0][MAX_SLOTS-1:0]                slot_first;
  logic            [DECIDE_PATHS-1:0][MAX_SLOTS-1:0]                slot_last;
  bly_trellis_tu_t [DECIDE_PATHS-1:0][MAX_SLOTS-1:0]                slot_tu;
  logic [DECIDE_PATHS-1:0][MAX_SLOTS-1:0][3:0][MAGNITUDE_W-1:0]     slot_magnitude;
  logic [DECIDE_PATHS-1:0][MAX_SLOTS-1:0][3:0][1:0]                 slot_class;
  logic            [DECIDE_PATHS-1:0]                               level_write;
  logic            [DECIDE_PATHS-1:0][6:0]                          level_write_address;
  bly_level_word_t [DECIDE_PATHS-1:0]                               level_write_data;
  logic            [DECIDE_PATHS-1:0]                               level_read;
  logic            [DECIDE_PATHS-1:0][6:0]                          level_read_address;
  bly_level_word_t [DECIDE_PATHS-1:0]                               level_read_data;

  logic            [DECIDE_ENGINES-1:0]                                      out_valid;
  logic            [DECIDE_ENGINES-1:0]                                      out_slot;
  logic            [DECIDE_ENGINES-1:0][GROUP_INDEX_W-1:0]                   out_group;
  logic [DECIDE_ENGINES-1:0][GROUP_POSITIONS-1:0][TRELLIS_LEVEL_W-1:0]       out_level;
  logic [DECIDE_ENGINES-1:0][GROUP_POSITIONS-1:0][STATE_W-1:0]               out_state;
  logic            [DECIDE_ENGINES-1:0][TRELLIS_SLOTS-1:0]                   engine_ready;

  logic                     [DECIDE_PATHS-1:0] rate_valid;
  logic                     [DECIDE_PATHS-1:0] rate_first;
  logic                     [DECIDE_PATHS-1:0] rate_last;
  logic [DECIDE_PATHS-1:0][  DECIDE_TU_W-1:0]  rate_tu;
  logic [DECIDE_PATHS-1:0][GROUP_INDEX_W-1:0]  rate_group;
  bly_level_group_t         [DECIDE_PATHS-1:0] rate_levels;
  logic                     [DECIDE_PATHS-1:0] queue_valid;
  logic                     [DECIDE_PATHS-1:0] queue_first;
  logic                     [DECIDE_PATHS-1:0] queue_last;
  logic [DECIDE_PATHS-1:0][  DECIDE_TU_W-1:0]  queue_tu;
  logic [DECIDE_PATHS-1:0][GROUP_INDEX_W-1:0]  queue_group;
  bly_coef_group_t          [DECIDE_PATHS-1:0] queue_coef;

  for (genvar path = 0; path < DECIDE_PATHS; path++) begin : g_path
    localparam bly_decide_path_e PATH = bly_decide_path_e'(path);
    localparam int SLOTS = int'(FEED_SLOT_COUNT[PATH]);
    localparam int WORDS = int'(PATH_LEVEL_WORDS[PATH]);
    localparam int ADDR_W = $clog2(WORDS);
    localparam bit SMALL = PATH == PATH_4X4;

    logic            [SLOTS-1:0]                   valid;
    logic            [SLOTS-1:0]                   first;
    logic            [SLOTS-1:0]                   last;
    bly_trellis_tu_t [SLOTS-1:0]                   tu;
    logic [SLOTS-1:0][3:0][MAGNITUDE_W-1:0]        magnitude;
    logic [SLOTS-1:0][3:0][1:0]                    position_class;
    logic [ADDR_W-1:0]                             write_address;
    logic [ADDR_W-1:0]                             read_address;

    bly_trellis_feed #(
        .PATH(PATH)
    ) u_feed (
        .clk                   (clk),
        .rst_n                 (rst_n),
        .rst_warn              (1'b0),
        .stage_feed_count      (count),
        .stage_feed_active     (active),
        .stage_feed_qp         (qp),
        .stage_feed_depth      (depth),
        .former_feed_valid     (SMALL ? small_valid : large_valid),
        .former_feed_group     (SMALL ? '0 : large_group),
        .former_feed_tu        (SMALL ? small_tu : large_tu),
        .former_feed_coef      (SMALL ? small_coef : large_coef),
        .select_feed_valid     (SMALL ? small_select : large_select),
        .select_feed_tu        (SMALL ? small_select_tu : large_select_tu),
        .select_feed_pair      (SMALL ? small_select_pair : large_select_pair),
        .feed_trellis_align    (align[path]),
        .feed_trellis_valid    (valid),
        .feed_trellis_first    (first),
        .feed_trellis_last     (last),
        .feed_trellis_tu       (tu),
        .feed_trellis_magnitude(magnitude),
        .feed_trellis_class    (position_class),
        .feed_level_write      (level_write[path]),
        .feed_level_address    (write_address),
        .feed_level_data       (level_write_data[path])
    );

    always_comb begin
      slot_valid[path] = '0;
      slot_first[path] = '0;
      slot_last[path] = '0;
      slot_tu[path] = '0;
      slot_magnitude[path] = '0;
      slot_class[path] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_valid[path][slot] = valid[slot];
        slot_first[path][slot] = first[slot];
        slot_last[path][slot] = last[slot];
        slot_tu[path][slot] = tu[slot];
        slot_magnitude[path][slot] = magnitude[slot];
        slot_class[path][slot] = position_class[slot];
      end
      level_write_address[path] = 7'(write_address);
      read_address = ADDR_W'(level_read_address[path]);
    end

    bly_sram_1r1w #(
        .DEPTH(WORDS),
        .WIDTH($bits(bly_level_word_t))
    ) u_level_ram (
        .clk          (clk),
        .rst_warn     (1'b0),
        .read_enable  (level_read[path]),
        .read_address (read_address),
        .read_data    (level_read_data[path]),
        .write_enable (level_write[path]),
        .write_address(write_address),
        .write_data   (level_write_data[path])
    );

    logic [ADDR_W-1:0] path_read_address;

    assign level_read_address[path] = 7'(path_read_address);

    bly_level_path #(
        .PATH(PATH)
    ) u_level_path (
        .clk               (clk),
        .rst_n             (rst_n),
        .stage_path_count  (count),
        .stage_path_active (active),
        .stage_path_dq_en  (dq_en),
        .stage_path_qp     (qp),
        .stage_path_depth  (depth),
        .trellis_path_valid(out_valid),
        .trellis_path_slot (out_slot),
        .trellis_path_group(out_group),
        .trellis_path_level(out_level),
        .trellis_path_state(out_state),
        .path_level_read   (level_read[path]),
        .path_level_address(path_read_address),
        .level_path_data   (level_read_data[path]),
        .path_rate_valid   (rate_valid[path]),
        .path_rate_first   (rate_first[path]),
        .path_rate_last    (rate_last[path]),
        .path_rate_tu      (rate_tu[path]),
        .path_rate_group   (rate_group[path]),
        .path_rate_levels  (rate_levels[path]),
        .path_queue_valid  (queue_valid[path]),
        .path_queue_first  (queue_first[path]),
        .path_queue_last   (queue_last[path]),
        .path_queue_tu     (queue_tu[path]),
        .path_queue_group  (queue_group[path]),
        .path_queue_coef   (queue_coef[path])
    );
  end

  // ENGINES
  // Each engine slot is driven by exactly one feed slot of the table.
  for (genvar engine = 0; engine < DECIDE_ENGINES; engine++) begin : g_engine
    logic                                  valid;
    logic                                  slot;
    logic                                  first;
    logic                                  last;
    bly_trellis_tu_t                       tu;
    logic [3:0][MAGNITUDE_W-1:0]           magnitude;
    logic [3:0][1:0]                       position_class;
    logic                                  turn;
    logic                                  out_first;
    logic                                  out_last;

    always_comb begin
      valid = 1'b0;
      slot = 1'b0;
      first = 1'b0;
      last = 1'b0;
      tu = '0;
      magnitude = '0;
      position_class = '0;
      for (int path = 0; path < DECIDE_PATHS; path++) begin
        for (int feed_slot = 0; feed_slot < int'(FEED_SLOT_COUNT[path]); feed_slot++) begin
          if (int'(FEED_SLOT_ENGINE[path][feed_slot][3:1]) == engine &&
              slot_valid[path][feed_slot]) begin
            valid = 1'b1;
            slot = FEED_SLOT_ENGINE[path][feed_slot][0];
            first = slot_first[path][feed_slot];
            last = slot_last[path][feed_slot];
            tu = slot_tu[path][feed_slot];
            magnitude = slot_magnitude[path][feed_slot];
            position_class = slot_class[path][feed_slot];
          end
        end
      end
    end

    bly_trellis_engine #(
        .STEP_POSITIONS(4)
    ) u_engine (
        .clk                    (clk),
        .rst_n                  (rst_n),
        .rst_warn               (1'b0),
        .stage_trellis_rates    (rates_set),
        .stage_trellis_align    (align[0]),
        .trellis_stage_turn     (turn),
        .trellis_stage_ready    (engine_ready[engine]),
        .stage_trellis_valid    (valid),
        .stage_trellis_slot     (slot),
        .stage_trellis_first    (first),
        .stage_trellis_last     (last),
        .stage_trellis_tu       (tu),
        .stage_trellis_magnitude(magnitude),
        .stage_trellis_class    (position_class),
        .trellis_stage_valid    (out_valid[engine]),
        .trellis_stage_slot     (out_slot[engine]),
        .trellis_stage_first    (out_first),
        .trellis_stage_last     (out_last),
        .trellis_stage_group    (out_group[engine]),
        .trellis_stage_level    (out_level[engine]),
        .trellis_stage_state    (out_state[engine])
    );
  end

  bind bly_trellis_engine bly_trellis_checker u_checker (.*);
  bind bly_trellis_quad_step bly_trellis_step_checker #(.LATENCY(QUAD_STEP_LATENCY)) u_quad_checker (.*);
  bind bly_trellis_feed bly_trellis_feed_checker #(.PATH(PATH)) u_feed_checker (.*);
  bind bly_level_path bly_level_path_checker u_path_checker (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_path_dq_en  (stage_path_dq_en),
      .taken             (taken),
      .trellis_path_group(trellis_path_group),
      .due_q             (due_q),
      .due_group         (due_tag_q.group)
  );

  // CTU DATA
  // Five pairs of coefficients of every TU in raster order, the chosen pair, and the model's
  // levels and dequantized coefficients of the chosen pair.
  int ctu_coef      [DECIDE_TUS][MTS_PAIRS][256];
  int ctu_choice    [DECIDE_TUS];
  int ctu_level     [DECIDE_TUS][256];
  int ctu_state     [DECIDE_TUS][256];
  int ctu_dequant   [DECIDE_TUS][256];
  int groups_seen   [DECIDE_TUS];
  int queue_seen    [DECIDE_TUS];
  int ctu_qp;
  int ctu_depth;
  int ctu_dq;
  int scan_raster   [3][256];
  int errors = 0;
  int ctus_run = 0;
  int tus_checked = 0;
  int groups_checked = 0;
  int nonzero_levels = 0;
  int q1_positions = 0;
  int ctus_dq_off = 0;
  int ctus_initial = 0;
  int resets_run = 0;
  int pair_counts[MTS_PAIRS];
  int size_counts[4];

  function automatic int size_of(input int tu);
    return 4 << int'(DECIDE_PLAN[tu].log2_size_m2);
  endfunction

  function automatic bly_depth_e depth_code(input int bit_depth);
    return bit_depth == 12 ? DEPTH_12 : bit_depth == 10 ? DEPTH_10 : DEPTH_8;
  endfunction

  function automatic int qp_max(input int bit_depth);
    return 51 + 6 * (bit_depth - 8);
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  function automatic int coefficient_limit(input int value);
    return value > 32767 ? 32767 : value < -32768 ? -32768 : value;
  endfunction

  // COEFFICIENT SHAPES
  task automatic fill_pair(input int tu, input int pair, input int shape);
    int positions = size_of(tu) * size_of(tu);
    int range_bits = random_range(0, 16);
    int zero_percent = random_range(0, 95);
    for (int raster = 0; raster < positions; raster++) begin
      int value = 0;
      case (shape)
        0: value = 0;
        1: begin
          int kind = random_range(0, 3);
          value = kind == 0 ? 32767 : kind == 1 ? -32768 : int'($urandom % 65536) - 32768;
        end
        default: begin
          if (random_range(0, 99) >= zero_percent) begin
            value = int'($urandom % (32'd1 << range_bits));
            if ($urandom % 2 == 1) value = -value - 1;
          end
        end
      endcase
      ctu_coef[tu][pair][raster] = coefficient_limit(value);
    end
  endtask

  task automatic prepare_ctu(input int bit_depth, input int qp_value, input int dq,
                             input int snapshot, input int mts);
    ctu_qp = qp_value;
    ctu_depth = bit_depth;
    ctu_dq = dq;
    if (dq == 0) ctus_dq_off++;
    if (snapshot == SNAPSHOT_INITIAL) ctus_initial++;
    for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
      int value = random_range(0, 127);
      if (snapshot == SNAPSHOT_INITIAL) value = feed_ref_initial_state(context_index);
      rates_states[context_index] = CTX_STATE_W'(value);
      if (context_index < MODEL_CONTEXTS) feed_ref_state(context_index, value);
    end
    for (int tu = 0; tu < DECIDE_TUS; tu++) begin
      int size = size_of(tu);
      int positions = size * size;
      int status;
      int state;
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        int roll = random_range(0, 99);
        fill_pair(tu, pair, roll < 5 ? 0 : roll < 12 ? 1 : 2);
      end
      ctu_choice[tu] = mts != 0 && !DECIDE_PLAN[tu].chroma ? random_range(0, MTS_PAIRS - 1) : 0;
      pair_counts[ctu_choice[tu]]++;
      size_counts[DECIDE_PLAN[tu].chroma ? 3 : int'(DECIDE_PLAN[tu].log2_size_m2)]++;
      for (int raster = 0; raster < positions; raster++) begin
        feed_ref_coefficient(raster, ctu_coef[tu][ctu_choice[tu]][raster]);
      end
      status = feed_ref_run(size, DECIDE_PLAN[tu].chroma ? 0 : 1, qp_value, bit_depth, dq);
      if (status != 0) begin
        $display("ERROR model rejected TU %0d at qp %0d depth %0d", tu, qp_value, bit_depth);
        errors++;
      end
      state = 0;
      for (int i = positions - 1; i >= 0; i--) begin
        int raster = scan_raster[DECIDE_PLAN[tu].log2_size_m2][i];
        int level = feed_ref_level(raster);
        int magnitude = level < 0 ? -level : level;
        ctu_level[tu][i] = level;
        ctu_state[tu][i] = dq != 0 ? state : 0;
        state = int'(next_state(STATE_W'(state), 1'(magnitude)));
      end
      for (int raster = 0; raster < positions; raster++) begin
        ctu_dequant[tu][raster] = feed_ref_dequantized(raster);
      end
      groups_seen[tu] = 0;
      queue_seen[tu] = 0;
    end
  endtask

  // RATES
  task automatic load_rates();
    @(negedge clk);
    rates_start = 1'b1;
    rates_lambda = TRELLIS_LAMBDA_W'(feed_ref_lambda(ctu_qp, ctu_depth));
    depth = depth_code(ctu_depth);
    qp = QP_W'(ctu_qp);
    dq_en = 1'(ctu_dq);
    @(negedge clk);
    rates_start = 1'b0;
    while (!rates_valid) @(negedge clk);
  endtask

  // DRIVERS
  // The large lane gives one group per cycle and its selector one choice, and the 4x4 lane the
  // same, all at the counts of the table.
  function automatic bly_coef_group_t pair_group(input int tu, input int pair, input int group);
    bly_coef_group_t result;
    for (int index = 0; index < GROUP_POSITIONS; index++) begin
      int raster = scan_raster[DECIDE_PLAN[tu].log2_size_m2][16 * group + index];
      result[index] = COEF_W'(ctu_coef[tu][pair][raster]);
    end
    return result;
  endfunction

  function automatic bly_mts_tu_t mts_tu(input int tu);
    bly_mts_tu_t record;
    record = '0;
    record.id = TU_ID_W'(tu);
    record.log2_size_m2 = DECIDE_PLAN[tu].log2_size_m2;
    record.depth = depth_code(ctu_depth);
    record.chroma = DECIDE_PLAN[tu].chroma;
    record.mts_en = 1'b1;
    return record;
  endfunction

  task automatic drive_count(input int now);
    large_valid = 1'b0;
    small_valid = 1'b0;
    large_select = 1'b0;
    small_select = 1'b0;
    for (int tu = 0; tu < DECIDE_TUS; tu++) begin
      int groups = size_of(tu) * size_of(tu) / GROUP_POSITIONS;
      int group = int'(DECIDE_PLAN[tu].last_group) - now;
      if (group >= 0 && group < groups) begin
        bly_pair_group_t coef;
        for (int pair = 0; pair < MTS_PAIRS; pair++) coef[pair] = pair_group(tu, pair, group);
        if (DECIDE_PLAN[tu].path == PATH_4X4) begin
          small_valid = 1'b1;
          small_tu = mts_tu(tu);
          small_coef = coef;
        end else begin
          large_valid = 1'b1;
          large_group = GROUP_INDEX_W'(group);
          large_tu = mts_tu(tu);
          large_coef = coef;
        end
      end
      if (int'(DECIDE_PLAN[tu].choice) == now) begin
        if (DECIDE_PLAN[tu].path == PATH_4X4) begin
          small_select = 1'b1;
          small_select_tu = mts_tu(tu);
          small_select_pair = bly_mts_t'(ctu_choice[tu]);
        end else begin
          large_select = 1'b1;
          large_select_tu = mts_tu(tu);
          large_select_pair = bly_mts_t'(ctu_choice[tu]);
        end
      end
    end
  endtask

  // MONITOR
  // Registered outputs of the cycle that just ended are checked against the model, the group
  // against its count from the table.
  task automatic check_outputs(input int now);
    for (int path = 0; path < DECIDE_PATHS; path++) begin
      if (rate_valid[path]) begin
        int tu = int'(rate_tu[path]);
        int group = int'(rate_group[path]);
        int due = int'(DECIDE_PLAN[tu].trace_first) + 2 * group + 1;
        if (now != due || DECIDE_PLAN[tu].path != bly_decide_path_e'(path)) begin
          $display("ERROR path %0d TU %0d group %0d at count %0d, table %0d", path, tu, group,
                   now, due);
          errors++;
        end
        for (int index = 0; index < GROUP_POSITIONS; index++) begin
          int expected = ctu_level[tu][16*group+index];
          int magnitude = int'(rate_levels[path].magnitude[index]);
          int level = rate_levels[path].sign[index] ? -magnitude : magnitude;
          if (level != 0) nonzero_levels++;
          if (rate_levels[path].state[index] >= 2'd2) q1_positions++;
          if (level != expected || int'(rate_levels[path].state[index]) !=
              ctu_state[tu][16*group+index]) begin
            if (errors < 20) begin
              $display("ERROR qp %0d depth %0d dq %0d TU %0d position %0d: level %0d state %0d, model %0d state %0d",
                       ctu_qp, ctu_depth, ctu_dq, tu, 16 * group + index, level,
                       rate_levels[path].state[index], expected, ctu_state[tu][16*group+index]);
            end
            errors++;
          end
        end
        if (rate_first[path] != (group == 0) ||
            rate_last[path] != (group == size_of(tu) * size_of(tu) / 16 - 1)) begin
          $display("ERROR path %0d TU %0d group %0d first or last flag", path, tu, group);
          errors++;
        end
        groups_seen[tu]++;
        groups_checked++;
      end
      if (queue_valid[path]) begin
        int tu = int'(queue_tu[path]);
        int group = int'(queue_group[path]);
        int size = size_of(tu);
        int first_raster = scan_raster[DECIDE_PLAN[tu].log2_size_m2][16 * group];
        int x0 = (first_raster % size) & ~3;
        int y0 = (first_raster / size) & ~3;
        if (now != int'(DECIDE_PLAN[tu].trace_first) + 2 * group + 6) begin
          $display("ERROR path %0d TU %0d dequantized group %0d at count %0d", path, tu, group,
                   now);
          errors++;
        end
        for (int index = 0; index < GROUP_POSITIONS; index++) begin
          int raster = (y0 + index / 4) * size + x0 + index % 4;
          logic signed [COEF_W-1:0] coef = queue_coef[path][index];
          int value = int'(coef);
          if (value != ctu_dequant[tu][raster]) begin
            if (errors < 20) begin
              $display("ERROR qp %0d depth %0d dq %0d TU %0d raster %0d: dequantized %0d, model %0d",
                       ctu_qp, ctu_depth, ctu_dq, tu, raster, value,
                       ctu_dequant[tu][raster]);
            end
            errors++;
          end
        end
        if (queue_last[path]) begin
          if (now != int'(DECIDE_PLAN[tu].inverse) - 1 + (path == int'(PATH_4X4) ? 1 : 0)) begin
            $display("ERROR TU %0d last dequantized group at %0d, inverse count %0d", tu, now,
                     DECIDE_PLAN[tu].inverse);
            errors++;
          end
        end
        queue_seen[tu]++;
      end
    end
  endtask

  // CTU RUN
  // A reset at reset_count drops the CTU, and nothing of it may appear afterwards.
  task automatic run_ctu(input int reset_count = -1);
    load_rates();
    active = 1'b1;
    for (int now = 0; now < SLOT_CYCLES; now++) begin
      @(negedge clk);
      check_outputs(now);
      count = SLOT_COUNT_W'(now);
      drive_count(now);
      if (now == reset_count) begin
        active = 1'b0;
        large_valid = 1'b0;
        small_valid = 1'b0;
        large_select = 1'b0;
        small_select = 1'b0;
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        if (rate_valid != '0 || queue_valid != '0 || out_valid != '0 || level_write != '0) begin
          $display("ERROR outputs after a reset in traffic");
          errors++;
        end
        resets_run++;
        return;
      end
    end
    @(negedge clk);
    check_outputs(SLOT_CYCLES);
    active = 1'b0;
    large_valid = 1'b0;
    small_valid = 1'b0;
    large_select = 1'b0;
    small_select = 1'b0;
    repeat (4) @(negedge clk);
    if (rate_valid != '0 || queue_valid != '0 || out_valid != '0) begin
      $display("ERROR outputs after the end of the CTU");
      errors++;
    end
    for (int tu = 0; tu < DECIDE_TUS; tu++) begin
      int groups = size_of(tu) * size_of(tu) / GROUP_POSITIONS;
      if (groups_seen[tu] != groups || queue_seen[tu] != groups) begin
        $display("ERROR TU %0d: %0d groups of levels and %0d dequantized, %0d expected", tu,
                 groups_seen[tu], queue_seen[tu], groups);
        errors++;
      end else begin
        tus_checked++;
      end
    end
    ctus_run++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int code = 0; code < 3; code++) begin
      for (int i = 0; i < (16 << (2 * code)); i++) scan_raster[code][i] = feed_ref_scan(4 << code, i);
    end
    for (int pair = 0; pair < MTS_PAIRS; pair++) pair_counts[pair] = 0;
    for (int code = 0; code < 4; code++) size_counts[code] = 0;
    count = '0;
    active = 1'b0;
    dq_en = 1'b1;
    qp = '0;
    depth = DEPTH_8;
    rates_start = 1'b0;
    rates_states = '0;
    rates_lambda = '0;
    large_valid = 1'b0;
    large_group = '0;
    large_tu = '0;
    large_coef = '0;
    small_valid = 1'b0;
    small_tu = '0;
    small_coef = '0;
    large_select = 1'b0;
    large_select_tu = '0;
    large_select_pair = '0;
    small_select = 1'b0;
    small_select_tu = '0;
    small_select_pair = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every QP of every bit depth, with both quantizers and both snapshots
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      for (int qp_value = 0; qp_value <= qp_max(bit_depth); qp_value++) begin
        prepare_ctu(bit_depth, qp_value, 1, qp_value % 2, 1);
        run_ctu();
        if (qp_value % 3 == 0) begin
          prepare_ctu(bit_depth, qp_value, 0, SNAPSHOT_RANDOM, qp_value % 2);
          run_ctu();
        end
      end
    end

    // resets in traffic, each followed by a CTU that must run clean
    for (int trial = 0; trial < 4; trial++) begin
      prepare_ctu(10, random_range(0, qp_max(10)), 1, SNAPSHOT_RANDOM, 1);
      run_ctu(random_range(60, 330));
      prepare_ctu(10, random_range(0, qp_max(10)), 1, SNAPSHOT_RANDOM, 1);
      run_ctu();
    end

    // random CTUs
    for (int trial = 0; trial < 20; trial++) begin
      automatic int bit_depth = 8 + 2 * random_range(0, 2);
      prepare_ctu(bit_depth, random_range(0, qp_max(bit_depth)), random_range(0, 3) != 0 ? 1 : 0,
                  random_range(0, 1), random_range(0, 1));
      run_ctu();
    end

    if (errors != 0) begin
      $display("FAIL seed %0d: %0d errors over %0d TUs in %0d CTUs", seed, errors, tus_checked,
               ctus_run);
    end else begin
      $display("PASS seed %0d: %0d TUs in %0d CTUs (%0d with dependent quantization off, %0d on the initial snapshot), %0d groups, %0d nonzero levels, %0d positions in Q1, %0d resets in traffic",
               seed, tus_checked, ctus_run, ctus_dq_off, ctus_initial, groups_checked,
               nonzero_levels, q1_positions, resets_run);
      $display("chosen pairs 0 to 4: %0d %0d %0d %0d %0d, TUs of 4x4, 8x8, 16x16 and chroma: %0d %0d %0d %0d",
               pair_counts[0], pair_counts[1], pair_counts[2], pair_counts[3], pair_counts[4],
               size_counts[0], size_counts[1], size_counts[2], size_counts[3]);
    end
    $finish;
  end

endmodule
