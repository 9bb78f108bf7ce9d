// TU trellis of reconstruct against the C model's trellis.
module tb_bly_recon_trellis_tu;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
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
  import "DPI-C" function int trellis_tu_initial_state(input int index);

  localparam int MODEL_CONTEXTS = 117;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                                      rates_start;
  bly_ctx_states_t                                           rates_states;
  logic                  [TRELLIS_LAMBDA_W-1:0]              rates_lambda;
  bly_depth_e                                                rates_depth;
  logic                                                      rates_valid;
  bly_trellis_rate_set_t                                     rates_set;
  logic                                                      beat_valid;
  logic                                                      beat_first;
  logic                                                      beat_last;
  bly_trellis_tu_t                                           beat_tu;
  logic signed           [    BEAT_SAMPLES-1:0][ COEF_W-1:0] beat_coef;
  logic                                                      out_valid;
  logic                                                      out_first;
  logic                                                      out_last;
  logic signed           [    BEAT_SAMPLES-1:0][LEVEL_W-1:0] out_level;
  logic                  [    BEAT_SAMPLES-1:0]              out_q1;
  logic                                                      out_busy;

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

  bly_recon_trellis_tu u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_warn         (1'b0),
      .rates_trellis_set(rates_set),
      .tu_trellis_valid (beat_valid),
      .tu_trellis_first (beat_first),
      .tu_trellis_last  (beat_last),
      .tu_trellis_tu    (beat_tu),
      .tu_trellis_coef  (beat_coef),
      .trellis_tu_valid (out_valid),
      .trellis_tu_first (out_first),
      .trellis_tu_last  (out_last),
      .trellis_tu_level (out_level),
      .trellis_tu_q1    (out_q1),
      .trellis_tu_busy  (out_busy)
  );

  // STATE
  int     coef               [256];
  int     expect_level       [256];
  int     expect_q1          [256];
  int     group_qp;
  int     group_depth;
  int     errors = 0;
  int     tus = 0;
  int     tus_by_kind        [  3] = '{0, 0, 0};
  int     nonzero_levels = 0;
  int     q1_levels = 0;
  int     capped_levels = 0;
  int     resets_run = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic bly_depth_e depth_code(input int bit_depth);
    return bit_depth == 12 ? DEPTH_12 : bit_depth == 10 ? DEPTH_10 : DEPTH_8;
  endfunction

  function automatic int qp_max(input int bit_depth);
    return 51 + 6 * (bit_depth - 8);
  endfunction

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  function automatic int limit16(input int value);
    return value > 32767 ? 32767 : value < -32768 ? -32768 : value;
  endfunction

  // SNAPSHOTS
  // 0 random, 1 every context at 64 so that many rate terms are equal, 2 the initial states,
  // 3 every context at 0 or 127.
  task automatic load_snapshot(input int kind, input int qp, input int bit_depth);
    int extreme;
    group_qp = qp;
    group_depth = bit_depth;
    extreme = random_range(0, 1) * 127;
    for (int index = 0; index < NUM_CONTEXTS; index++) begin
      int value;
      case (kind)
        0: value = random_range(0, 127);
        1: value = 64;
        2: value = trellis_tu_initial_state(index);
        default: value = extreme;
      endcase
      rates_states[index] = CTX_STATE_W'(value);
      if (index < MODEL_CONTEXTS) trellis_ref_state(index, value);
    end
    @(negedge clk);
    rates_start  = 1'b1;
    rates_lambda = TRELLIS_LAMBDA_W'(trellis_ref_lambda(qp, bit_depth));
    rates_depth  = depth_code(bit_depth);
    @(negedge clk);
    rates_start = 1'b0;
    while (!rates_valid) @(negedge clk);
  endtask

  // COEFFICIENT SHAPES
  // 0 random range and density, 1 all zero, 2 full scale, 3 one repeated magnitude, 4 a few large
  // low-frequency values over small noise.
  task automatic fill(input int size, input int shape);
    int positions = size * size;
    int range_bits = random_range(0, 16);
    int zero_percent = random_range(0, 95);
    int repeated = random_range(1, 1 << random_range(1, 15));
    for (int raster = 0; raster < positions; raster++) begin
      int value;
      case (shape)
        0: begin
          value = 0;
          if (random_range(0, 99) >= zero_percent) begin
            value = int'($urandom % (32'd1 << range_bits));
            if ($urandom % 2 == 1) value = -value - 1;
          end
        end
        1: value = 0;
        2: begin
          int kind = random_range(0, 3);
          value = kind == 0 ? 32767 : kind == 1 ? -32768 : int'($urandom % 65536) - 32768;
        end
        3: value = (random_range(0, 1) == 1) ? repeated : -repeated;
        default: begin
          if (raster % size < 4 && raster / size < 4) value = random_range(-20000, 20000);
          else value = random_range(-30, 30);
        end
      endcase
      coef[raster] = limit16(value);
    end
  endtask

  // One TU through the model and the trellis. Kind 0 is luma 8x8, 1 luma 16x16, 2 chroma 8x8.
  task automatic run_tu(input int kind, input int shape, input int reset_after = -1);
    int size = kind == 1 ? 16 : 8;
    int luma = kind == 2 ? 0 : 1;
    int positions = size * size;
    int beats = positions / BEAT_SAMPLES;
    int groups = positions / GROUP_POSITIONS;
    int state;
    longint last_cycle;
    int seen;
    int waited;

    fill(size, shape);
    for (int raster = 0; raster < positions; raster++)
      trellis_ref_coefficient(raster, coef[raster]);
    if (trellis_ref_run(size, luma, group_qp, group_depth) != 0) begin
      $display("ERROR model rejected size %0d qp %0d depth %0d", size, group_qp, group_depth);
      errors++;
    end
    state = 0;
    for (int i = positions - 1; i >= 0; i--) begin
      int raster = trellis_ref_scan(size, i);
      int level = trellis_ref_level(raster);
      expect_level[raster] = level;
      expect_q1[raster] = (state >= 2) ? 1 : 0;
      state = int'(next_state(STATE_W'(state), 1'(level < 0 ? -level : level)));
    end

    // beats
    while (out_busy) @(negedge clk);
    for (int beat = 0; beat < beats; beat++) begin
      beat_valid = 1'b1;
      beat_first = beat == 0;
      beat_last = beat == beats - 1;
      beat_tu.log2_size_m2 = size == 16 ? 2'd2 : 2'd1;
      beat_tu.qp = QP_W'(group_qp);
      beat_tu.depth = depth_code(group_depth);
      beat_tu.table_index = luma == 0 ? TABLE_CHROMA8 : size == 16 ? TABLE_LUMA16 : TABLE_LUMA8;
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        beat_coef[lane] = COEF_W'(coef[BEAT_SAMPLES*beat+lane]);
      end
      @(negedge clk);
    end
    last_cycle = cycle;
    beat_valid = 1'b0;
    beat_first = 1'b0;
    beat_last  = 1'b0;
    beat_coef  = 'x;

    // a reset in the middle of the trellis drops the TU
    if (reset_after >= 0) begin
      repeat (reset_after) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
      for (int wait_cycle = 0; wait_cycle < 100; wait_cycle++) begin
        if (out_valid || out_busy) begin
          $display("ERROR trellis active after a reset");
          errors++;
          break;
        end
        @(negedge clk);
      end
      resets_run++;
      return;
    end

    // levels, one raster beat per cycle
    seen   = 0;
    waited = 0;
    while (seen < beats) begin
      if (out_valid) begin
        int offset = int'(cycle - last_cycle) + 1;
        if (out_first != (seen == 0) || out_last != (seen == beats - 1)) begin
          $display("ERROR beat %0d flags first %0d last %0d", seen, out_first, out_last);
          errors++;
        end
        if (offset != 12 + 2 * groups + seen) begin
          $display("ERROR size %0d beat %0d in cycle L + %0d, expected L + %0d", size, seen,
                   offset, 12 + 2 * groups + seen);
          errors++;
        end
        for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
          int raster = BEAT_SAMPLES * seen + lane;
          int level = int'($signed(out_level[lane]));
          if (level != 0) nonzero_levels++;
          if (level != 0 && out_q1[lane]) q1_levels++;
          if (level == 32767 || level == -32767) capped_levels++;
          if (level != expect_level[raster] || int'(out_q1[lane]) != expect_q1[raster]) begin
            if (errors < 20) begin
              $display(
                  "ERROR tu %0d kind %0d shape %0d qp %0d depth %0d raster %0d: level %0d q1 %0d, model %0d q1 %0d",
                  tus, kind, shape, group_qp, group_depth, raster, level, out_q1[lane],
                  expect_level[raster], expect_q1[raster]);
            end
            errors++;
          end
        end
        seen++;
      end
      waited++;
      if (waited > 400) begin
        $display("ERROR tu %0d gave %0d of %0d beats", tus, seen, beats);
        errors++;
        break;
      end
      @(negedge clk);
    end
    tus++;
    tus_by_kind[kind]++;
    repeat (random_range(0, 3)) @(negedge clk);
  endtask

  // TESTS
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rates_start = 1'b0;
    rates_states = '0;
    rates_lambda = '0;
    rates_depth = DEPTH_8;
    beat_valid = 1'b0;
    beat_first = 1'b0;
    beat_last = 1'b0;
    beat_tu = '0;
    beat_coef = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // every QP of every bit depth, each table
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      for (int qp = 0; qp <= qp_max(bit_depth); qp++) begin
        load_snapshot(qp % 4, qp, bit_depth);
        for (int kind = 0; kind < 3; kind++) begin
          run_tu(kind, 0);
          run_tu(kind, random_range(3, 4));
          if (qp % 8 == 0) run_tu(kind, 1);
        end
        if (bit_depth == 12) begin
          run_tu(1, 2);
          run_tu(0, 2);
        end
      end
    end

    // ties: equal contexts and repeated magnitudes
    for (int round = 0; round < 60; round++) begin
      automatic int bit_depth = 8 + 2 * random_range(0, 2);
      load_snapshot(1, random_range(0, qp_max(bit_depth)), bit_depth);
      for (int kind = 0; kind < 3; kind++) run_tu(kind, 3);
    end

    // full scale at the QP edges
    for (int bit_depth = 8; bit_depth <= 12; bit_depth += 2) begin
      for (int end_qp = 0; end_qp < 2; end_qp++) begin
        load_snapshot(random_range(0, 3), end_qp == 0 ? 0 : qp_max(bit_depth), bit_depth);
        for (int kind = 0; kind < 3; kind++) begin
          run_tu(kind, 2);
          run_tu(kind, 1);
        end
      end
    end

    // a reset in mid-trellis, then a TU in the first cycle after it
    load_snapshot(0, 30, 10);
    run_tu(1, 0, 20);
    run_tu(1, 0);
    run_tu(0, 0, 5);
    run_tu(2, 0);

    $display(
        "tus %0d (luma 8x8 %0d, luma 16x16 %0d, chroma 8x8 %0d), nonzero levels %0d, in Q1 %0d, capped %0d, resets %0d",
        tus, tus_by_kind[0], tus_by_kind[1], tus_by_kind[2], nonzero_levels, q1_levels,
        capped_levels, resets_run);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("PASS: levels and Q1 flags equal to the model's trellis");
    $finish;
  end

  initial begin
    #100000000;
    $fatal(1, "watchdog");
  end

endmodule
