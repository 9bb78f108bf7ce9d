// Four-position step of the four-state trellis for two interleaved TUs.
module bly_trellis_quad_step
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input bly_trellis_rate_set_t stage_step_rates,  // stable while quads are in flight

    input logic                                        stage_step_valid,
    input logic                                        stage_step_slot,
    input logic                                        stage_step_first,
    input logic                                        stage_step_last,
    input bly_trellis_tu_t                             stage_step_tu,
    input logic            [3:0][    MAGNITUDE_W-1:0] stage_step_magnitude,  // [3] is 4q + 3
    input logic            [3:0][                1:0] stage_step_class,

    output logic                       step_stage_valid,
    output logic                       step_stage_slot,
    output logic                       step_stage_first,
    output logic                       step_stage_last,
    output bly_trellis_tu_t            step_stage_tu,
    output bly_trellis_quad_decision_t step_stage_decision,
    output bly_trellis_metrics_t       step_stage_metric
);

  typedef logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][PAIR_BRANCH_W-1:0] pair_costs_t;
  typedef logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][1:0][CHOICE_W-1:0] pair_choices_t;

  // BRANCH COSTS
  logic                                            branch_valid;
  logic                                            branch_slot;
  logic                                            branch_first;
  logic                                            branch_last;
  bly_trellis_tu_t                                 branch_tu;
  logic [3:0][STATE_GROUPS-1:0][1:0][BRANCH_W-1:0] parity_cost_s11;
  logic [3:0][STATE_GROUPS-1:0][1:0][CHOICE_W-1:0] parity_choice_s11;
  logic [3:0][STEPS_W-1:0]                         steps_s11;

  bly_trellis_branch #(
      .POSITIONS(4)
  ) u_branch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .stage_branch_rates    (stage_step_rates),
      .stage_branch_valid    (stage_step_valid),
      .stage_branch_slot     (stage_step_slot),
      .stage_branch_first    (stage_step_first),
      .stage_branch_last     (stage_step_last),
      .stage_branch_tu       (stage_step_tu),
      .stage_branch_magnitude(stage_step_magnitude),
      .stage_branch_class    (stage_step_class),
      .branch_stage_valid    (branch_valid),
      .branch_stage_slot     (branch_slot),
      .branch_stage_first    (branch_first),
      .branch_stage_last     (branch_last),
      .branch_stage_tu       (branch_tu),
      .branch_stage_cost     (parity_cost_s11),
      .branch_stage_choice   (parity_choice_s11),
      .branch_stage_steps    (steps_s11)
  );

  typedef struct packed {
    logic            slot;
    logic            first;
    logic            last;
    bly_trellis_tu_t tu;
  } sideband_t;

  // SIDEBAND
  logic      valid_pipe   [11:15];
  sideband_t sideband_pipe[11:15];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 11; stage <= 15; stage++) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[11] <= branch_valid;
      for (int stage = 12; stage <= 15; stage++) valid_pipe[stage] <= valid_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (branch_valid) begin
      sideband_pipe[11] <= '{slot: branch_slot, first: branch_first, last: branch_last, tu: branch_tu};
    end
    for (int stage = 12; stage <= 15; stage++) begin
      if (valid_pipe[stage-1]) sideband_pipe[stage] <= sideband_pipe[stage-1];
    end
  end

  logic [3:0][STEPS_W-1:0] steps_pipe[12:15];

  always_ff @(posedge clk) begin
    if (branch_valid) steps_pipe[12] <= steps_s11;
    for (int stage = 13; stage <= 15; stage++) begin
      if (valid_pipe[stage-2]) steps_pipe[stage] <= steps_pipe[stage-1];
    end
  end

  // TWO-STEP BRANCHES
  // Pair 1 holds positions 4q + 3 and 4q + 2, pair 0 positions 4q + 1 and 4q, each as in the
  // two-position step. Choices are kept by position within the pair, [1] for the high one.
  pair_costs_t   [1:0] pair_cost_s12;
  pair_choices_t [1:0] pair_choice_s12;

  always_ff @(posedge clk) begin
    if (branch_valid) begin
      for (int pair = 0; pair < 2; pair++) begin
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
            pair_cost_s12[pair][from][to] <=
                PAIR_BRANCH_W'(parity_cost_s11[2*pair+1][high_group][high_parity]) +
                PAIR_BRANCH_W'(parity_cost_s11[2*pair][low_group][low_parity]);
            pair_choice_s12[pair][from][to][1] <= parity_choice_s11[2*pair+1][high_group][high_parity];
            pair_choice_s12[pair][from][to][0] <= parity_choice_s11[2*pair][low_group][low_parity];
          end
        end
      end
    end
  end

  // FOUR-STEP BRANCHES
  // Every start state reaches every end state through each of the four middle states. The sums
  // are formed in one stage and the cheapest middle state, ties to the lower one, in the next.
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][QUAD_BRANCH_W-1:0] quad_sum_s13;
  pair_choices_t [1:0] pair_choice_s13;

  always_ff @(posedge clk) begin
    if (valid_pipe[11]) begin
      pair_choice_s13 <= pair_choice_s12;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
          for (int to = 0; to < TRELLIS_STATES; to++) begin
            quad_sum_s13[from][middle][to] <= QUAD_BRANCH_W'(pair_cost_s12[1][from][middle]) +
                QUAD_BRANCH_W'(pair_cost_s12[0][middle][to]);
          end
        end
      end
    end
  end

  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][QUAD_BRANCH_W-1:0] quad_cost_s14;
  bly_trellis_quad_choice_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] quad_choice_s14;

  always_ff @(posedge clk) begin
    if (valid_pipe[12]) begin
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          logic [TRELLIS_STATES-1:0] wins;
          logic [QUAD_BRANCH_W-1:0] cost;
          logic [STATE_W-1:0] best;
          for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
            wins[middle] = 1'b1;
            for (int other = 0; other < TRELLIS_STATES; other++) begin
              if (other < middle && quad_sum_s13[from][middle][to] >= quad_sum_s13[from][other][to]) begin
                wins[middle] = 1'b0;
              end
              if (other > middle && quad_sum_s13[from][middle][to] > quad_sum_s13[from][other][to]) begin
                wins[middle] = 1'b0;
              end
            end
          end
          cost = '0;
          best = '0;
          for (int middle = 0; middle < TRELLIS_STATES; middle++) begin
            cost = cost | (wins[middle] ? quad_sum_s13[from][middle][to] : '0);
            best = best | (wins[middle] ? STATE_W'(middle) : '0);
          end
          quad_cost_s14[from][to] <= cost;
          quad_choice_s14[from][to] <= '{
              from: STATE_W'(from),
              middle: best,
              choice: {pair_choice_s13[1][from][best], pair_choice_s13[0][best][to]}
          };
        end
      end
    end
  end

  // PATH METRICS
  // A tie between start states goes to the lower middle state and then to the lower start state,
  // which is the order in which the one-position search resolves it.
  bly_trellis_metrics_t metric_q[TRELLIS_SLOTS];
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][METRIC_W-1:0] path_s15;
  bly_trellis_quad_choice_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] path_choice_s15;

  always_ff @(posedge clk) begin
    if (valid_pipe[13]) begin
      path_choice_s15 <= quad_choice_s14;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        for (int to = 0; to < TRELLIS_STATES; to++) begin
          logic [METRIC_W-1:0] start;
          start = sideband_pipe[13].first ? '0 : metric_q[sideband_pipe[13].slot][from];
          path_s15[from][to] <= start + METRIC_W'(quad_cost_s14[from][to]);
        end
      end
    end
  end

  bly_trellis_metrics_t metric_s16;
  bly_trellis_quad_choice_t [TRELLIS_STATES-1:0] choice_s16;

  always_comb begin
    for (int to = 0; to < TRELLIS_STATES; to++) begin
      logic [TRELLIS_STATES-1:0] wins;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        wins[from] = 1'b1;
        for (int other = 0; other < TRELLIS_STATES; other++) begin
          logic ahead;
          ahead = {path_choice_s15[from][to].middle, STATE_W'(from)} <
              {path_choice_s15[other][to].middle, STATE_W'(other)};
          if (other != from) begin
            if (path_s15[from][to] > path_s15[other][to]) wins[from] = 1'b0;
            if (path_s15[from][to] == path_s15[other][to] && !ahead) wins[from] = 1'b0;
          end
        end
      end
      if (sideband_pipe[14].first) wins = 4'b0001;
      metric_s16[to] = '0;
      choice_s16[to] = '0;
      for (int from = 0; from < TRELLIS_STATES; from++) begin
        metric_s16[to] = metric_s16[to] | (wins[from] ? path_s15[from][to] : '0);
        choice_s16[to] = choice_s16[to] | (wins[from] ? path_choice_s15[from][to] : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[14]) begin
      metric_q[sideband_pipe[14].slot] <= metric_s16;
      step_stage_metric <= metric_s16;
      step_stage_decision <= '{steps: steps_pipe[15], choice: choice_s16};
    end
  end

  assign step_stage_valid = valid_pipe[15];
  assign step_stage_slot  = sideband_pipe[15].slot;
  assign step_stage_first = sideband_pipe[15].first;
  assign step_stage_last  = sideband_pipe[15].last;
  assign step_stage_tu    = sideband_pipe[15].tu;

endmodule
