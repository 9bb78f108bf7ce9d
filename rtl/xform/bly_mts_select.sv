// MTS pair choice of one TU from the coefficient groups of all five pairs.
module bly_mts_select
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // coefficient groups, any order, the TU record and lambda read with the first group
    input logic                                  stage_select_valid,
    input logic                                  stage_select_first,
    input logic                                  stage_select_last,
    input bly_mts_tu_t                           stage_select_tu,
    input logic            [SEARCH_LAMBDA_W-1:0] stage_select_lambda,
    input bly_pair_group_t                       stage_select_coef,

    // choice, six cycles after the last group
    output logic                                        select_stage_valid,
    output bly_mts_tu_t                                 select_stage_tu,
    output bly_mts_t                                    select_stage_pair,
    output logic        [MTS_PAIRS-1:0][MTS_COST_W-1:0] select_stage_cost
);

  localparam int STAGES = 6;
  localparam int MAGNITUDE_W = COEF_W;  // |-32768| still fits unsigned
  localparam int QUARTER_W = MAGNITUDE_W + 2;
  localparam int GROUP_SUM_W = MAGNITUDE_W + 4;
  localparam int WEIGHTED_W = SEARCH_LAMBDA_W + 2;  // 3 x LS
  localparam int BIAS_SHIFT_MIN = 5;  // 8-bit 4x4, bd + n - 5
  localparam int BIAS_W = WEIGHTED_W - BIAS_SHIFT_MIN;
  localparam int QUARTERS = GROUP_SAMPLES / 4;

  typedef logic [MAGNITUDE_W-1:0] magnitude_t;
  typedef logic [QUARTER_W-1:0] quarter_t;
  typedef logic [GROUP_SUM_W-1:0] group_sum_t;
  typedef logic [MTS_SUM_W-1:0] sum_t;
  typedef logic [MTS_COST_W-1:0] cost_t;

  function automatic magnitude_t magnitude(input logic [COEF_W-1:0] coef);
    return coef[COEF_W-1] ? magnitude_t'(-coef) : magnitude_t'(coef);
  endfunction

  // SIDEBAND
  // A TU's record and lambda travel with each of its groups, so TUs may follow back to back.
  logic        [STAGES-1:0] valid_pipe;
  logic        [       2:0] first_pipe;  // up to the TU sums
  logic        [       3:0] last_pipe;  // up to the costs
  bly_mts_tu_t [STAGES-1:0] tu_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {
        valid_pipe[STAGES-2:4], valid_pipe[3] && last_pipe[3], valid_pipe[2:0], stage_select_valid
      };
    end
  end

  always_ff @(posedge clk) begin
    if (stage_select_valid) begin
      first_pipe[0] <= stage_select_first;
      last_pipe[0]  <= stage_select_last;
    end
    if (stage_select_valid && stage_select_first) tu_pipe[0] <= stage_select_tu;
    for (int stage = 1; stage < 3; stage++) begin
      if (valid_pipe[stage-1]) first_pipe[stage] <= first_pipe[stage-1];
    end
    for (int stage = 1; stage < 4; stage++) begin
      if (valid_pipe[stage-1]) last_pipe[stage] <= last_pipe[stage-1];
    end
    for (int stage = 1; stage < STAGES; stage++) begin
      if (valid_pipe[stage-1]) tu_pipe[stage] <= tu_pipe[stage-1];
    end
  end

  // MAGNITUDES
  magnitude_t [MTS_PAIRS-1:0][GROUP_SAMPLES-1:0] magnitude_s1;
  logic [SEARCH_LAMBDA_W-1:0] lambda_s1;

  always_ff @(posedge clk) begin
    if (stage_select_valid) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int lane = 0; lane < GROUP_SAMPLES; lane++) begin
          magnitude_s1[pair][lane] <= magnitude(stage_select_coef[pair][lane]);
        end
      end
    end
    if (stage_select_valid && stage_select_first) lambda_s1 <= stage_select_lambda;
  end

  // QUARTER SUMS AND WEIGHTED LAMBDA
  quarter_t [MTS_PAIRS-1:0][QUARTERS-1:0] quarter_s2;
  logic [WEIGHTED_W-1:0] single_s2;
  logic [WEIGHTED_W-1:0] triple_s2;
  logic [3:0] shift_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int quarter = 0; quarter < QUARTERS; quarter++) begin
          quarter_s2[pair][quarter] <= quarter_t'(magnitude_s1[pair][4*quarter]) +
              quarter_t'(magnitude_s1[pair][4*quarter+1]) +
              quarter_t'(magnitude_s1[pair][4*quarter+2]) +
              quarter_t'(magnitude_s1[pair][4*quarter+3]);
        end
      end
      single_s2 <= WEIGHTED_W'(lambda_s1);
      triple_s2 <= WEIGHTED_W'(lambda_s1) + (WEIGHTED_W'(lambda_s1) << 1);
      shift_s2  <= 4'(depth_bits(tu_pipe[0].depth) + 4'(tu_pipe[0].log2_size_m2) - 4'd3);
    end
  end

  // GROUP SUMS AND BIAS
  // The bias of pair p is (LS x mb(p)) >> (bd + n - 5), with mb 1 for pair 0 and 3 otherwise.
  group_sum_t [MTS_PAIRS-1:0] group_sum_s3;
  logic [BIAS_W-1:0] single_bias_s3;
  logic [BIAS_W-1:0] triple_bias_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        group_sum_s3[pair] <= group_sum_t'(quarter_s2[pair][0]) +
            group_sum_t'(quarter_s2[pair][1]) + group_sum_t'(quarter_s2[pair][2]) +
            group_sum_t'(quarter_s2[pair][3]);
      end
      single_bias_s3 <= BIAS_W'(single_s2 >> shift_s2);
      triple_bias_s3 <= BIAS_W'(triple_s2 >> shift_s2);
    end
  end

  // TU SUMS
  sum_t [MTS_PAIRS-1:0] sum_s4;
  logic [BIAS_W-1:0] single_bias_s4;
  logic [BIAS_W-1:0] triple_bias_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        sum_s4[pair] <= first_pipe[2] ? sum_t'(group_sum_s3[pair]) :
            sum_s4[pair] + sum_t'(group_sum_s3[pair]);
      end
      single_bias_s4 <= single_bias_s3;
      triple_bias_s4 <= triple_bias_s3;
    end
  end

  // COSTS
  cost_t [MTS_PAIRS-1:0] cost_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe[3] && last_pipe[3]) begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        cost_s5[pair] <= cost_t'(sum_s4[pair]) + ((pair == 0) ? cost_t'(single_bias_s4) :
            cost_t'(triple_bias_s4));
      end
    end
  end

  // CHOICE
  // Pair p wins if it is below every lower pair and not above any higher one, which keeps the
  // lower pair on a tie. All ten comparisons run in parallel.
  logic [MTS_PAIRS-1:0] wins;

  always_comb begin
    for (int pair = 0; pair < MTS_PAIRS; pair++) begin
      wins[pair] = 1'b1;
      for (int other = 0; other < MTS_PAIRS; other++) begin
        if (other < pair && !(cost_s5[pair] < cost_s5[other])) wins[pair] = 1'b0;
        if (other > pair && cost_s5[other] < cost_s5[pair]) wins[pair] = 1'b0;
      end
    end
  end

  bly_mts_t chosen;

  // Exactly one pair wins, so the index is the OR of the winners.
  always_comb begin
    chosen = '0;
    for (int pair = 0; pair < MTS_PAIRS; pair++) begin
      if (wins[pair]) chosen = chosen | bly_mts_t'(pair);
    end
    if (!tu_pipe[4].mts_en || tu_pipe[4].chroma) chosen = '0;
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      select_stage_pair <= chosen;
      select_stage_cost <= cost_s5;
    end
  end

  assign select_stage_valid = valid_pipe[STAGES-1];
  assign select_stage_tu = tu_pipe[STAGES-1];

endmodule
