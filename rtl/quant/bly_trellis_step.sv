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

  // BRANCH COSTS
  logic                                               branch_valid;
  logic                                               branch_slot;
  logic                                               branch_first;
  logic                                               branch_last;
  bly_trellis_tu_t                                    branch_tu;
  logic [1:0][STATE_GROUPS-1:0][1:0][BRANCH_W-1:0]    parity_cost_s11;
  logic [1:0][STATE_GROUPS-1:0][1:0][CHOICE_W-1:0]    parity_choice_s11;
  logic [1:0][STEPS_W-1:0]                            steps_s11;

  bly_trellis_branch #(
      .POSITIONS(2)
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
  // Stages 12 to 14 follow the branch costs.
  logic      valid_pipe   [11:13];
  sideband_t sideband_pipe[11:13];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 11; stage <= 13; stage++) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[11] <= branch_valid;
      for (int stage = 12; stage <= 13; stage++) valid_pipe[stage] <= valid_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (branch_valid) begin
      sideband_pipe[11] <= '{slot: branch_slot, first: branch_first, last: branch_last, tu: branch_tu};
    end
    for (int stage = 12; stage <= 13; stage++) begin
      if (valid_pipe[stage-1]) sideband_pipe[stage] <= sideband_pipe[stage-1];
    end
  end

  // TWO-STEP BRANCHES
  // The high position (2j + 1) is coded from the start state, the low position from the middle
  // state, which the start and end states fix.
  logic [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0][PAIR_BRANCH_W-1:0] pair_cost_s12;
  bly_trellis_choice_t [TRELLIS_STATES-1:0][TRELLIS_STATES-1:0] pair_choice_s12;
  logic [1:0][STEPS_W-1:0] steps_s12;

  always_ff @(posedge clk) begin
    if (branch_valid) begin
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

  assign step_stage_valid = valid_pipe[13];
  assign step_stage_slot  = sideband_pipe[13].slot;
  assign step_stage_first = sideband_pipe[13].first;
  assign step_stage_last  = sideband_pipe[13].last;
  assign step_stage_tu    = sideband_pipe[13].tu;

endmodule
