// Trellis of the 4x4 loop, evaluated as a min-plus tree over the 16 positions of one TU.
module bly_recon_trellis4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic loop_trellis_issue,
    input logic [QP_W-1:0] loop_trellis_qp,
    input bly_depth_e loop_trellis_depth,
    input bly_trellis_rates_t loop_trellis_rates,  // 4x4 luma table, stable through the block

    input logic                                         loop_trellis_valid,  // cycle 6
    input logic signed [BLOCK4_SAMPLES-1:0][COEF_W-1:0] loop_trellis_coef,   // raster order

    output logic                                          trellis_loop_valid,  // cycle 15
    output logic signed [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] trellis_loop_level,
    output logic signed [BLOCK4_SAMPLES-1:0][ COEF_W-1:0] trellis_loop_coef
);

  localparam int POSITIONS = BLOCK4_SAMPLES;
  localparam int PAIRS = POSITIONS / 2;
  localparam int QUADS = POSITIONS / 4;
  localparam int GROUPS = STATE_GROUPS;
  localparam int DEPTHS = 3;
  localparam int Q_ENTRIES = 77;  // q = QP' + 1 up to 76
  localparam int SCALE_SHIFT_W = 5;
  localparam int SMALL_SHIFT_W = 3;
  localparam int SCALED_W = MAGNITUDE_W + 15;
  localparam int STEPS4_W = 16;  // whole steps stay below 52429 at 4x4
  localparam int STEPS4_LIMIT = 52429;
  localparam int MULTIPLE_W = STEPS4_W + 1;
  localparam int SHIFTED_W = MULTIPLE_W + 6;  // multiple shifted left by up to 6
  localparam int ANCHOR_W = MAGNITUDE_W + 7;  // |C| shifted left by up to 6, plus rounding
  localparam int ERROR_SUM_W = SHIFTED_W + 8 + 1;
  localparam int ERROR_W = MAGNITUDE_W + 2;
  localparam int SQUARE_W = 2 * MAGNITUDE_W + 1;
  localparam int RATE_W = RATE_TERM_W + 1;
  localparam int PATH_W = BRANCH_W + 4;
  localparam int VALUE_MAX = 32767;

  typedef logic [1:0] state_t;
  typedef logic [PATH_W-1:0] path_cost_t;

  // LANES IN CODING ORDER
  // Step n of the search codes scan index 15 - n of the up-right diagonal scan.
  typedef int step_lanes_t[POSITIONS];

  function automatic step_lanes_t coding_order();
    step_lanes_t lanes;
    int index;
    index = 0;
    for (int diagonal = 0; diagonal < 2 * BLOCK4_SIZE - 1; diagonal++) begin
      for (int x = 0; x < BLOCK4_SIZE; x++) begin
        if (diagonal - x >= 0 && diagonal - x < BLOCK4_SIZE) begin
          lanes[POSITIONS-1-index] = (diagonal - x) * BLOCK4_SIZE + x;
          index++;
        end
      end
    end
    return lanes;
  endfunction

  localparam step_lanes_t STEP_LANE = coding_order();

  function automatic int lane_class(input int lane);
    int diagonal;
    diagonal = lane / BLOCK4_SIZE + lane % BLOCK4_SIZE;
    return diagonal < 2 ? 0 : diagonal < 5 ? 1 : 2;
  endfunction

  // CLIP TABLE
  // Smallest multiple w whose dequantized magnitude reaches 32768, per bit depth and q.
  typedef logic [DEPTHS-1:0][Q_ENTRIES-1:0][MULTIPLE_W-1:0] clip_table_t;

  function automatic clip_table_t clip_multiples();
    clip_table_t table_value;
    for (int depth = 0; depth < DEPTHS; depth++) begin
      for (int q = 0; q < Q_ENTRIES; q++) begin
        longint shift_t;
        longint limit;
        longint step;
        longint first;
        shift_t = 2 * depth + 1;
        limit = (longint'(1) << (shift_t + 16)) - (longint'(1) << shift_t);
        step = longint'(DEQUANT_SCALE[q%6]) << (q / 6);
        first = (limit + step - 1) / step;
        if (first >= (longint'(1) << MULTIPLE_W)) first = (longint'(1) << MULTIPLE_W) - 1;
        table_value[depth][q] = MULTIPLE_W'(first);
      end
    end
    return table_value;
  endfunction

  localparam clip_table_t CLIP_MULTIPLE = clip_multiples();

  // BLOCK CONSTANTS
  // q = QP' + 1. Whole steps are the scaled magnitude shifted right by 26 + q / 6 - bd. The
  // dequantizer net shift r = bd - 6 - q / 6 is applied to |C| when positive and to the multiple
  // when not, so that the error needs only a multiply by the level scale.
  logic [             14:0] quant_scale;
  logic [              6:0] level_scale;
  logic [SCALE_SHIFT_W-1:0] steps_shift;
  logic [SMALL_SHIFT_W-1:0] right_shift;
  logic [SMALL_SHIFT_W-1:0] left_shift;
  logic [              5:0] rounding;  // 2^(r - 1) - 1
  logic [   MULTIPLE_W-1:0] clip_multiple;

  always_ff @(posedge clk) begin
    if (loop_trellis_issue) begin
      logic [QP_W-1:0] q;
      logic [3:0] exponent;
      logic signed [5:0] net;
      q = loop_trellis_qp + 1'b1;
      exponent = qp_div6(q);
      net = 6'(depth_bits(loop_trellis_depth)) - 6'sd6 - 6'(exponent);
      quant_scale <= QUANT_SCALE[qp_mod6(q)];
      level_scale <= DEQUANT_SCALE[qp_mod6(q)];
      steps_shift <= SCALE_SHIFT_W'(5'd26 + 5'(exponent) - 5'(depth_bits(loop_trellis_depth)));
      right_shift <= (net > 0) ? SMALL_SHIFT_W'(net) : '0;
      left_shift <= (net > 0) ? '0 : SMALL_SHIFT_W'(-net);
      rounding <= (net > 0) ? 6'((32'd1 << (net - 1)) - 32'd1) : '0;
      clip_multiple <= CLIP_MULTIPLE[loop_trellis_depth][q];
    end
  end

  // VALID CHAIN
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic valid_s10;
  logic valid_s11;
  logic valid_s12;
  logic valid_s13;
  logic valid_s14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s7           <= 1'b0;
      valid_s8           <= 1'b0;
      valid_s9           <= 1'b0;
      valid_s10          <= 1'b0;
      valid_s11          <= 1'b0;
      valid_s12          <= 1'b0;
      valid_s13          <= 1'b0;
      valid_s14          <= 1'b0;
      trellis_loop_valid <= 1'b0;
    end else begin
      valid_s7           <= loop_trellis_valid;
      valid_s8           <= valid_s7;
      valid_s9           <= valid_s8;
      valid_s10          <= valid_s9;
      valid_s11          <= valid_s10;
      valid_s12          <= valid_s11;
      valid_s13          <= valid_s12;
      valid_s14          <= valid_s13;
      trellis_loop_valid <= valid_s14;
    end
  end

  // SCALED MAGNITUDE
  // A negative coefficient is multiplied as its one's complement with the scale added once more,
  // so the magnitude never sits in front of the multiply.
  logic [POSITIONS-1:0][MAGNITUDE_W-1:0] magnitude_s7;
  logic [POSITIONS-1:0]                  negative_s7;
  logic [POSITIONS-1:0][   SCALED_W-1:0] scaled_s7;

  always_ff @(posedge clk) begin
    if (loop_trellis_valid) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        logic negative;
        logic [MAGNITUDE_W-1:0] complement;
        negative   = loop_trellis_coef[lane][COEF_W-1];
        complement = MAGNITUDE_W'(loop_trellis_coef[lane]) ^ {MAGNITUDE_W{negative}};
        magnitude_s7[lane] <= negative ? MAGNITUDE_W'(-loop_trellis_coef[lane])
                                       : MAGNITUDE_W'(loop_trellis_coef[lane]);
        negative_s7[lane] <= negative;
        scaled_s7[lane] <= SCALED_W'(complement) * SCALED_W'(quant_scale) +
            (negative ? SCALED_W'(quant_scale) : '0);
      end
    end
  end

  // WHOLE STEPS AND CANDIDATES
  // Each quantizer has one even and one odd nonzero candidate among k and k + 1. Index 0 is Q0
  // (state group 0), index 1 is Q1 (state groups 1 and 2).
  typedef struct packed {
    logic [TRELLIS_LEVEL_W-1:0] level;
    logic [MULTIPLE_W-1:0]      multiple;
  } candidate_t;

  logic       [POSITIONS-1:0][MAGNITUDE_W-1:0]      magnitude_s8;
  logic       [POSITIONS-1:0]                       negative_s8;
  logic       [POSITIONS-1:0][   ANCHOR_W-1:0]      anchor_s8;  // (|C| << r) + 2^(r - 1) - 1
  logic       [POSITIONS-1:0][   SQUARE_W-1:0]      zero_square_s8;
  candidate_t [POSITIONS-1:0][            1:0][1:0] candidate_s8;  // [lane][quantizer][parity]
  logic       [POSITIONS-1:0][            1:0][1:0] clipped_s8;
  logic       [POSITIONS-1:0][            1:0]      even_valid_s8;
  logic       [POSITIONS-1:0]                       steps_high_s8;

  always_ff @(posedge clk) begin
    if (valid_s7) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        logic [SCALED_W-1:0] steps;
        logic [STEPS4_W-1:0] half_q0;
        logic [STEPS4_W-1:0] half_q1;
        steps   = scaled_s7[lane] >> steps_shift;
        half_q0 = STEPS4_W'(steps >> 1);
        half_q1 = STEPS4_W'((steps + 1'b1) >> 1);
        steps_high_s8[lane] <= (steps >= SCALED_W'(STEPS4_LIMIT));
        for (int quantizer = 0; quantizer < 2; quantizer++) begin
          logic [STEPS4_W-1:0] base;
          base = (quantizer == 0) ? half_q0 : half_q1;
          for (int parity = 0; parity < 2; parity++) begin
            logic [STEPS4_W:0] level;
            logic [MULTIPLE_W-1:0] multiple;
            level = (base[0] == 1'(parity)) ? {1'b0, base} : {1'b0, base} + 1'b1;
            multiple = (quantizer == 0) ? MULTIPLE_W'(level) << 1
                                        : (MULTIPLE_W'(level) << 1) - MULTIPLE_W'(1);
            candidate_s8[lane][quantizer][parity] <= '{
                level: TRELLIS_LEVEL_W'(level),
                multiple: multiple
            };
            clipped_s8[lane][quantizer][parity] <= (multiple >= clip_multiple);
          end
          even_valid_s8[lane][quantizer] <= (base != '0);
        end
        magnitude_s8[lane] <= magnitude_s7[lane];
        negative_s8[lane] <= negative_s7[lane];
        anchor_s8[lane] <= (ANCHOR_W'(magnitude_s7[lane]) << right_shift) + ANCHOR_W'(rounding);
        zero_square_s8[lane] <= SQUARE_W'(magnitude_s7[lane]) * SQUARE_W'(magnitude_s7[lane]);
      end
    end
  end

  // ERRORS AND RATE TERMS
  // error = (anchor - (w << l) x L) >> r equals |C| - t(w) exactly. A clipped multiple has
  // t = 32767. The raw error is kept for the dequantized value.
  logic [POSITIONS-1:0][1:0][1:0][ERROR_W-1:0] error_s9;
  logic signed [POSITIONS-1:0][1:0][1:0][ERROR_W-1:0] raw_error_s9;
  logic [POSITIONS-1:0][1:0][1:0] round_tie_s9;  // low r bits of the sum all set
  logic [POSITIONS-1:0][1:0][1:0] clipped_s9;
  candidate_t [POSITIONS-1:0][1:0][1:0] candidate_s9;
  logic [POSITIONS-1:0][1:0] even_valid_s9;
  logic [POSITIONS-1:0][GROUPS-1:0][1:0][RATE_W-1:0] rate_s9;
  logic [POSITIONS-1:0][GROUPS-1:0][BRANCH_W-1:0] zero_cost_s9;
  logic [POSITIONS-1:0][MAGNITUDE_W-1:0] magnitude_s9;
  logic [POSITIONS-1:0] negative_s9;
  logic steps_high_s9;

  always_ff @(posedge clk) begin
    if (valid_s8) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        for (int quantizer = 0; quantizer < 2; quantizer++) begin
          for (int parity = 0; parity < 2; parity++) begin
            logic signed [ERROR_SUM_W-1:0] sum;
            logic signed [ERROR_W-1:0] shifted;
            logic signed [ERROR_W-1:0] clip_error;
            sum = $signed(ERROR_SUM_W'(anchor_s8[lane])) - $signed(ERROR_SUM_W'(ERROR_SUM_W'(candidate_s8[lane][quantizer][parity].multiple)
                                     << left_shift) * ERROR_SUM_W'(level_scale));
            shifted = ERROR_W'(sum >>> right_shift);
            clip_error = $signed(ERROR_W'(magnitude_s8[lane])) - ERROR_W'(VALUE_MAX);
            raw_error_s9[lane][quantizer][parity] <= shifted;
            error_s9[lane][quantizer][parity] <= clipped_s8[lane][quantizer][parity] ?
                clip_error : shifted;
            round_tie_s9[lane][quantizer][parity] <= (right_shift != '0) &&
                ((6'(sum) | (6'h3f << right_shift)) == 6'h3f);
          end
        end
        for (int group = 0; group < GROUPS; group++) begin
          int quantizer;
          quantizer = (group == 0) ? 0 : 1;
          for (int parity = 0; parity < 2; parity++) begin
            logic [ TRELLIS_LEVEL_W-1:0] level;
            logic [REMAINDER_BINS_W-1:0] remainder;
            level = candidate_s8[lane][quantizer][parity].level;
            remainder = level_remainder_bins(level);
            rate_s9[lane][group][parity] <= RATE_W'(loop_trellis_rates.term[lane_class(
                lane
            )][group][level_kind(
                level
            )]) + RATE_W'(remainder) * RATE_W'(loop_trellis_rates.remainder_unit);
          end
          zero_cost_s9[lane][group] <= BRANCH_W'(zero_square_s8[lane]) +
              BRANCH_W'(loop_trellis_rates.term[lane_class(
              lane
          )][group][0]);
        end
      end
      clipped_s9    <= clipped_s8;
      candidate_s9  <= candidate_s8;
      even_valid_s9 <= even_valid_s8;
      magnitude_s9  <= magnitude_s8;
      negative_s9   <= negative_s8;
      steps_high_s9 <= |steps_high_s8;
    end
  end

  // BRANCH COSTS
  // The even candidate's test against level 0 is a second sum on the same square, so the pick of
  // the next cycle is only a select.
  logic        [POSITIONS-1:0][GROUPS-1:0][         1:0][BRANCH_W-1:0] cost_s10;
  logic        [POSITIONS-1:0][GROUPS-1:0]                             even_wins_s10;
  logic        [POSITIONS-1:0][GROUPS-1:0][BRANCH_W-1:0]               zero_cost_s10;
  logic signed [POSITIONS-1:0][       1:0][         1:0][ LEVEL_W-1:0] level_s10;
  logic signed [POSITIONS-1:0][       1:0][         1:0][  COEF_W-1:0] value_s10;

  always_ff @(posedge clk) begin
    if (valid_s9) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        for (int group = 0; group < GROUPS; group++) begin
          int quantizer;
          quantizer = (group == 0) ? 0 : 1;
          for (int parity = 0; parity < 2; parity++) begin
            logic signed [ERROR_W-1:0] error;
            logic [SQUARE_W-1:0] square;
            error  = $signed(error_s9[lane][quantizer][parity]);
            square = SQUARE_W'(error * error);
            cost_s10[lane][group][parity] <= BRANCH_W'(square) +
                BRANCH_W'(rate_s9[lane][group][parity]);
            if (parity == 0) begin
              logic signed [BRANCH_W+1:0] margin;
              margin = $signed((BRANCH_W + 2)'(square)) +
                  $signed((BRANCH_W + 2)'(rate_s9[lane][group][parity])) -
                  $signed((BRANCH_W + 2)'(zero_cost_s9[lane][group]));
              even_wins_s10[lane][group] <= even_valid_s9[lane][quantizer] && margin[BRANCH_W+1];
            end
          end
        end
        for (int quantizer = 0; quantizer < 2; quantizer++) begin
          for (int parity = 0; parity < 2; parity++) begin
            logic signed [ERROR_W:0] magnitude;
            logic [ERROR_W:0] value;
            logic [TRELLIS_LEVEL_W-1:0] level;
            magnitude = $signed({1'b0, ERROR_W'(magnitude_s9[lane])}) - $signed({raw_error_s9[lane][quantizer][parity][ERROR_W-1],
                         raw_error_s9[lane][quantizer][parity]});
            level = candidate_s9[lane][quantizer][parity].level;
            if (negative_s9[lane]) begin
              value = magnitude - (ERROR_W + 1)'(round_tie_s9[lane][quantizer][parity]);
              if (value > (ERROR_W + 1)'(VALUE_MAX + 1)) value = (ERROR_W + 1)'(VALUE_MAX + 1);
              value_s10[lane][quantizer][parity] <= -COEF_W'(value);
              level_s10[lane][quantizer][parity] <= -LEVEL_W'(level);
            end else begin
              value = magnitude;
              if (clipped_s9[lane][quantizer][parity] || value > (ERROR_W + 1)'(VALUE_MAX))
                value = (ERROR_W + 1)'(VALUE_MAX);
              value_s10[lane][quantizer][parity] <= COEF_W'(value);
              level_s10[lane][quantizer][parity] <= LEVEL_W'(level);
            end
          end
        end
      end
      zero_cost_s10 <= zero_cost_s9;
    end
  end

  // PICKS AND PAIRS
  // A pick is the cheaper candidate of one state group and parity at one position. Within a pair
  // the middle state is fixed by the start and end states.
  logic [PAIRS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][BRANCH_W:0] pair_cost_s11;

  function automatic logic [BRANCH_W-1:0] pick_cost(input int lane, input int group,
                                                    input int parity);
    if (parity == 0 && !even_wins_s10[lane][group]) return zero_cost_s10[lane][group];
    return cost_s10[lane][group][parity];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int from = 0; from < TRELLIS_STATES; from ++) begin
          for (int to = 0; to < TRELLIS_STATES; to++) begin
            state_t middle;
            int first_lane;
            int second_lane;
            middle = middle_state(state_t'(from), state_t'(to));
            first_lane = STEP_LANE[2*pair];
            second_lane = STEP_LANE[2*pair+1];
            pair_cost_s11[pair][from][to] <= (BRANCH_W + 1)'(pick_cost(
                first_lane,
                int'(state_group(
                    state_t'(from)
                )),
                int'(step_parity(
                    state_t'(from), middle))
            )) + (BRANCH_W + 1)'(pick_cost(
                second_lane, int'(state_group(middle)), int'(step_parity(middle, state_t'(to)))
            ));
          end
        end
      end
    end
  end

  // PICKED LEVELS AND VALUES
  // One block is in flight, so the picks are held here until the path is known.
  logic signed [POSITIONS-1:0][GROUPS-1:0][1:0][LEVEL_W-1:0] pick_level;
  logic signed [POSITIONS-1:0][GROUPS-1:0][1:0][ COEF_W-1:0] pick_value;

  always_ff @(posedge clk) begin
    if (valid_s10) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        for (int group = 0; group < GROUPS; group++) begin
          int quantizer;
          quantizer = (group == 0) ? 0 : 1;
          for (int parity = 0; parity < 2; parity++) begin
            if (parity == 0 && !even_wins_s10[lane][group]) begin
              pick_level[lane][group][parity] <= '0;
              pick_value[lane][group][parity] <= '0;
            end else begin
              pick_level[lane][group][parity] <= level_s10[lane][quantizer][parity];
              pick_value[lane][group][parity] <= value_s10[lane][quantizer][parity];
            end
          end
        end
      end
    end
  end

  // MINIMUM OF FOUR
  // Candidates compare on cost, then on the tie key, then on their index. The key is appended
  // below the cost so that one subtraction decides each compare.
  localparam int KEY_W = 6;

  function automatic logic [1:0] lowest(input path_cost_t [3:0] cost,
                                        input logic [3:0][KEY_W-1:0] key);
    logic [3:0][PATH_W+KEY_W+1:0] rank;
    logic [1:0] best;
    for (int index = 0; index < 4; index++) rank[index] = {cost[index], key[index], 2'(index)};
    best = '0;
    for (int index = 1; index < 4; index++) begin
      logic beaten;
      beaten = 1'b1;
      for (int other = 0; other < 4; other++) begin
        if (other != index && rank[other] < rank[index]) beaten = 1'b0;
      end
      if (beaten) best = 2'(index);
    end
    return best;
  endfunction

  // QUADS
  // A quad keeps the state between its pairs, which is its tie key at later nodes.
  path_cost_t [QUADS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] quad_cost_s12;
  state_t     [QUADS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] quad_middle_s12;

  always_ff @(posedge clk) begin
    if (valid_s11) begin
      for (int quad = 0; quad < QUADS; quad++) begin
        for (int from = 0; from < TRELLIS_STATES; from ++) begin
          for (int to = 0; to < TRELLIS_STATES; to++) begin
            path_cost_t [3:0] cost;
            logic [3:0][KEY_W-1:0] key;
            logic [1:0] best;
            for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
              cost[middle] = PATH_W'(pair_cost_s11[2*quad][from][middle]) +
                  PATH_W'(pair_cost_s11[2*quad+1][middle][to]);
              key[middle] = '0;
            end
            best = lowest(cost, key);
            quad_cost_s12[quad][from][to]   <= cost[best];
            quad_middle_s12[quad][from][to] <= state_t'(best);
          end
        end
      end
    end
  end

  // OCTS
  // The first oct starts in state 0. The second keeps its path states {quad 3 middle, middle,
  // quad 2 middle} as its tie key.
  path_cost_t [TRELLIS_STATES-1:0] front_cost_s13;
  state_t [TRELLIS_STATES-1:0][2:0] front_path_s13;  // states before steps 2, 4, 6
  path_cost_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] back_cost_s13;
  state_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][2:0] back_path_s13;  // before steps 10, 12, 14

  always_ff @(posedge clk) begin
    if (valid_s12) begin
      for (int to = 0; to < TRELLIS_STATES; to++) begin
        path_cost_t [3:0] cost;
        logic [3:0][KEY_W-1:0] key;
        logic [1:0] best;
        for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
          cost[middle] = quad_cost_s12[0][0][middle] + quad_cost_s12[1][middle][to];
          key[middle]  = KEY_W'(quad_middle_s12[1][middle][to]);
        end
        best = lowest(cost, key);
        front_cost_s13[to] <= cost[best];
        front_path_s13[to] <= {
          quad_middle_s12[1][best][to], state_t'(best), quad_middle_s12[0][0][best]
        };
      end
      for (int from = 0; from < TRELLIS_STATES; from ++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          path_cost_t [3:0] cost;
          logic [3:0][KEY_W-1:0] key;
          logic [1:0] best;
          for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
            cost[middle] = quad_cost_s12[2][from][middle] + quad_cost_s12[3][middle][to];
            key[middle]  = KEY_W'(quad_middle_s12[3][middle][to]);
          end
          best = lowest(cost, key);
          back_cost_s13[from][to] <= cost[best];
          back_path_s13[from][to] <= {
            quad_middle_s12[3][best][to], state_t'(best), quad_middle_s12[2][from][best]
          };
        end
      end
    end
  end

  // END STATES
  path_cost_t [TRELLIS_STATES-1:0]      end_cost_s14;
  state_t     [TRELLIS_STATES-1:0][7:0] end_path_s14;  // states before steps 0, 2, ..., 14

  always_ff @(posedge clk) begin
    if (valid_s13) begin
      for (int to = 0; to < TRELLIS_STATES; to++) begin
        path_cost_t [3:0] cost;
        logic [3:0][KEY_W-1:0] key;
        logic [1:0] best;
        for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
          cost[middle] = front_cost_s13[middle] + back_cost_s13[middle][to];
          key[middle]  = back_path_s13[middle][to];
        end
        best = lowest(cost, key);
        end_cost_s14[to] <= cost[best];
        end_path_s14[to] <= {
          back_path_s13[best][to], state_t'(best), front_path_s13[best], state_t'(0)
        };
      end
    end
  end

  // PATH
  // The levels of each end state's path are selected while its cost is compared, and the cheaper
  // end state, ties to the lower, picks one of the four.
  logic signed [TRELLIS_STATES-1:0][POSITIONS-1:0][LEVEL_W-1:0] path_level;
  logic signed [TRELLIS_STATES-1:0][POSITIONS-1:0][ COEF_W-1:0] path_value;

  always_comb begin
    for (int to = 0; to < TRELLIS_STATES; to++) begin
      for (int step = 0; step < POSITIONS; step += 2) begin
        state_t from;
        state_t after;
        state_t middle;
        int first_lane;
        int second_lane;
        int first_parity;
        int second_parity;
        from = end_path_s14[to][step/2];
        after = (step == POSITIONS - 2) ? state_t'(to) : end_path_s14[to][step/2+1];
        middle = middle_state(from, after);
        first_lane = STEP_LANE[step];
        second_lane = STEP_LANE[step+1];
        first_parity = int'(step_parity(from, middle));
        second_parity = int'(step_parity(middle, after));
        path_level[to][first_lane] = pick_level[first_lane][state_group(from)][first_parity];
        path_value[to][first_lane] = pick_value[first_lane][state_group(from)][first_parity];
        path_level[to][second_lane] = pick_level[second_lane][state_group(middle)][second_parity];
        path_value[to][second_lane] = pick_value[second_lane][state_group(middle)][second_parity];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s14) begin
      path_cost_t [3:0] cost;
      logic [3:0][KEY_W-1:0] key;
      logic [1:0] best;
      for (int to = 0; to < TRELLIS_STATES; to++) begin
        cost[to] = end_cost_s14[to];
        key[to]  = '0;
      end
      best = lowest(cost, key);
      trellis_loop_level <= path_level[best];
      trellis_loop_coef  <= path_value[best];
    end
  end

endmodule
