// Branch costs and min-plus matrix of one coefficient group for the TU trellis.
module bly_recon_trellis_group
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bly_recon_trellis_scale_t tu_group_scale,  // stable from the TU's first beat
    input bly_trellis_rates_t       tu_group_rates,

    input logic tu_group_valid,
    input logic tu_group_first,  // first group coded
    input logic tu_group_last,
    input logic [GROUP_INDEX_W-1:0] tu_group_index,  // scan order
    input logic [1:0] tu_group_place,  // origin, beside it, other
    input logic signed [GROUP_POSITIONS-1:0][COEF_W-1:0] tu_group_coef,  // raster in group

    output logic                                  group_tu_pick_valid,
    output logic            [  GROUP_INDEX_W-1:0] group_tu_pick_index,
    output bly_recon_pick_t [GROUP_POSITIONS-1:0] group_tu_pick,

    output logic group_tu_matrix_valid,
    output logic group_tu_matrix_first,
    output logic group_tu_matrix_last,
    output bly_recon_group_entry_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0]        group_tu_matrix  // [from][to]
);

  localparam int POSITIONS = GROUP_POSITIONS;
  localparam int PAIRS = POSITIONS / 2;
  localparam int QUADS = POSITIONS / 4;
  localparam int OCTS = POSITIONS / 8;
  localparam int GROUPS = STATE_GROUPS;
  localparam int SCALED_W = MAGNITUDE_W + 15;
  localparam int CANDIDATE_W = TU_STEPS_W;  // base + 1 reaches 32769 before the cap
  localparam int MULTIPLE_W = TU_STEPS_W;
  localparam int SHIFTED_W = MULTIPLE_W + 6;  // multiple shifted left by up to 6
  localparam int ANCHOR_W = MAGNITUDE_W + 9;  // |C| shifted left by up to 8, plus rounding
  localparam int ERROR_SUM_W = SHIFTED_W + 8 + 2;
  localparam int ERROR_W = MAGNITUDE_W + 2;
  localparam int SQUARE_W = 2 * MAGNITUDE_W + 3;  // square shifted by K
  localparam int RATE_W = RATE_TERM_W + 1;
  localparam int PAIR_W = BRANCH_W + 1;
  localparam int QUAD_W = BRANCH_W + 2;
  localparam int OCT_W = BRANCH_W + 3;
  localparam int KEY_W = 2 * 3;
  localparam int LEVEL_CAP = 32767;
  localparam int VALUE_MAX = 32767;

  typedef logic [STATE_W-1:0] state_t;

  // LANES IN CODING ORDER
  // Step n of a group codes its scan index 15 - n.
  typedef int step_lanes_t[POSITIONS];

  function automatic step_lanes_t coding_order();
    step_lanes_t lanes;
    int index;
    index = 0;
    for (int diagonal = 0; diagonal < 7; diagonal++) begin
      for (int x = 0; x < 4; x++) begin
        if (diagonal - x >= 0 && diagonal - x < 4) begin
          lanes[POSITIONS-1-index] = (diagonal - x) * 4 + x;
          index++;
        end
      end
    end
    return lanes;
  endfunction

  localparam step_lanes_t STEP_LANE = coding_order();

  // Position class of a lane. Only the group at the origin holds classes 0, and only the two
  // groups beside it hold a luma position of class 1 (lane 0, on diagonal 4).
  function automatic logic [1:0] lane_class(input logic chroma, input logic [1:0] place,
                                            input int lane);
    int diagonal;
    diagonal = lane / 4 + lane % 4;
    if (place == 2'd0 && diagonal < 2) return 2'd0;
    if (chroma) return 2'd1;
    if (place == 2'd0) return diagonal < 5 ? 2'd1 : 2'd2;
    if (place == 2'd1 && lane == 0) return 2'd1;
    return 2'd2;
  endfunction

  // VALID CHAIN
  logic [8:1] valid_pipe;
  logic [8:1] first_pipe;
  logic [8:1] last_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[7:1], tu_group_valid};
    end
  end

  always_ff @(posedge clk) begin
    first_pipe <= {first_pipe[7:1], tu_group_first};
    last_pipe  <= {last_pipe[7:1], tu_group_last};
  end

  // SCALED MAGNITUDE
  // A negative coefficient is multiplied as its one's complement with the scale added once more,
  // so the magnitude never sits in front of the multiply.
  logic [    POSITIONS-1:0][MAGNITUDE_W-1:0] magnitude_s1;
  logic [    POSITIONS-1:0]                  negative_s1;
  logic [    POSITIONS-1:0][   SCALED_W-1:0] scaled_s1;
  logic [    POSITIONS-1:0][            1:0] class_s1;
  logic [GROUP_INDEX_W-1:0]                  index_s1;

  always_ff @(posedge clk) begin
    if (tu_group_valid) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        logic negative;
        logic [MAGNITUDE_W-1:0] complement;
        negative   = tu_group_coef[lane][COEF_W-1];
        complement = MAGNITUDE_W'(tu_group_coef[lane]) ^ {MAGNITUDE_W{negative}};
        magnitude_s1[lane] <= negative ? MAGNITUDE_W'(-tu_group_coef[lane])
                                       : MAGNITUDE_W'(tu_group_coef[lane]);
        negative_s1[lane] <= negative;
        scaled_s1[lane] <= SCALED_W'(complement) * SCALED_W'(tu_group_scale.quant_scale) +
            (negative ? SCALED_W'(tu_group_scale.quant_scale) : '0);
        class_s1[lane] <= lane_class(tu_group_scale.chroma, tu_group_place, lane);
      end
      index_s1 <= tu_group_index;
    end
  end

  // WHOLE STEPS AND CANDIDATES
  // Each quantizer has one even and one odd nonzero candidate among k and k + 1. Index 0 is Q0
  // (state group 0), index 1 is Q1 (state groups 1 and 2). The level cap turns an odd candidate
  // of 32769 into 32767 and drops an even one of 32768, which is what the duplicate rule of the
  // Encoder algorithm leaves.
  typedef struct packed {
    logic [TRELLIS_LEVEL_W-1:0] level;
    logic [MULTIPLE_W-1:0]      multiple;
  } candidate_t;

  logic       [    POSITIONS-1:0][MAGNITUDE_W-1:0]      magnitude_s2;
  logic       [    POSITIONS-1:0]                       negative_s2;
  logic       [    POSITIONS-1:0][   ANCHOR_W-1:0]      anchor_s2;  // (|C| << r) + 2^(r - 1) - 1
  logic       [    POSITIONS-1:0][   SQUARE_W-1:0]      zero_square_s2;
  candidate_t [    POSITIONS-1:0][            1:0][1:0] candidate_s2;  // [lane][quantizer][parity]
  logic       [    POSITIONS-1:0][            1:0][1:0] clipped_s2;
  logic       [    POSITIONS-1:0][            1:0]      even_valid_s2;
  logic       [    POSITIONS-1:0][ TU_STEPS_W-1:0]      steps_s2;
  logic       [    POSITIONS-1:0][            1:0]      class_s2;
  logic       [GROUP_INDEX_W-1:0]                       index_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        logic [SCALED_W-1:0] shifted;
        logic [TU_STEPS_W-1:0] steps;
        logic [TU_STEPS_W-1:0] half_q0;
        logic [TU_STEPS_W-1:0] half_q1;
        logic [2*MAGNITUDE_W-1:0] square;
        shifted = scaled_s1[lane] >> tu_group_scale.steps_shift;
        steps = (shifted > SCALED_W'(TU_STEPS_CAP)) ? TU_STEPS_W'(TU_STEPS_CAP)
                                                    : TU_STEPS_W'(shifted);
        half_q0 = steps >> 1;
        half_q1 = (steps + 1'b1) >> 1;
        steps_s2[lane] <= steps;
        for (int quantizer = 0; quantizer < 2; quantizer++) begin
          logic [TU_STEPS_W-1:0] base;
          logic even_capped;
          base = (quantizer == 0) ? half_q0 : half_q1;
          even_capped = 1'b0;
          for (int parity = 0; parity < 2; parity++) begin
            logic [CANDIDATE_W-1:0] level;
            logic [ MULTIPLE_W-1:0] multiple;
            level = (base[0] == 1'(parity)) ? base : base + 1'b1;
            if (level > CANDIDATE_W'(LEVEL_CAP)) begin
              if (parity == 0) even_capped = 1'b1;
              level = CANDIDATE_W'(LEVEL_CAP);
            end
            multiple = (quantizer == 0) ? MULTIPLE_W'(level) << 1
                                        : (MULTIPLE_W'(level) << 1) - MULTIPLE_W'(1);
            candidate_s2[lane][quantizer][parity] <= '{
                level: TRELLIS_LEVEL_W'(level),
                multiple: multiple
            };
            clipped_s2[lane][quantizer][parity] <= (multiple >= tu_group_scale.clip_multiple);
          end
          even_valid_s2[lane][quantizer] <= (base != '0) && !even_capped;
        end
        square = (2 * MAGNITUDE_W)'(magnitude_s1[lane]) * (2 * MAGNITUDE_W)'(magnitude_s1[lane]);
        magnitude_s2[lane] <= magnitude_s1[lane];
        negative_s2[lane] <= negative_s1[lane];
        anchor_s2[lane] <= (ANCHOR_W'(magnitude_s1[lane]) << tu_group_scale.right_shift) +
            ANCHOR_W'(tu_group_scale.rounding);
        zero_square_s2[lane] <= tu_group_scale.square_shift ? SQUARE_W'(square) << 2
                                                            : SQUARE_W'(square);
      end
      class_s2 <= class_s1;
      index_s2 <= index_s1;
    end
  end

  // ERRORS AND RATE TERMS
  // error = (anchor - (w << l) x L) >> r equals |C| - t(w) exactly. A clipped multiple has
  // t = 32767.
  logic [    POSITIONS-1:0][           1:0][         1:0][ERROR_W-1:0] error_s3;
  logic [    POSITIONS-1:0][           1:0]                            even_valid_s3;
  logic [    POSITIONS-1:0][    GROUPS-1:0][         1:0][ RATE_W-1:0] rate_s3;
  logic [    POSITIONS-1:0][    GROUPS-1:0][BRANCH_W-1:0]              zero_cost_s3;
  logic [    POSITIONS-1:0]                                            negative_s3;
  logic [    POSITIONS-1:0][TU_STEPS_W-1:0]                            steps_s3;
  logic [GROUP_INDEX_W-1:0]                                            index_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        for (int quantizer = 0; quantizer < 2; quantizer++) begin
          for (int parity = 0; parity < 2; parity++) begin
            logic signed [ERROR_SUM_W-1:0] sum;
            logic signed [ERROR_W-1:0] shifted;
            logic signed [ERROR_W-1:0] clip_error;
            sum = $signed(ERROR_SUM_W'(anchor_s2[lane])) - $signed((ERROR_SUM_W'(candidate_s2[lane][quantizer][parity].multiple)
                         << tu_group_scale.left_shift) * ERROR_SUM_W'(tu_group_scale.level_scale));
            shifted = ERROR_W'(sum >>> tu_group_scale.right_shift);
            clip_error = $signed(ERROR_W'(magnitude_s2[lane])) - ERROR_W'(VALUE_MAX);
            error_s3[lane][quantizer][parity] <= clipped_s2[lane][quantizer][parity] ?
                clip_error : shifted;
          end
        end
        for (int group = 0; group < GROUPS; group++) begin
          int quantizer;
          quantizer = (group == 0) ? 0 : 1;
          for (int parity = 0; parity < 2; parity++) begin
            logic [ TRELLIS_LEVEL_W-1:0] level;
            logic [REMAINDER_BINS_W-1:0] remainder;
            level = candidate_s2[lane][quantizer][parity].level;
            remainder = level_remainder_bins(level);
            rate_s3[lane][group][parity] <= RATE_W'(tu_group_rates.term[class_s2[lane]][group][level_kind(
                level
            )]) + RATE_W'(remainder) * RATE_W'(tu_group_rates.remainder_unit);
          end
          zero_cost_s3[lane][group] <= BRANCH_W'(zero_square_s2[lane]) +
              BRANCH_W'(tu_group_rates.term[class_s2[lane]][group][0]);
        end
      end
      even_valid_s3 <= even_valid_s2;
      negative_s3   <= negative_s2;
      steps_s3      <= steps_s2;
      index_s3      <= index_s2;
    end
  end

  // BRANCH COSTS
  // The even candidate's test against level 0 is a second sum on the same square, so the pick of
  // the next cycle is only a select.
  logic [POSITIONS-1:0][GROUPS-1:0][         1:0][BRANCH_W-1:0] cost_s4;
  logic [POSITIONS-1:0][GROUPS-1:0]                             even_wins_s4;
  logic [POSITIONS-1:0][GROUPS-1:0][BRANCH_W-1:0]               zero_cost_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int lane = 0; lane < POSITIONS; lane++) begin
        for (int group = 0; group < GROUPS; group++) begin
          int quantizer;
          quantizer = (group == 0) ? 0 : 1;
          for (int parity = 0; parity < 2; parity++) begin
            logic signed [ERROR_W-1:0] error;
            logic [SQUARE_W-1:0] square;
            error  = $signed(error_s3[lane][quantizer][parity]);
            square = SQUARE_W'(error * error);
            if (tu_group_scale.square_shift) square = square << 2;
            cost_s4[lane][group][parity] <= BRANCH_W'(square) +
                BRANCH_W'(rate_s3[lane][group][parity]);
            if (parity == 0) begin
              logic signed [BRANCH_W+1:0] margin;
              margin = $signed((BRANCH_W + 2)'(square)) +
                  $signed((BRANCH_W + 2)'(rate_s3[lane][group][parity])) -
                  $signed((BRANCH_W + 2)'(zero_cost_s3[lane][group]));
              even_wins_s4[lane][group] <= even_valid_s3[lane][quantizer] && margin[BRANCH_W+1];
            end
          end
        end
      end
      zero_cost_s4 <= zero_cost_s3;
    end
  end

  // PICKS
  logic [POSITIONS-1:0]                 negative_s4;
  logic [POSITIONS-1:0][TU_STEPS_W-1:0] steps_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      group_tu_pick_index <= index_s3;
      negative_s4         <= negative_s3;
      steps_s4            <= steps_s3;
    end
  end

  always_comb begin
    for (int lane = 0; lane < POSITIONS; lane++) begin
      group_tu_pick[lane] = '{
          negative: negative_s4[lane],
          even_wins: even_wins_s4[lane],
          steps: steps_s4[lane]
      };
    end
  end

  assign group_tu_pick_valid = valid_pipe[4];

  // PAIRS
  // Within a pair the middle state is fixed by the start and end states.
  logic [PAIRS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][PAIR_W-1:0] pair_cost_s5;

  function automatic logic [BRANCH_W-1:0] pick_cost(input int lane, input int group,
                                                    input int parity);
    if (parity == 0 && !even_wins_s4[lane][group]) return zero_cost_s4[lane][group];
    return cost_s4[lane][group][parity];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        for (int from = 0; from < TRELLIS_STATES; from ++) begin
          for (int to = 0; to < TRELLIS_STATES; to++) begin
            state_t middle;
            int first_lane;
            int second_lane;
            middle = middle_state(state_t'(from), state_t'(to));
            first_lane = STEP_LANE[2*pair];
            second_lane = STEP_LANE[2*pair+1];
            pair_cost_s5[pair][from][to] <= PAIR_W'(pick_cost(
                first_lane,
                int'(state_group(
                    state_t'(from)
                )),
                int'(step_parity(
                    state_t'(from), middle))
            )) + PAIR_W'(pick_cost(
                second_lane, int'(state_group(middle)), int'(step_parity(middle, state_t'(to)))
            ));
          end
        end
      end
    end
  end

  // MINIMUM OF FOUR
  // Candidates compare on cost, then on the tie key, then on their index. The key is appended
  // below the cost so that one subtraction decides each compare.
  function automatic logic [1:0] lowest(input logic [3:0][GROUP_COST_W-1:0] cost,
                                        input logic [3:0][KEY_W-1:0] key);
    logic [3:0][GROUP_COST_W+KEY_W+1:0] rank;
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
  // A quad keeps the state between its pairs, the tie key of later nodes.
  logic   [QUADS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][QUAD_W-1:0] quad_cost_s6;
  state_t [QUADS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0]             quad_middle_s6;

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      for (int quad = 0; quad < QUADS; quad++) begin
        for (int from = 0; from < TRELLIS_STATES; from ++) begin
          for (int to = 0; to < TRELLIS_STATES; to++) begin
            logic [3:0][GROUP_COST_W-1:0] cost;
            logic [3:0][KEY_W-1:0] key;
            logic [1:0] best;
            for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
              cost[middle] = GROUP_COST_W'(pair_cost_s5[2*quad][from][middle]) +
                  GROUP_COST_W'(pair_cost_s5[2*quad+1][middle][to]);
              key[middle] = '0;
            end
            best = lowest(cost, key);
            quad_cost_s6[quad][from][to]   <= QUAD_W'(cost[best]);
            quad_middle_s6[quad][from][to] <= state_t'(best);
          end
        end
      end
    end
  end

  // OCTS
  // An oct keeps its states {second quad middle, middle, first quad middle}, latest first.
  logic   [OCTS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][OCT_W-1:0] oct_cost_s7;
  state_t [OCTS-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][      2:0] oct_path_s7;

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      for (int oct = 0; oct < OCTS; oct++) begin
        for (int from = 0; from < TRELLIS_STATES; from ++) begin
          for (int to = 0; to < TRELLIS_STATES; to++) begin
            logic [3:0][GROUP_COST_W-1:0] cost;
            logic [3:0][KEY_W-1:0] key;
            logic [1:0] best;
            for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
              cost[middle] = GROUP_COST_W'(quad_cost_s6[2*oct][from][middle]) +
                  GROUP_COST_W'(quad_cost_s6[2*oct+1][middle][to]);
              key[middle] = KEY_W'(quad_middle_s6[2*oct+1][middle][to]);
            end
            best = lowest(cost, key);
            oct_cost_s7[oct][from][to] <= OCT_W'(cost[best]);
            oct_path_s7[oct][from][to] <= {
              quad_middle_s6[2*oct+1][best][to], state_t'(best), quad_middle_s6[2*oct][from][best]
            };
          end
        end
      end
    end
  end

  // GROUP MATRIX
  always_ff @(posedge clk) begin
    if (valid_pipe[7]) begin
      for (int from = 0; from < TRELLIS_STATES; from ++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          logic [3:0][GROUP_COST_W-1:0] cost;
          logic [3:0][KEY_W-1:0] key;
          logic [1:0] best;
          for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
            cost[middle] = GROUP_COST_W'(oct_cost_s7[0][from][middle]) +
                GROUP_COST_W'(oct_cost_s7[1][middle][to]);
            key[middle] = oct_path_s7[1][middle][to];
          end
          best = lowest(cost, key);
          group_tu_matrix[from][to].cost <= cost[best];
          group_tu_matrix[from][to].path <= {
            oct_path_s7[1][best][to], state_t'(best), oct_path_s7[0][from][best]
          };
        end
      end
    end
  end

  assign group_tu_matrix_valid = valid_pipe[8];
  assign group_tu_matrix_first = first_pipe[8];
  assign group_tu_matrix_last  = last_pipe[8];

endmodule
