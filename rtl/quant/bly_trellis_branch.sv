// Branch costs of the trellis for a run of positions, by state group and level parity.
module bly_trellis_branch
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_trellis_pkg::*;
#(
    parameter int POSITIONS = 2
) (
    input logic clk,
    input logic rst_n,

    input bly_trellis_rate_set_t stage_branch_rates,  // stable while positions are in flight

    input logic                                                stage_branch_valid,
    input logic                                                stage_branch_slot,
    input logic                                                stage_branch_first,
    input logic                                                stage_branch_last,
    input bly_trellis_tu_t                                     stage_branch_tu,
    input logic            [POSITIONS-1:0][    MAGNITUDE_W-1:0] stage_branch_magnitude,
    input logic            [POSITIONS-1:0][                1:0] stage_branch_class,

    output logic                                                           branch_stage_valid,
    output logic                                                           branch_stage_slot,
    output logic                                                           branch_stage_first,
    output logic                                                           branch_stage_last,
    output bly_trellis_tu_t                                                branch_stage_tu,
    output logic [POSITIONS-1:0][STATE_GROUPS-1:0][1:0][BRANCH_W-1:0]      branch_stage_cost,
    output logic [POSITIONS-1:0][STATE_GROUPS-1:0][1:0][CHOICE_W-1:0]      branch_stage_choice,
    output logic [POSITIONS-1:0][STEPS_W-1:0]                              branch_stage_steps
);

  localparam int STAGES = BRANCH_LATENCY;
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
  logic                              valid_pipe   [STAGES];
  sideband_t                         sideband_in;
  logic      [$bits(sideband_t)-1:0] sideband_bits[STAGES];
  sideband_t                         sideband_pipe[STAGES];

  assign sideband_in = '{
          slot: stage_branch_slot,
          first: stage_branch_first,
          last: stage_branch_last,
          tu: stage_branch_tu
      };

  bly_xform_delay #(
      .STAGES(STAGES),
      .WIDTH ($bits(sideband_t))
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_branch_valid),
      .pass_delay_sideband(sideband_in),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_bits)
  );

  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) sideband_pipe[stage] = sideband_bits[stage];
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
    q_s0 = stage_branch_tu.qp + QP_W'(1);
    depth_s0 = depth_bits(stage_branch_tu.depth);
    quant_shift_s0 = 5'(5'd26 + 5'(qp_div6(q_s0)) - 5'(depth_s0) - 5'(stage_branch_tu.log2_size_m2));
    dequant_left_s0 = qp_div6(q_s0);
    dequant_right_s0 = 4'(depth_s0 + 4'(stage_branch_tu.log2_size_m2) - 4'd6);
  end

  logic [POSITIONS-1:0][MAGNITUDE_W-1:0] magnitude_s1;
  logic [POSITIONS-1:0][            1:0] class_s1;
  logic [             14:0]    quant_scale_s1;
  logic [              4:0]    quant_shift_s1;
  logic [              6:0]    dequant_scale_s1;
  logic                        dequant_left_s1;
  logic [              3:0]    dequant_amount_s1;
  logic [              1:0]    distortion_shift_s1;

  always_ff @(posedge clk) begin
    if (stage_branch_valid) begin
      magnitude_s1 <= stage_branch_magnitude;
      class_s1 <= stage_branch_class;
      quant_scale_s1 <= QUANT_SCALE[qp_mod6(q_s0)];
      quant_shift_s1 <= quant_shift_s0;
      dequant_scale_s1 <= DEQUANT_SCALE[qp_mod6(q_s0)];
      dequant_left_s1 <= dequant_left_s0 >= dequant_right_s0;
      dequant_amount_s1 <= dequant_left_s0 >= dequant_right_s0 ?
          dequant_left_s0 - dequant_right_s0 : dequant_right_s0 - dequant_left_s0;
      distortion_shift_s1 <= distortion_shift(stage_branch_tu.depth, stage_branch_tu.log2_size_m2);
    end
  end

  // Parameters that later stages need ride along with the pair.
  logic [POSITIONS-1:0][MAGNITUDE_W-1:0] magnitude_pipe     [2:8];
  logic [POSITIONS-1:0][            1:0] class_pipe         [2:7];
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
  logic [POSITIONS-1:0][QUANT_PRODUCT_W-1:0] quant_product_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int position = 0; position < POSITIONS; position++) begin
        quant_product_s2[position] <= QUANT_PRODUCT_W'(magnitude_s1[position]) *
            QUANT_PRODUCT_W'(quant_scale_s1);
      end
    end
  end

  logic [POSITIONS-1:0][STEPS_W-1:0] steps_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int position = 0; position < POSITIONS; position++) begin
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

  logic [POSITIONS-1:0][STEPS_W-1:0] steps_pipe[4:10];

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) steps_pipe[4] <= steps_s3;
    for (int stage = 5; stage <= 10; stage++) begin
      if (valid_pipe[stage-2]) steps_pipe[stage] <= steps_pipe[stage-1];
    end
  end

  // CANDIDATE LEVELS
  // Candidates 0 and 1 are base and base + 1 of Q0, 2 and 3 those of Q1. Q1 reconstructs the
  // odd multiple 2 l - 1 of its half step.
  logic [POSITIONS-1:0][CANDIDATES-1:0][TRELLIS_LEVEL_W-1:0] level_s4;
  logic [POSITIONS-1:0][CANDIDATES-1:0][     MULTIPLE_W-1:0] multiple_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int position = 0; position < POSITIONS; position++) begin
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

  logic [POSITIONS-1:0][CANDIDATES-1:0][TRELLIS_LEVEL_W-1:0] level_pipe[5:10];

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) level_pipe[5] <= level_s4;
    for (int stage = 6; stage <= 10; stage++) begin
      if (valid_pipe[stage-2]) level_pipe[stage] <= level_pipe[stage-1];
    end
  end

  // DEQUANTIZED MAGNITUDES
  // The remainder unit is selected a stage ahead of its multiply, so that the product starts from
  // flops and not from the rate set's input.
  logic [POSITIONS-1:0][CANDIDATES-1:0][DEQUANT_PRODUCT_W-1:0] dequant_product_s5;
  logic [POSITIONS-1:0][CANDIDATES-1:0][ REMAINDER_BINS_W-1:0] remainder_bins_s5;
  logic [REMAINDER_UNIT_W-1:0]                                 remainder_unit_s5;

  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      remainder_unit_s5 <= stage_branch_rates[sideband_pipe[3].tu.table_index].remainder_unit;
      for (int position = 0; position < POSITIONS; position++) begin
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
  logic [POSITIONS-1:0][CANDIDATES-1:0][          WIDE_W-1:0] rounded_s6;
  logic [POSITIONS-1:0][CANDIDATES-1:0][     REMAINDER_W-1:0] remainder_s6;

  always_ff @(posedge clk) begin
    if (valid_pipe[4]) begin
      for (int position = 0; position < POSITIONS; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          if (dequant_left_pipe[5]) begin
            rounded_s6[position][candidate] <= WIDE_W'(dequant_product_s5[position][candidate]);
          end else begin
            rounded_s6[position][candidate] <= WIDE_W'(dequant_product_s5[position][candidate]) +
                (WIDE_W'(1) << (dequant_amount_pipe[5] - 4'd1));
          end
          remainder_s6[position][candidate] <= REMAINDER_W'(remainder_bins_s5[position][candidate]) *
              REMAINDER_W'(remainder_unit_s5);
        end
      end
    end
  end

  logic [POSITIONS-1:0][CANDIDATES-1:0][MAGNITUDE_W-2:0] dequantized_s7;
  logic [POSITIONS-1:0][CANDIDATES-1:0][REMAINDER_W-1:0] remainder_s7;

  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      remainder_s7 <= remainder_s6;
      for (int position = 0; position < POSITIONS; position++) begin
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
  // Rate terms are indexed by state group and by candidate, where candidate 0 is level 0 and
  // candidates 1 and 2 are base and base + 1 of the group's quantizer. The table read and the
  // remainder add take a stage each.
  logic signed [ERROR_W-1:0] error_s8[POSITIONS][CANDIDATES];
  logic [POSITIONS-1:0][STATE_GROUPS-1:0][2:0][RATE_TERM_W-1:0] term_s8;
  logic [POSITIONS-1:0][STATE_GROUPS-1:0][2:0][REMAINDER_W-1:0] remainder_s8;

  always_ff @(posedge clk) begin
    if (valid_pipe[6]) begin
      for (int position = 0; position < POSITIONS; position++) begin
        for (int candidate = 0; candidate < CANDIDATES; candidate++) begin
          error_s8[position][candidate] <= $signed(ERROR_W'(magnitude_pipe[7][position])) -
              $signed(ERROR_W'(dequantized_s7[position][candidate]));
        end
        for (int group = 0; group < STATE_GROUPS; group++) begin
          for (int choice = 0; choice < 3; choice++) begin
            logic [TRELLIS_LEVEL_W-1:0] level;
            level = choice == 0 ? '0 : level_pipe[7][position][(group == 0 ? 0 : 2) + choice - 1];
            remainder_s8[position][group][choice] <=
                choice == 0 ? '0 : remainder_s7[position][(group == 0 ? 0 : 2) + choice - 1];
            term_s8[position][group][choice] <=
                stage_branch_rates[sideband_pipe[6].tu.table_index].term[class_pipe[7][position]][
                group][level_kind(level)];
          end
        end
      end
    end
  end

  logic [POSITIONS-1:0][CANDIDATES:0][SQUARE_W-1:0] square_s9;
  logic [POSITIONS-1:0][STATE_GROUPS-1:0][2:0][RATE_SUM_W-1:0] rate_s9;

  always_ff @(posedge clk) begin
    if (valid_pipe[7]) begin
      for (int position = 0; position < POSITIONS; position++) begin
        for (int group = 0; group < STATE_GROUPS; group++) begin
          for (int choice = 0; choice < 3; choice++) begin
            rate_s9[position][group][choice] <= RATE_SUM_W'(term_s8[position][group][choice]) +
                RATE_SUM_W'(remainder_s8[position][group][choice]);
          end
        end
      end
      for (int position = 0; position < POSITIONS; position++) begin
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
  logic [POSITIONS-1:0][STATE_GROUPS-1:0][2:0][BRANCH_W-1:0] branch_s10;

  always_ff @(posedge clk) begin
    if (valid_pipe[8]) begin
      for (int position = 0; position < POSITIONS; position++) begin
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
  logic [POSITIONS-1:0][STATE_GROUPS-1:0][1:0][BRANCH_W-1:0] parity_cost_s11;
  logic [POSITIONS-1:0][STATE_GROUPS-1:0][1:0][CHOICE_W-1:0] parity_choice_s11;
  logic [POSITIONS-1:0][STEPS_W-1:0] steps_s11;

  always_ff @(posedge clk) begin
    if (valid_pipe[9]) begin
      steps_s11 <= steps_pipe[10];
      for (int position = 0; position < POSITIONS; position++) begin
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

  assign branch_stage_valid  = valid_pipe[STAGES-1];
  assign branch_stage_slot   = sideband_pipe[STAGES-1].slot;
  assign branch_stage_first  = sideband_pipe[STAGES-1].first;
  assign branch_stage_last   = sideband_pipe[STAGES-1].last;
  assign branch_stage_tu     = sideband_pipe[STAGES-1].tu;
  assign branch_stage_cost   = parity_cost_s11;
  assign branch_stage_choice = parity_choice_s11;
  assign branch_stage_steps  = steps_s11;

endmodule
