// Decide's trellis feeds and level stores against the C model's trellis.
module bly_decide_trellis_tb;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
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

  localparam int COEF_FIRST_COUNT = 40;  // beat j leaves the transform at this count + j + gaps
  localparam int COEF_GAP_LIMIT = 8;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // DESIGN
  logic [SLOT_COUNT_W-1:0] slot_count;
  logic slot_active;
  logic dq_en;
  logic [QP_W-1:0] qp;
  bly_depth_e depth;
  bly_ctx_states_t states;
  logic coef_valid;
  logic signed [LANES-1:0][COEF_W-1:0] coef_rows;
  logic level_valid;
  logic level_first;
  logic level_last;
  logic [1:0] level_size;
  logic signed [LANES-1:0][LEVEL_W-1:0] level_rows;
  logic [LANES-1:0] level_q1;
  logic [LANES-1:0][1:0] level_group;
  logic [BEAT_INDEX_W:0] beats_written;
  logic [TRELLIS_FEEDS-1:0][4:0] tus_started;
  logic [TRELLIS_FEEDS-1:0][4:0] tus_done;
  logic rates_ready;
  logic [TRELLIS_FEEDS-1:0] feed_start;
  logic [TRELLIS_FEEDS-1:0] feed_start_ready;

  bly_decide_trellis u_trellis (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rst_warn            (1'b0),
      .slot_count          (slot_count),
      .slot_active         (slot_active),
      .dq_en               (dq_en),
      .tu_qp               (qp),
      .frame_depth         (depth),
      .ec_decide_ctx_states(states),
      .coef_trellis_valid  (coef_valid),
      .coef_trellis_rows   (coef_rows),
      .trellis_level_valid (level_valid),
      .trellis_level_first (level_first),
      .trellis_level_last  (level_last),
      .trellis_level_size  (level_size),
      .trellis_level_rows  (level_rows),
      .trellis_level_q1    (level_q1),
      .trellis_level_group (level_group),
      .coef_beats_written  (beats_written),
      .feed_tus_started    (tus_started),
      .feed_tus_done       (tus_done),
      .rates_ready         (rates_ready),
      .feed_start          (feed_start),
      .feed_start_ready    (feed_start_ready)
  );

  // CTU STIMULUS
  // Coefficients of every TU in raster order of the TU, by work order.
  int coef[NUM_BLOCKS][256];
  int expect_level[NUM_BLOCKS][256];
  int expect_state[NUM_BLOCKS][256];
  int ctu_qp;
  int ctu_depth;
  int errors;
  int beats_checked;
  int nonzero_levels;
  int q1_levels;

  function automatic int random_range(input int low, input int high);
    return low + int'($urandom % 32'(high - low + 1));
  endfunction

  function automatic int size_of(input int order);
    return 4 << block_geometry(order_block(WORK_ORDER_W'(order))).log2_size_m2;
  endfunction

  function automatic int scan_raster(input int size, input int index);
    int groups;
    int group;
    int offset;
    groups = size / 4;
    group = index / 16;
    offset = index % 16;
    return (4 * diagonal_y(groups, group) + diagonal_y(4, offset)) * size +
        4 * diagonal_x(groups, group) + diagonal_x(4, offset);
  endfunction

  // A TU is zero, small noise, a few large values or full scale, so that levels reach 0, 1, the
  // remainder range and the level cap.
  task automatic fill_tu(input int order, input int kind);
    int size;
    size = size_of(order);
    for (int index = 0; index < size * size; index++) begin
      int value;
      case (kind)
        0: value = 0;
        1: value = random_range(-40, 40);
        2: value = random_range(0, 7) == 0 ? random_range(-6000, 6000) : random_range(-3, 3);
        3: value = random_range(0, 1) == 1 ? 32767 : -32768;
        default: value = random_range(-32768, 32767);
      endcase
      coef[order][index] = value;
    end
  endtask

  task automatic build_expected(input int order);
    int size;
    int state;
    size = size_of(order);
    for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
      trellis_ref_state(context_index, int'(states[context_index]));
    end
    for (int index = 0; index < size * size; index++) begin
      trellis_ref_coefficient(index, coef[order][index]);
    end
    if (trellis_ref_run(size, 1, ctu_qp, ctu_depth) != 0) begin
      $display("ERROR model refused TU %0d", order);
      errors++;
    end
    state = 0;
    for (int index = size * size - 1; index >= 0; index--) begin
      int raster;
      int level;
      raster = scan_raster(size, index);
      level = trellis_ref_level(raster);
      expect_level[order][raster] = level;
      expect_state[order][raster] = state;
      state = int'(next_state(STATE_W'(state), 1'(level < 0 ? -level : level)));
    end
  endtask

  task automatic new_ctu(input int qp_kind);
    int maximum_qp;
    ctu_depth = 8 + 2 * random_range(0, 2);
    maximum_qp = 51 + 6 * (ctu_depth - 8);
    case (qp_kind)
      0: ctu_qp = 0;
      1: ctu_qp = maximum_qp;
      default: ctu_qp = random_range(0, maximum_qp);
    endcase
    for (int context_index = 0; context_index < NUM_CONTEXTS; context_index++) begin
      states[context_index] = random_range(0, 3) == 0 ? CTX_STATE_W'(64) :
          CTX_STATE_W'(random_range(0, 127));
    end
    for (int order = 0; order < NUM_BLOCKS; order++) begin
      fill_tu(order, random_range(0, 4));
      build_expected(order);
    end
  endtask

  // Lanes of beat j in raster order of its TU.
  function automatic int beat_raster(input int beat, input int lane);
    logic [1:0] size_code;
    int size;
    size_code = block_geometry(order_block(beat_order(beat))).log2_size_m2;
    size = 4 << size_code;
    return beat_y(size_code, beat_in_block(beat), lane) * size + beat_x(size_code, lane);
  endfunction

  // SLOT DRIVER
  // Every slot has a token. In every other slot the coefficient beats leave at the stage's own
  // counts, and in the others earlier, at counts that drift by random gaps.
  int beat_count[CTU_BEATS];

  task automatic plan_beats(input logic stage_counts);
    int at;
    at = COEF_FIRST_COUNT;
    for (int beat = 0; beat < CTU_BEATS; beat++) begin
      if (random_range(0, 3) == 0 && at < COEF_FIRST_COUNT + COEF_GAP_LIMIT + beat) at++;
      beat_count[beat] = stage_counts ? coefficient_count(beat) : at;
      at++;
    end
  endtask

  task automatic run_slot(input logic stage_counts);
    int next_beat;
    next_beat = 0;
    plan_beats(stage_counts);
    for (int count = 0; count < SLOT_CYCLES; count++) begin
      slot_count = SLOT_COUNT_W'(count);
      slot_active = 1'b1;
      coef_valid = 1'b0;
      if (next_beat < CTU_BEATS && beat_count[next_beat] == count) begin
        int order;
        order = int'(beat_order(next_beat));
        coef_valid = 1'b1;
        for (int lane = 0; lane < LANES; lane++) begin
          coef_rows[lane] = COEF_W'(coef[order][beat_raster(next_beat, lane)]);
        end
        next_beat++;
      end
      @(posedge clk);
      #1;
      check_levels(count);
    end
  endtask

  // MONITOR
  int next_level_beat;

  task automatic check_levels(input int count);
    int beat;
    int order;
    if (!level_valid) return;
    beat = next_level_beat;
    order = int'(beat_order(beat));
    if (count != LEVEL_READ_COUNT + 2 + beat) begin
      $display("ERROR level beat %0d at count %0d", beat, count + 1);
      errors++;
    end
    if (level_first != (beat_in_block(beat) == 0) ||
        level_size != block_geometry(order_block(beat_order(beat))).log2_size_m2) begin
      $display("ERROR level beat %0d flags", beat);
      errors++;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int raster;
      int state;
      raster = beat_raster(beat, lane);
      state = expect_state[order][raster];
      if (int'($signed(level_rows[lane])) != expect_level[order][raster] ||
          level_q1[lane] != (state >= 2) ||
          level_group[lane] != state_group(STATE_W'(state))) begin
        if (errors < 20) begin
          $display("ERROR qp %0d depth %0d TU %0d raster %0d: level %0d q1 %0d, model %0d state %0d",
                   ctu_qp, ctu_depth, order, raster, $signed(level_rows[lane]), level_q1[lane],
                   expect_level[order][raster], state);
        end
        errors++;
      end
      if (level_rows[lane] != '0) nonzero_levels++;
      if (level_q1[lane] && level_rows[lane] != '0) q1_levels++;
    end
    beats_checked++;
    next_level_beat++;
  endtask

  // TESTS
  int ctus;
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ctus=%d", ctus)) ctus = 12;
    void'($urandom(seed));
    errors = 0;
    beats_checked = 0;
    nonzero_levels = 0;
    q1_levels = 0;
    rst_n = 1'b0;
    slot_active = 1'b0;
    slot_count = '0;
    dq_en = 1'b1;
    coef_valid = 1'b0;
    coef_rows = '0;
    qp = '0;
    depth = DEPTH_8;
    states = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    // QP 0 and the top QP of a random bit depth come first, then random QPs. The last slot
    // runs with dq_en low, and no level may leave.
    for (int ctu = 0; ctu < ctus + 1; ctu++) begin
      new_ctu(ctu < 2 ? ctu : 2);
      qp = QP_W'(ctu_qp);
      depth = ctu_depth == 12 ? DEPTH_12 : ctu_depth == 10 ? DEPTH_10 : DEPTH_8;
      dq_en = ctu < ctus;
      next_level_beat = 0;
      run_slot(1'(ctu % 2));
      if (dq_en && next_level_beat != CTU_BEATS) begin
        $display("ERROR CTU %0d returned %0d level beats", ctu, next_level_beat);
        errors++;
      end
      if (!dq_en && next_level_beat != 0) begin
        $display("ERROR levels left with dq_en low");
        errors++;
      end
    end

    $display("%0d beats checked, %0d nonzero levels, %0d of them in Q1", beats_checked,
             nonzero_levels, q1_levels);
    if (errors == 0 && beats_checked == ctus * CTU_BEATS && q1_levels > 0) begin
      $display("BLY_TB PASS %0d CTUs", ctus);
    end else begin
      $display("BLY_TB FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
