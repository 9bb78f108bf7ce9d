// Two-position step of the four-state trellis for two interleaved TUs.
module bly_trellis_step
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bly_trellis_rate_set_t stage_step_rates,  // stable while pairs are in flight

    input logic                                        stage_step_valid,
    input logic                                        stage_step_slot,
    input logic                                        stage_step_first,
    input logic                                        stage_step_last,
    input bly_trellis_tu_t                             stage_step_tu,
    input logic            [1:0][    MAGNITUDE_W-1:0] stage_step_magnitude,  // [1] is 2j + 1
    input logic            [1:0][                1:0] stage_step_class,

    output logic                  step_stage_valid,
    output logic                  step_stage_slot,
    output logic                  step_stage_first,
    output logic                  step_stage_last,
    output bly_trellis_tu_t       step_stage_tu,
    output bly_trellis_decision_t step_stage_decision,
    output bly_trellis_metrics_t  step_stage_metric
);

  localparam int STAGES = STEP_LATENCY;
  localparam int CANDIDATES = 4;  // base and base + 1 in Q0, then in Q1
  localparam int QUANT_PRODUCT_W = MAGNITUDE_W + 15;
  localparam int MULTIPLE_W = TRELLIS_LEVEL_W + 2;
  localparam int DEQUANT_PRODUCT_W = MULTIPLE_W + 7;
  localparam int WIDE_W = DEQUANT_PRODUCT_W + 13;
  localparam int ERROR_W = MAGNITUDE_W + 2;
  localparam int SQUARE_W = 2 * MAGNITUDE_W - 1;
  localparam int RATE_SUM_W = RATE_TERM_W + 1;
  localparam int REMAINDER_W = REMAINDER_UNIT_W + REMAINDER_BINS_W;

  typedef struct packed {
    logic            slot;
    logic            first;
    logic            last;
    bly_trellis_tu_t tu;
  } sideband_t;

  // SIDEBAND
  logic      valid_pipe   [STAGES];
  sideband_t sideband_pipe[STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[0] <= stage_step_valid;
      for (int stage = 1; stage < STAGES; stage++) valid_pipe[stage] <= valid_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_step_valid) begin
      sideband_pipe[0] <= '{
          slot: stage_step_slot,
          first: stage_step_first,
          last: stage_step_last,
          tu: stage_step_tu
      };
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_pipe[stage-1]) sideband_pipe[stage] <= sideband_pipe[stage-1];
    end
  end

  // STEP PARAMETERS
  // Whole steps and dequantization both work on q = QP + 1. The quantizer shift is
  // 28 + q / 6 - bit depth - log2 size, between 12 and 30, and the dequantizer shifts q / 6 to
  // the left against bit depth + log2 size - 8 to the right.
  logic [    QP_W-1:0] q_s0;
  logic [         3:0] depth_s0;
  logic [         4:0] quant_shift_s0;
  logic [         3:0] dequant_left_s0;
  logic [         3:0] dequant_right_s0;

  always_comb begin
    q_s0 = stage_step_tu.qp + QP_W'(1);
    depth_s0 = depth_bits(stage_step_tu.depth);
    quant_shift_s0 = 5'(5'd26 + 5'(qp_div6(q_s0)) - 5'(depth_s0) - 5'(stage_step_tu.log2_size_m2));
    dequant_left_s0 = qp_div6(q_s0);
    dequant_right_s0 = 4'(depth_s0 + 4'(stage_step_tu.log2_size_m2) - 4'd6);
  end

  logic [1:0][MAGNITUDE_W-1:0] magnitude_s1;
  logic [1:0][            1:0] class_s1;
  logic [             14:0]    quant_scale_s1;
  logic [              4:0]    quant_shift_s1;
  logic [              6:0]    dequant_scale_s1;
  logic                        dequant_left_s1;
  logic [              3:0]    dequant_amount_s1;
  logic [              1:0]    distortion_shift_s1;

  always_ff @(posedge clk) begin
    if (stage_step_valid) begin
      magnitude_s1 <= stage_step_magnitude;
      class_s1 <= stage_step_class;
      quant_scale_s1 <= QUANT_SCALE[qp_mod6(q_s0)];
      quant_shift_s1 <= quant_shift_s0;
      dequant_scale_s1 <= DEQUANT_SCALE[qp_mod6(q_s0)];
      dequant_left_s1 <= dequant_left_s0 >= dequant_right_s0;
      dequant_amount_s1 <= dequant_left_s0 >= dequant_right_s0 ?
          dequant_left_s0 - dequant_right_s0 : dequant_right_s0 - dequant_left_s0;
      distortion_shift_s1 <= distortion_shift(stage_step_tu.depth, stage_step_tu.log2_size_m2);
    end
  end

  // Parameters that later stages need ride along with the pair.
  logic [1:0][MAGNITUDE_W-1:0] magnitude_pipe     [2:8];
  logic [1:0][            1:0] class_pipe         [2:7];
  logic [              4:0]    quant_shift_pipe   [2:3];
  logic [              6:0]    dequant_scale_pipe [2:5];
  logic                        dequant_left_pipe  [2:7];
  logic [              3:0]    dequant_amount_pipe[2:7];
  logic [              1:0]    distortion_pipe    [2:10];

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      magnitude_pipe[2] <= magnitude_s1;
      class_pipe[2] <= class_s1;
      quant_shift_pipe[2] <= quant_shift_s1;
      dequant_scale_pipe[2] <= dequant_scale_s1;
      dequant_left_pipe[2] <= dequant_left_s1;
      dequant_amount_pipe[2] <= dequant_amount_s1;
      distortion_pipe[2] <= distortion_shift_s1;
    end
    for (int stage = 3; stage <= 10; stage++) begin
      if (valid_pipe[stage-2]) begin
        if (stage <= 8) magnitude_pipe[stage] <= magnitude_pipe[stage-1];
        if (stage <= 7) class_pipe[stage] <= class_pipe[stage-1];
        if (stage <= 3) quant_shift_pipe[stage] <= quant_shift_pipe[stage-1];
        if (stage <= 5) dequant_scale_pipe[stage] <= dequant_scale_pipe[stage-1];
        if (stage <= 7) dequant_left_pipe[stage] <= dequant_left_pipe[stage-1];
        if (stage <= 7) dequant_amount_pipe[stage] <= dequant_amount_pipe[stage-1];
        if (stage <= 10) distortion_pipe[stage] <= distortion_pipe[stage-1];
      end
    end
  end

  // WHOLE STEPS
  logic [1:0][QUANT_PRODUCT_W-1:0] quant_product_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int position = 0; position < 2; position++) begin
        quant_product_s2[position] <= QUANT_PRODUCT_W'(magnitude_s1[position]) *
            QUANT_PRODUCT_W'(quant_scale_s1);
      end
    end
  end

  logic [1:0][STEPS_W-1:0] steps_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int position = 0; position < 2; position++) begin
        logic [QUANT_PRODUCT_W-1:0] shifted;
        shifted = quant_product_s2[position] >> quant_shift_pipe[2];
        if (shifted > QUANT_PRODUCT_W'(2 * TRELLIS_LEVEL_MAX + 2)) begin
          steps_s3[position] <= STEPS_W'(2 * TRELLIS_LEVEL_MAX + 2);
        end else begin
          steps_s3[position] <= STEPS_W'(shifted);
        end
      end
    end
  end

  logic [1:0][STEPS_W-1:0] steps_pipe[4:10];

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) steps_pipe[4] <= steps_s3;
    for (int stage = 5; stage <= 10; stage++) begin
      if (valid_pipe[stage-2]) steps_pipe[stage] <= steps_pipe[stage-1];
    end
  end

  // CANDIDATE LEVELS
  // Candidates 0 and 1 are base and base + 1 of Q0, 2 and 3 those of Q1. Q1 reconstructs the
  // odd multiple 2 l - 1 of its half step.
  logic [1:0][CANDIDATES-1:0][TRELLIS_LEVEL_W-1:0] level_s4;
  logic [1:0][CANDIDATES-1:0][     MULTIPLE_W-1:0] multiple_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int position = 0; position < 2; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          logic [TRELLIS_LEVEL_W-1:0] level;
          level = choice_level(steps_s3[position], candidate >= 2 ? 2'd2 : 2'd0,
                               CHOICE_W'(candidate % 2 + 1));
          level_s4[position][candidate] <= level;
          if (candidate >= 2 && level != '0) begin
            multiple_s4[position][candidate] <= {1'b0, level, 1'b0} - MULTIPLE_W'(1);
          end else begin
            multiple_s4[position][candidate] <= {1'b0, level, 1'b0};
          end
        end
      end
    end
  end

  logic [1:0][CANDIDATES-1:0][TRELLIS_LEVEL_W-1:0] level_pipe[5:10];

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) level_pipe[5] <= level_s4;
    for (int stage = 6; stage <= 10; stage++) begin
      if (valid_pipe[stage-2]) level_pipe[stage] <= level_pipe[stage-1];
    end
  end

  // DEQUANTIZED MAGNITUDES
  logic [1:0][CANDIDATES-1:0][DEQUANT_PRODUCT_W-1:0] dequant_product_s5;
  logic [1:0][CANDIDATES-1:0][ REMAINDER_BINS_W-1:0] remainder_bins_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int position = 0; position < 2; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          dequant_product_s5[position][candidate] <=
              DEQUANT_PRODUCT_W'(multiple_s4[position][candidate]) *
              DEQUANT_PRODUCT_W'(dequant_scale_pipe[4]);
          remainder_bins_s5[position][candidate] <=
              level_remainder_bins(level_s4[position][candidate]);
        end
      end
    end
  end

  // The rounding add is skipped for a net left shift, which is exact.
  logic [1:0][CANDIDATES-1:0][          WIDE_W-1:0] rounded_s6;
  logic [1:0][CANDIDATES-1:0][     REMAINDER_W-1:0] remainder_s6;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int position = 0; position < 2; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          if (dequant_left_pipe[5]) begin
            rounded_s6[position][candidate] <= WIDE_W'(dequant_product_s5[position][candidate]);
          end else begin
            rounded_s6[position][candidate] <= WIDE_W'(dequant_product_s5[position][candidate]) +
                (WIDE_W'(1) << (dequant_amount_pipe[5] - 4'd1));
          end
          remainder_s6[position][candidate] <= REMAINDER_W'(remainder_bins_s5[position][candidate]) *
              REMAINDER_W'(stage_step_rates[sideband_pipe[4].tu.table_index].remainder_unit);
        end
      end
    end
  end

  logic [1:0][CANDIDATES-1:0][MAGNITUDE_W-2:0] dequantized_s7;
  logic [1:0][CANDIDATES-1:0][REMAINDER_W-1:0] remainder_s7;

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      remainder_s7 <= remainder_s6;
      for (int position = 0; position < 2; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          logic [WIDE_W-1:0] shifted;
          if (dequant_left_pipe[6]) begin
            shifted = rounded_s6[position][candidate] << dequant_amount_pipe[6];
          end else begin
            shifted = rounded_s6[position][candidate] >> dequant_amount_pipe[6];
          end
          if (shifted > WIDE_W'(TRELLIS_LEVEL_MAX)) begin
            dequantized_s7[position][candidate] <= (MAGNITUDE_W - 1)'(TRELLIS_LEVEL_MAX);
          end else begin
            dequantized_s7[position][candidate] <= (MAGNITUDE_W - 1)'(shifted);
          end
        end
      end
    end
  end

  // ERRORS AND RATES
  // Rate sums are indexed by state group and by candidate, where candidate 0 is level 0 and
  // candidates 1 and 2 are base and base + 1 of the group's quantizer.
  logic signed [ERROR_W-1:0] error_s8[2][CANDIDATES];
  logic [1:0][STATE_GROUPS-1:0][2:0][RATE_SUM_W-1:0] rate_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      for (int position = 0; position < 2; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          error_s8[position][candidate] <= $signed(ERROR_W'(magnitude_pipe[7][position])) -
              $signed(ERROR_W'(dequantized_s7[position][candidate]));
        end
        for (int group = 0; group < STATE_GROUPS; group++) begin
          for (int choice = 0; choice < 3; choice++) begin
            logic [TRELLIS_LEVEL_W-1:0] level;
            logic [RATE_TERM_W-1:0] term;
            logic [REMAINDER_W-1:0] remainder;
            level = choice == 0 ? '0 : level_pipe[7][position][(group == 0 ? 0 : 2) + choice - 1];
            remainder = choice == 0 ? '0 : remainder_s7[position][(group == 0 ? 0 : 2) + choice - 1];
            term = stage_step_rates[sideband_pipe[6].tu.table_index].term[class_pipe[7][position]][
                group][level_kind(level)];
            rate_s8[position][group][choice] <= RATE_SUM_W'(term) + RATE_SUM_W'(remainder);
          end
        end
      end
    end
  end

  logic [1:0][CANDIDATES:0][SQUARE_W-1:0] square_s9;
  logic [1:0][STATE_GROUPS-1:0][2:0][RATE_SUM_W-1:0] rate_s9;

  always_ff @(posedge clk) begin
    if (valid_pipe[7]) begin
      rate_s9 <= rate_s8;
      for (int position = 0; position < 2; position++) begin
        square_s9[position][CANDIDATES] <= SQUARE_W'(magnitude_pipe[8][position]) *
            SQUARE_W'(magnitude_pipe[8][position]);
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          square_s9[position][candidate] <= SQUARE_W'(error_s8[position][candidate] *
                                                      error_s8[position][candidate]);
        end
      end
    end
  end

  // BRANCH COSTS
  logic [1:0][STATE_GROUPS-1:0][2:0][BRANCH_W-1:0] branch_s10;

  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      for (int position = 0; position < 2; position++) begin
        for (int group = 0; group < STATE_GROUPS; group++) begin
          for (int choice = 0; choice < 3; choice++) begin
            logic [SQUARE_W-1:0] square;
            square = choice == 0 ? square_s9[position][CANDIDATES] :
                square_s9[position][(group == 0 ? 0 : 2) + choice - 1];
            branch_s10[position][group][choice] <=
                (BRANCH_W'(square) << distortion_pipe[9]) + BRANCH_W'(rate_s9[position][group][choice]);
          end
        end
      end
    end
  end

  // BEST LEVEL PER PARITY
  // Level 0 is even and wins a tie against the other even candidate, which is the lower level.
  // When both candidates sit at the level cap they are the same odd level, and base is kept.
  logic [1:0][STATE_GROUPS-1:0][1:0][BRANCH_W-1:0] parity_cost_s11;
  logic [1:0][STATE_GROUPS-1:0][1:0][CHOICE_W-1:0] parity_choice_s11;
  logic [1:0][STEPS_W-1:0] steps_s11;

  always_ff @(posedge clk) begin
    if (valid_pipe[9]) begin
      steps_s11 <= steps_pipe[10];
      for (int position = 0; position < 2; position++) begin
        for (int group = 0; group < STATE_GROUPS; group++) begin
          logic [TRELLIS_LEVEL_W-1:0] base;
          logic [CHOICE_W-1:0] even_choice;
          logic [CHOICE_W-1:0] odd_choice;
          base = level_pipe[10][position][group == 0 ? 0 : 2];
          even_choice = base[0] ? 2'd2 : 2'd1;
          odd_choice  = base[0] ? 2'd1 : 2'd2;
          if (base == TRELLIS_LEVEL_W'(TRELLIS_LEVEL_MAX)) begin
            even_choice = 2'd0;
            odd_choice  = 2'd1;
          end
          if (even_choice != 2'd0 && base != '0 && branch_s10[position][group][even_choice] <
              branch_s10[position][group][0]) begin
            parity_cost_s11[position][group][0]   <= branch_s10[position][group][even_choice];
            parity_choice_s11[position][group][0] <= even_choice;
          end else begin
            parity_cost_s11[position][group][0]   <= branch_s10[position][group][0];
            parity_choice_s11[position][group][0] <= 2'd0;
          end
          parity_cost_s11[position][group][1]   <= branch_s10[position][group][odd_choice];
          parity_choice_s11[position][group][1] <= odd_choice;
        end
      end
    end
  end

  // TWO-STEP BRANCHES
  // The high position (2j + 1) is coded from the start state, the low position from the middle
  // state, which the start and end states fix.
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][PAIR_BRANCH_W-1:0] pair_cost_s12;
  bly_trellis_choice_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] pair_choice_s12;
  logic [1:0][STEPS_W-1:0] steps_s12;

  always_ff @(posedge clk) begin
    if (valid_pipe[10]) begin
      steps_s12 <= steps_s11;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          logic [STATE_W-1:0] middle;
          logic high_parity;
          logic low_parity;
          logic [1:0] high_group;
          logic [1:0] low_group;
          middle = middle_state(STATE_W'(from), STATE_W'(to));
          high_parity = step_parity(STATE_W'(from), middle);
          low_parity = step_parity(middle, STATE_W'(to));
          high_group = state_group(STATE_W'(from));
          low_group = state_group(middle);
          pair_cost_s12[from][to] <= PAIR_BRANCH_W'(parity_cost_s11[1][high_group][high_parity]) +
              PAIR_BRANCH_W'(parity_cost_s11[0][low_group][low_parity]);
          pair_choice_s12[from][to] <= '{
              from: STATE_W'(from),
              high_choice: parity_choice_s11[1][high_group][high_parity],
              low_choice: parity_choice_s11[0][low_group][low_parity]
          };
        end
      end
    end
  end

  // PATH METRICS
  // The add and the selection take one cycle each, so a slot's metrics are written back just in
  // time for its next pair two cycles later. The first pair of a TU starts from state 0 alone.
  bly_trellis_metrics_t metric_q[TRELLIS_SLOTS];
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][METRIC_W-1:0] path_s13;
  bly_trellis_choice_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] path_choice_s13;
  logic [1:0][STEPS_W-1:0] steps_s13;

  always_ff @(posedge clk) begin
    if (valid_pipe[11]) begin
      steps_s13 <= steps_s12;
      path_choice_s13 <= pair_choice_s12;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          logic [METRIC_W-1:0] start;
          start = sideband_pipe[11].first ? '0 : metric_q[sideband_pipe[11].slot][from];
          path_s13[from][to] <= start + METRIC_W'(pair_cost_s12[from][to]);
        end
      end
    end
  end

  bly_trellis_metrics_t metric_s14;
  bly_trellis_choice_t [TRELLIS_STATES-1:0] choice_s14;

  always_comb begin
    for (int to = 0; to < TRELLIS_STATES; to++) begin
      logic [TRELLIS_STATES-1:0] wins;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        wins[from] = 1'b1;
        for (int other = 0; other < TRELLIS_STATES; other++) begin
          if (other < from && path_s13[from][to] >= path_s13[other][to]) wins[from] = 1'b0;
          if (other > from && path_s13[from][to] > path_s13[other][to]) wins[from] = 1'b0;
        end
      end
      if (sideband_pipe[12].first) wins = 4'b0001;
      metric_s14[to] = '0;
      choice_s14[to] = '0;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        metric_s14[to] = metric_s14[to] | (wins[from] ? path_s13[from][to] : '0);
        choice_s14[to] = choice_s14[to] | (wins[from] ? path_choice_s13[from][to] : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[12]) begin
      metric_q[sideband_pipe[12].slot] <= metric_s14;
      step_stage_metric <= metric_s14;
      step_stage_decision <= '{high_steps: steps_s13[1], low_steps: steps_s13[0], choice: choice_s14};
    end
  end

  assign step_stage_valid = valid_pipe[STAGES-1];
  assign step_stage_slot  = sideband_pipe[STAGES-1].slot;
  assign step_stage_first = sideband_pipe[STAGES-1].first;
  assign step_stage_last  = sideband_pipe[STAGES-1].last;
  assign step_stage_tu    = sideband_pipe[STAGES-1].tu;

endmodule
