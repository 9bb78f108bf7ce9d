// Scalar quantizer applied lane by lane to coefficient rows.
module bly_quant
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES
) (
    input logic clk,
    input logic rst_n,

    input logic                                              stage_quant_valid,
    input logic                                              stage_quant_first,
    input logic                                              stage_quant_last,
    input bly_quant_tu_t                                     stage_quant_tu,
    input logic signed   [SAMPLES_PER_CYCLE-1:0][COEF_W-1:0] stage_quant_coef,

    output logic                                             quant_stage_valid,
    output logic                                             quant_stage_first,
    output logic                                             quant_stage_last,
    output logic signed [SAMPLES_PER_CYCLE-1:0][LEVEL_W-1:0] quant_stage_level
);

  localparam int STAGES = 4;
  localparam int SCALE_W = 15;
  localparam int QUANT_PRODUCT_W = COEF_W + SCALE_W;
  localparam int QBITS_W = 5;
  localparam int LEVEL_MAX = (1 << (LEVEL_W - 1)) - 1;

  typedef logic [QUANT_PRODUCT_W-1:0] product_t;

  // SIDEBAND
  logic       valid_pipe[STAGES];
  logic [1:0] flags_pipe[STAGES];

  bly_xform_delay #(
      .STAGES(STAGES),
      .WIDTH (2)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_quant_valid),
      .pass_delay_sideband({stage_quant_first, stage_quant_last}),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(flags_pipe)
  );

  // STEP PARAMETERS AND MAGNITUDES
  // qbits = 14 + QP / 6 + (15 - bit depth - log2 size), between 13 and 27. The QP split gets a
  // stage of its own so that the multiply starts from registered operands.
  logic [QBITS_W-1:0] qbits_s1;
  logic [SCALE_W-1:0] scale_s1;
  logic [ COEF_W-1:0] magnitude_s1[SAMPLES_PER_CYCLE];
  logic               negative_s1 [SAMPLES_PER_CYCLE];

  always_ff @(posedge clk) begin
    if (stage_quant_valid) begin
      qbits_s1 <= QBITS_W'(5'd27 + 5'(qp_div6(
          stage_quant_tu.qp
      )) - 5'(depth_bits(
          stage_quant_tu.depth
      )) - 5'(stage_quant_tu.log2_size_m2));
      scale_s1 <= QUANT_SCALE[qp_mod6(stage_quant_tu.qp)];
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        logic signed [COEF_W-1:0] coef;
        coef = $signed(stage_quant_coef[lane]);
        negative_s1[lane]  <= coef[COEF_W-1];
        magnitude_s1[lane] <= coef[COEF_W-1] ? COEF_W'(-coef) : COEF_W'(coef);
      end
    end
  end

  // MAGNITUDE TIMES SCALE
  product_t               product_s2 [SAMPLES_PER_CYCLE];
  logic                   negative_s2[SAMPLES_PER_CYCLE];
  logic     [QBITS_W-1:0] qbits_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      qbits_s2 <= qbits_s1;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        negative_s2[lane] <= negative_s1[lane];
        product_s2[lane]  <= product_t'(magnitude_s1[lane]) * product_t'(scale_s1);
      end
    end
  end

  // ROUNDING OFFSET
  // The offset is 171 / 512 of a step, which is 171 << (qbits - 9).
  product_t               rounded_s3 [SAMPLES_PER_CYCLE];
  logic                   negative_s3[SAMPLES_PER_CYCLE];
  logic     [QBITS_W-1:0] qbits_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      qbits_s3 <= qbits_s2;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        negative_s3[lane] <= negative_s2[lane];
        rounded_s3[lane] <= product_s2[lane] +
            (product_t'(QUANT_ROUND_NUM) << (qbits_s2 - QBITS_W'(QUANT_ROUND_SHIFT)));
      end
    end
  end

  // SHIFT, CLIP AND SIGN
  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        product_t               level;
        logic     [LEVEL_W-1:0] clipped;
        level   = rounded_s3[lane] >> qbits_s3;
        clipped = (level > product_t'(LEVEL_MAX)) ? LEVEL_W'(LEVEL_MAX) : LEVEL_W'(level);
        quant_stage_level[lane] <= negative_s3[lane] ? -clipped : clipped;
      end
    end
  end

  assign quant_stage_valid = valid_pipe[STAGES-1];
  assign quant_stage_first = flags_pipe[STAGES-1][1];
  assign quant_stage_last  = flags_pipe[STAGES-1][0];

endmodule
