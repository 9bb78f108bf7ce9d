// Trellis engine and rate tables against the C model's trellis.
module tb_bly_trellis #(
    parameter int STEP_POSITIONS = 2
);

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_trellis_pkg::*;

  import "DPI-C" function void trellis_ref_state(
    input int index,
    input int value
  );
  import "DPI-C" function void trellis_ref_coefficient(
    input int index,
    input int value
  );
  import "DPI-C" function int trellis_ref_run(
    input int size,
    input int luma,
    input int qp,
    input int bit_depth
  );
  import "DPI-C" function int trellis_ref_level(input int index);
  import "DPI-C" function longint trellis_ref_lambda(
    input int qp,
    input int bit_depth
  );
  import "DPI-C" function int trellis_ref_scan(
    input int size,
    input int i
  );
  import "DPI-C" function int trellis_ref_class(
    input int luma,
    input int size,
    input int raster
  );
  import "DPI-C" function int trellis_ref_initial_state(input int index);
  import "DPI-C" function void trellis_ref_full_scale(
    input int size,
    input int pair,
    input int bit_depth,
    input int kind,
    input int seed
  );
  import "DPI-C" function int trellis_ref_coefficient_of(input int index);

  localparam int MAX_CASES = 512;
  localparam int MODEL_CONTEXTS = 117;
  localparam int FULL_SCALE_KINDS = 6;
  localparam int MTS_PAIRS = 5;

  // snapshots of a group
  localparam int SNAPSHOT_EQUAL = 0;
  localparam int SNAPSHOT_RANDOM = 1;
  localparam int SNAPSHOT_INITIAL = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic                                              rates_start;
  bly_ctx_states_t                                   rates_states;
  logic                  [TRELLIS_LAMBDA_W-1:0]      rates_lambda;
  bly_depth_e                                        rates_depth;
  logic                                              rates_valid;
  bly_trellis_rate_set_t                             rates_set;
  logic                                              align;
  logic                                              turn;
  logic                  [   TRELLIS_SLOTS-1:0]      ready;
  logic                                              pair_valid;
  logic                                              pair_slot;
  logic                                              pair_first;
  logic                                              pair_last;
  bly_trellis_tu_t                                   pair_tu;
  logic                  [STEP_POSITIONS-1:0][MAGNITUDE_W-1:0] pair_magnitude;
  logic                  [STEP_POSITIONS-1:0][            1:0] pair_class;
  logic                                              out_valid;
  logic                                              out_slot;
  logic                                              out_first;
  logic                                              out_last;
  logic                  [   GROUP_INDEX_W-1:0]      out_group;
  logic                  [ GROUP_POSITIONS-1:0][TRELLIS_LEVEL_W-1:0] out_level;
  logic                  [ GROUP_POSITIONS-1:0][STATE_W-1:0] out_state;

  bly_trellis_rates u_rates (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_rates_start (rates_start),
      .stage_rates_states(rates_states),
      .stage_rates_lambda(rates_lambda),
      .stage_rates_depth (rates_depth),
      .rates_stage_valid (rates_valid),
      .rates_stage_set   (rates_set)
  );

  bly_trellis_engine #(
      .STEP_POSITIONS(STEP_POSITIONS)
  ) u_engine (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .rst_warn               (1'b0),
      .stage_trellis_rates    (rates_set),
      .stage_trellis_align    (align),
      .trellis_stage_turn     (turn),
      .trellis_stage_ready    (ready),
      .stage_trellis_valid    (pair_valid),
      .stage_trellis_slot     (pair_slot),
      .stage_trellis_first    (pair_first),
      .stage_trellis_last     (pair_last),
      .stage_trellis_tu       (pair_tu),
      .stage_trellis_magnitude(pair_magnitude),
      .stage_trellis_class    (pair_class),
      .trellis_stage_valid    (out_valid),
      .trellis_stage_slot     (out_slot),
      .trellis_stage_first    (out_first),
      .trellis_stage_last     (out_last),
      .trellis_stage_group    (out_group),
      .trellis_stage_level    (out_level),
      .trellis_stage_state    (out_state)
  );

  bind bly_trellis_engine bly_trellis_checker u_checker (.*);
  bind bly_trellis_step bly_trellis_step_checker #(.LATENCY(STEP_LATENCY)) u_step_checker (.*);
  bind bly_trellis_quad_step bly_trellis_step_checker #(.LATENCY(QUAD_STEP_LATENCY)) u_quad_checker (.*);

  // CASES
  // A group shares one snapshot, QP and bit depth. Expected levels are magnitudes in scan order.
  int case_size     [MAX_CASES];
  int case_luma     [MAX_CASES];
  int case_coef     [MAX_CASES][256];
  int case_expect   [MAX_CASES][256];
  int case_state    [MAX_CASES][256];
  int case_count;
  longint case_end[MAX_CASES];
  longint cycle = 0;
  int drain_max[3] = '{0, 0, 0};
  longint last_start[TRELLIS_SLOTS] = '{-1, -1};
  int last_size[TRELLIS_SLOTS] = '{0, 0};
  int period_max[3] = '{0, 0, 0};
  int group_qp;
  int group_depth;
  int errors = 0;
  int tus_checked = 0;
  int nonzero_levels = 0;
  int q1_positions = 0;
  int groups_run = 0;
  int initial_groups = 0;
  int residual_tus = 0;
  int resets_run = 0;
  int measure_period = 0;
  int gap_percent = 0;

  function automatic int log2_of(input int size);
    return size == 4 ? 2 : size == 8 ? 3 : 4;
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

  task automatic add_case(input int size, input int luma);
    int positions = size * size;
    int status;
    int state;
    for (int i = 0; i < positions; i++) trellis_ref_coefficient(i, case_coef[case_count][i]);
    status = trellis_ref_run(size, luma, group_qp, group_depth);
    if (status != 0) begin
      $display("ERROR model rejected size %0d qp %0d depth %0d", size, group_qp, group_depth);
      errors++;
    end
    state = 0;
    for (int i = positions - 1; i >= 0; i--) begin
      int raster = trellis_ref_scan(size, i);
      int level = trellis_ref_level(raster);
      int magnitude = level < 0 ? -level : level;
      case_expect[case_count][i] = magnitude;
      case_state[case_count][i] = state;
      state = int'(next_state(STATE_W'(state), 1'(magnitude)));
    end
    case_size[case_count] = size;
    case_luma[case_count] = luma;
    case_count++;
  endtask

  // COEFFICIENT SHAPES
  function automatic int coefficient_limit(input int value);
    return value > 32767 ? 32767 : value < -32768 ? -32768 : value;
  endfunction

  task automatic fill_random(input int size);
    int positions = size * size;
    int range_bits = random_range(0, 16);
    int zero_percent = random_range(0, 95);
    for (int raster = 0; raster < positions; raster++) begin
      int value = 0;
      if (random_range(0, 99) >= zero_percent) begin
        value = int'($urandom % (32'd1 << range_bits));
        if ($urandom % 2 == 1) value = -value - 1;
      end
      case_coef[case_count][raster] = coefficient_limit(value);
    end
  endtask

  task automatic fill_zero(input int size);
    for (int raster = 0; raster < size * size; raster++) case_coef[case_count][raster] = 0;
  endtask

  task automatic fill_last(input int size, input int last);
    int range_bits = random_range(2, 12);
    fill_zero(size);
    for (int i = 0; i <= last; i++) begin
      int value = int'($urandom % (32'd1 << range_bits));
      if (i == last && value == 0) value = 1 << (range_bits - 1);
      case_coef[case_count][trellis_ref_scan(size, i)] = ($urandom % 2 == 1) ? -value : value;
    end
  endtask

  task automatic fill_full_scale(input int size);
    for (int raster = 0; raster < size * size; raster++) begin
      int kind = random_range(0, 3);
      case_coef[case_count][raster] = kind == 0 ? 32767 : kind == 1 ? -32768 :
          coefficient_limit(int'($urandom % 65536) - 32768);
    end
  endtask

  task automatic fill_full_scale_residual(input int size, input int pair, input int bit_depth,
                                         input int kind);
    trellis_ref_full_scale(size, pair, bit_depth, kind, int'($urandom));
    for (int raster = 0; raster < size * size; raster++)
      case_coef[case_count][raster] = trellis_ref_coefficient_of(raster);
    residual_tus++;
  endtask

  // GROUP SETUP
  task automatic start_group(input int qp, input int bit_depth, input int snapshot);
    group_qp = qp;
    group_depth = bit_depth;
    case_count = 0;
    if (snapshot == SNAPSHOT_INITIAL) initial_groups++;
    for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
      int value = snapshot == SNAPSHOT_RANDOM ? random_range(0, 127) : 64;
      if (snapshot == SNAPSHOT_INITIAL) value = trellis_ref_initial_state(context_index);
      rates_states[context_index] = CTX_STATE_W'(value);
      if (context_index < MODEL_CONTEXTS) trellis_ref_state(context_index, value);
    end
  endtask

  task automatic load_rates();
    @(negedge clk);
    rates_start = 1'b1;
    rates_lambda = TRELLIS_LAMBDA_W'(trellis_ref_lambda(group_qp, group_depth));
    rates_depth = depth_code(group_depth);
    @(negedge clk);
    rates_start = 1'b0;
    while (!rates_valid) @(negedge clk);
  endtask

  // DRIVER AND MONITOR
  // Cases alternate between the slots. A slot presents a pair in every cycle of its turn, with
  // random gaps, and the monitor checks traced pairs against the case at the head of the slot.
  int slot_queue[TRELLIS_SLOTS][$];
  int trace_queue[TRELLIS_SLOTS][$];
  int active_case[TRELLIS_SLOTS];
  int active_pair[TRELLIS_SLOTS];

  // A reset at cycle reset_cycle of the group drops every case in flight.
  task automatic run_group(input int reset_cycle = -1);
    int remaining;
    int cycles;
    load_rates();
    if (random_range(0, 1) == 1) @(negedge clk);
    align = 1'b1;
    @(negedge clk);
    align = 1'b0;
    if (turn != 1'b0) begin
      $display("ERROR turn is not 0 after an alignment");
      errors++;
    end
    for (int index = 0; index < case_count; index++) slot_queue[index%2].push_back(index);
    last_start = '{-1, -1};
    for (int slot = 0; slot < TRELLIS_SLOTS; slot++) active_case[slot] = -1;
    remaining = case_count;
    cycles = 0;
    while (remaining > 0) begin
      int slot;
      @(negedge clk);
      cycles++;
      cycle++;
      if (cycles == reset_cycle) begin
        pair_valid = 1'b0;
        rst_n = 1'b0;
        repeat (2) @(negedge clk);
        rst_n = 1'b1;
        for (int slot = 0; slot < TRELLIS_SLOTS; slot++) begin
          slot_queue[slot].delete();
          trace_queue[slot].delete();
          active_case[slot] = -1;
        end
        if (ready != '1 || out_valid || rates_valid) begin
          $display("ERROR engine not idle after a reset in traffic");
          errors++;
        end
        resets_run++;
        break;
      end
      if (cycles > 200000) begin
        $display("ERROR group timed out with %0d cases left", remaining);
        errors++;
        break;
      end

      // monitor, on the values of the cycle that just ended
      pair_valid = 1'b0;
      slot = int'(turn);
      if (active_case[slot] < 0 && slot_queue[slot].size() > 0 && ready[slot] &&
          random_range(0, 99) >= gap_percent) begin
        active_case[slot] = slot_queue[slot].pop_front();
        if (measure_period != 0 && last_start[slot] >= 0 &&
            last_size[slot] == case_size[active_case[slot]]) begin
          int size_index = log2_of(case_size[active_case[slot]]) - 2;
          if (int'(cycle - last_start[slot]) > period_max[size_index]) begin
            period_max[size_index] = int'(cycle - last_start[slot]);
          end
        end
        last_start[slot] = cycle;
        last_size[slot] = case_size[active_case[slot]];
        active_pair[slot] = case_size[active_case[slot]] * case_size[active_case[slot]] / STEP_POSITIONS - 1;
        trace_queue[slot].push_back(active_case[slot]);
        pair_first = 1'b1;
      end else begin
        pair_first = 1'b0;
      end
      if (active_case[slot] >= 0 && (pair_first || random_range(0, 99) >= gap_percent)) begin
        int index = active_case[slot];
        int size = case_size[index];
        pair_valid = 1'b1;
        pair_slot = 1'(slot);
        pair_last = active_pair[slot] == 0;
        pair_tu.log2_size_m2 = 2'(log2_of(size) - 2);
        pair_tu.qp = QP_W'(group_qp);
        pair_tu.depth = depth_code(group_depth);
        pair_tu.table_index = case_luma[index] == 0 ? TABLE_CHROMA8 :
            bly_trellis_table_e'(log2_of(size) - 2);
        for (int half = 0; half < STEP_POSITIONS; half++) begin
          int raster = trellis_ref_scan(size, STEP_POSITIONS * active_pair[slot] + half);
          int value = case_coef[index][raster];
          pair_magnitude[half] = MAGNITUDE_W'(value < 0 ? -value : value);
          pair_class[half] = 2'(trellis_ref_class(case_luma[index], size, raster));
        end
        if (active_pair[slot] == 0) begin
          case_end[index] = cycle;
          active_case[slot] = -1;
        end
        else active_pair[slot]--;
      end

      if (check_output()) remaining--;
    end
    groups_run++;
  endtask

  function automatic int check_output();
    int index;
    if (!out_valid) return 0;
    if (trace_queue[out_slot].size() == 0) begin
      $display("ERROR output on slot %0d with no case", out_slot);
      errors++;
      return 0;
    end
    index = trace_queue[out_slot][0];
    for (int offset = 0; offset < GROUP_POSITIONS; offset++) begin
      int position = GROUP_POSITIONS * int'(out_group) + offset;
      if (out_level[offset] != '0) nonzero_levels++;
      if (out_state[offset] >= 2'd2) q1_positions++;
      if (int'(out_level[offset]) != case_expect[index][position] ||
          int'(out_state[offset]) != case_state[index][position]) begin
        if (errors < 20) begin
          $display("ERROR case %0d size %0d luma %0d qp %0d depth %0d position %0d: level %0d state %0d, model %0d state %0d",
                   index, case_size[index], case_luma[index], group_qp, group_depth, position,
                   out_level[offset], out_state[offset], case_expect[index][position],
                   case_state[index][position]);
        end
        errors++;
      end
    end
    if (out_first != (out_group == 0)) errors++;
    if (out_last) begin
      if (int'(out_group) != case_size[index] * case_size[index] / GROUP_POSITIONS - 1) begin
        $display("ERROR case %0d ended at group %0d", index, out_group);
        errors++;
      end
      begin
        int drain = int'(cycle - case_end[index]);
        int size_index = log2_of(case_size[index]) - 2;
        if (drain > drain_max[size_index]) drain_max[size_index] = drain;
      end
      void'(trace_queue[out_slot].pop_front());
      tus_checked++;
      return 1;
    end
    return 0;
  endfunction

  // TESTS
  task automatic add_every_table(input int shape);
    for (int kind = 0; kind < 4; kind++) begin
      int size = kind == 3 ? 8 : 4 << kind;
      int luma = kind == 3 ? 0 : 1;
      case (shape)
        0: fill_zero(size);
        1: fill_random(size);
        default: fill_full_scale(size);
      endcase
      add_case(size, luma);
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    align = 1'b0;
    rates_start = 1'b0;
    rates_states = '0;
    rates_lambda = '0;
    rates_depth = DEPTH_8;
    pair_valid = 1'b0;
    pair_slot = 1'b0;
    pair_first = 1'b0;
    pair_last = 1'b0;
    pair_tu = '0;
    pair_magnitude = '0;
    pair_class = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // all zeros, every bit depth
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      start_group(26 + 6 * (bit_depth - 8), bit_depth, SNAPSHOT_RANDOM);
      add_every_table(0);
      run_group();
    end

    // one large coefficient, at the lowest and the highest QP
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      for (int end_qp = 0; end_qp < 2; end_qp++) begin
        start_group(end_qp != 0 ? qp_max(bit_depth) : 0, bit_depth, SNAPSHOT_RANDOM);
        for (int kind = 0; kind < 4; kind++) begin
          automatic int size = kind == 3 ? 8 : 4 << kind;
          fill_zero(size);
          case_coef[case_count][random_range(0, size * size - 1)] =
              $urandom % 2 == 1 ? -32768 : 32767;
          add_case(size, kind == 3 ? 0 : 1);
        end
        run_group();
      end
    end

    // last position at every scan position
    for (int kind = 0; kind < 4; kind++) begin
      automatic int size = kind == 3 ? 8 : 4 << kind;
      start_group(random_range(10, 45), 10, SNAPSHOT_RANDOM);
      for (int last = 0; last < size * size; last++) begin
        fill_last(size, last);
        add_case(size, kind == 3 ? 0 : 1);
      end
      run_group();
    end

    // 12-bit full-scale coefficients
    for (int qp = 0; qp <= qp_max(12); qp += 5) begin
      start_group(qp, 12, SNAPSHOT_RANDOM);
      add_every_table(2);
      add_every_table(2);
      run_group();
    end

    // 12-bit full-scale residuals through every transform pair, at every QP
    for (int qp = 0; qp <= qp_max(12); qp++) begin
      start_group(qp, 12, SNAPSHOT_RANDOM);
      for (int kind = 0; kind < FULL_SCALE_KINDS; kind++) begin
        automatic int size = 4 << (kind % 3);
        fill_full_scale_residual(size, (qp + kind) % MTS_PAIRS, 12, kind);
        add_case(size, 1);
      end
      fill_full_scale_residual(8, 0, 12, qp % FULL_SCALE_KINDS);
      add_case(8, 0);
      run_group();
    end

    // the initial snapshot of a slice start at every QP of every bit depth
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      for (int qp = 0; qp <= qp_max(bit_depth); qp++) begin
        start_group(qp, bit_depth, SNAPSHOT_INITIAL);
        add_every_table(1);
        run_group();
      end
    end

    // every QP of every bit depth, with gaps between pairs
    gap_percent = 20;
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      for (int qp = 0; qp <= qp_max(bit_depth); qp++) begin
        start_group(qp, bit_depth, SNAPSHOT_RANDOM);
        add_every_table(1);
        run_group();
      end
    end
    gap_percent = 0;

    // equal bin costs in every context, which makes ties common
    for (int group = 0; group < 100; group++) begin
      automatic int bit_depth = 8 + 2 * random_range(0, 2);
      start_group(random_range(0, qp_max(bit_depth)), bit_depth, SNAPSHOT_EQUAL);
      for (int count = 0; count < 12; count++) begin
        automatic int kind = random_range(0, 3);
        automatic int size = kind == 3 ? 8 : 4 << kind;
        if (random_range(0, 1) == 0) fill_random(size);
        else fill_last(size, random_range(0, size * size - 1));
        add_case(size, kind == 3 ? 0 : 1);
      end
      run_group();
    end

    // runs of one size back to back on both slots, to measure the period of a slot
    for (int kind = 0; kind < 3; kind++) begin
      measure_period = 1;
      start_group(20, 8, SNAPSHOT_RANDOM);
      for (int count = 0; count < 24; count++) begin
        fill_random(4 << kind);
        add_case(4 << kind, 1);
      end
      run_group();
      measure_period = 0;
    end

    // resets in traffic, each followed by a group that must run clean
    for (int trial = 0; trial < 6; trial++) begin
      start_group(30, 10, SNAPSHOT_RANDOM);
      add_every_table(1);
      add_every_table(1);
      run_group(random_range(5, 300));
      start_group(30, 10, SNAPSHOT_RANDOM);
      add_every_table(1);
      run_group();
    end

    // random groups
    for (int group = 0; group < 700; group++) begin
      automatic int bit_depth = 8 + 2 * random_range(0, 2);
      start_group(random_range(0, qp_max(bit_depth)), bit_depth, SNAPSHOT_RANDOM);
      gap_percent = random_range(0, 1) * 30;
      for (int count = 0; count < 12; count++) begin
        automatic int kind = random_range(0, 3);
        automatic int size = kind == 3 ? 8 : 4 << kind;
        fill_random(size);
        add_case(size, kind == 3 ? 0 : 1);
      end
      run_group();
    end

    repeat (40) @(negedge clk);
    if (out_valid || errors != 0) begin
      $display("FAIL seed %0d: %0d errors over %0d TUs in %0d groups", seed, errors, tus_checked,
               groups_run);
    end else begin
      $display("PASS seed %0d, %0d positions per step: %0d TUs in %0d groups, %0d nonzero levels, %0d positions in Q1, %0d resets in traffic, %0d full-scale residual TUs, %0d groups on the initial snapshot",
               seed, STEP_POSITIONS, tus_checked, groups_run, nonzero_levels, q1_positions, resets_run,
               residual_tus, initial_groups);
    end
    $display("cycles from the last pair to the last group, at most: 4x4 %0d, 8x8 %0d, 16x16 %0d",
             drain_max[0], drain_max[1], drain_max[2]);
    $display("cycles between TU starts of a slot in runs of one size, at most: 4x4 %0d, 8x8 %0d, 16x16 %0d",
             period_max[0], period_max[1], period_max[2]);
    $finish;
  end

endmodule
