// Dequantizer for the scalar and the dependent quantizer, lane by lane.
module bly_dequant
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES
) (
    input logic clk,
    input logic rst_n,

    input logic                                               stage_dequant_valid,
    input logic                                               stage_dequant_first,
    input logic                                               stage_dequant_last,
    input bly_quant_tu_t                                      stage_dequant_tu,
    input logic                                               stage_dequant_dq_en,
    input logic          [SAMPLES_PER_CYCLE-1:0]              stage_dequant_q1,     // state 2 or 3
    input logic signed   [SAMPLES_PER_CYCLE-1:0][LEVEL_W-1:0] stage_dequant_level,

    output logic                                            dequant_stage_valid,
    output logic                                            dequant_stage_first,
    output logic                                            dequant_stage_last,
    output logic signed [SAMPLES_PER_CYCLE-1:0][COEF_W-1:0] dequant_stage_coef
);

  localparam int STAGES = 4;
  localparam int SCALE_W = 7;
  localparam int MULTIPLE_W = LEVEL_W + 1;  // 2 x level - sign in the dependent quantizer
  localparam int DEQUANT_PRODUCT_W = MULTIPLE_W + SCALE_W;
  localparam int WIDE_W = DEQUANT_PRODUCT_W + 12;  // product after a left shift of up to 11
  localparam int COEF_HIGH = (1 << (COEF_W - 1)) - 1;
  localparam int COEF_LOW = -(1 << (COEF_W - 1));

  typedef logic signed [DEQUANT_PRODUCT_W-1:0] product_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // STEP PARAMETERS
  // The dependent quantizer works on QP + 1 with one more bit of right shift. The net shift is
  // QP / 6 to the left against bit depth + log2 size - 9 to the right.
  logic [   QP_W-1:0] qp_s0;
  logic [SHIFT_W-1:0] left_s0;
  logic [SHIFT_W-1:0] right_s0;
  logic               shift_left_s0;
  logic [SHIFT_W-1:0] amount_s0;
  logic [SCALE_W-1:0] scale_s0;

  always_comb begin
    qp_s0 = stage_dequant_tu.qp + QP_W'(stage_dequant_dq_en);
    left_s0 = qp_div6(qp_s0);
    right_s0 = SHIFT_W'(depth_bits(stage_dequant_tu.depth) + 4'(stage_dequant_tu.log2_size_m2) -
                        4'd7 + 4'(stage_dequant_dq_en));
    shift_left_s0 = (left_s0 >= right_s0);
    amount_s0 = shift_left_s0 ? left_s0 - right_s0 : right_s0 - left_s0;
    scale_s0 = DEQUANT_SCALE[qp_mod6(qp_s0)];
  end

  // SIDEBAND
  logic       valid_pipe[STAGES];
  logic [1:0] flags_pipe[STAGES];

  bly_xform_delay #(
      .STAGES(STAGES),
      .WIDTH (2)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (stage_dequant_valid),
      .pass_delay_sideband({stage_dequant_first, stage_dequant_last}),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(flags_pipe)
  );

  // STEP AND MULTIPLE
  // The QP split and the level multiple are registered so that the multiply starts from flops.
  logic signed [MULTIPLE_W-1:0] multiple_s1   [SAMPLES_PER_CYCLE];
  logic        [   SCALE_W-1:0] scale_s1;
  logic                         shift_left_s1;
  logic        [   SHIFT_W-1:0] amount_s1;

  always_ff @(posedge clk) begin
    if (stage_dequant_valid) begin
      scale_s1 <= scale_s0;
      shift_left_s1 <= shift_left_s0;
      amount_s1 <= amount_s0;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        logic signed [   LEVEL_W-1:0] level;
        logic signed [MULTIPLE_W-1:0] multiple;
        level = $signed(stage_dequant_level[lane]);
        multiple = stage_dequant_dq_en ? (MULTIPLE_W'(level) <<< 1) : MULTIPLE_W'(level);
        if (stage_dequant_dq_en && stage_dequant_q1[lane] && level != '0) begin
          multiple = level[LEVEL_W-1] ? multiple + MULTIPLE_W'(1) : multiple - MULTIPLE_W'(1);
        end
        multiple_s1[lane] <= multiple;
      end
    end
  end

  // MULTIPLE TIMES SCALE
  product_t               product_s2    [SAMPLES_PER_CYCLE];
  logic                   shift_left_s2;
  logic     [SHIFT_W-1:0] amount_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      shift_left_s2 <= shift_left_s1;
      amount_s2 <= amount_s1;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        product_s2[lane] <= product_t'(multiple_s1[lane]) * product_t'($signed({1'b0, scale_s1}));
      end
    end
  end

  // ROUNDING
  // A net left shift is exact and needs no rounding term.
  wide_t               rounded_s3    [SAMPLES_PER_CYCLE];
  logic                shift_left_s3;
  logic  [SHIFT_W-1:0] amount_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      shift_left_s3 <= shift_left_s2;
      amount_s3 <= amount_s2;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        if (shift_left_s2) rounded_s3[lane] <= wide_t'(product_s2[lane]);
        else rounded_s3[lane] <= wide_t'(product_s2[lane]) + (wide_t'(1) <<< (amount_s2 - 1'b1));
      end
    end
  end

  // SHIFT AND CLIP
  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        wide_t shifted;
        shifted = shift_left_s3 ? rounded_s3[lane] <<< amount_s3 : rounded_s3[lane] >>> amount_s3;
        if (shifted > wide_t'(COEF_HIGH)) dequant_stage_coef[lane] <= COEF_W'(COEF_HIGH);
        else if (shifted < wide_t'(COEF_LOW)) dequant_stage_coef[lane] <= COEF_W'(COEF_LOW);
        else dequant_stage_coef[lane] <= COEF_W'(shifted);
      end
    end
  end

  assign dequant_stage_valid = valid_pipe[STAGES-1];
  assign dequant_stage_first = flags_pipe[STAGES-1][1];
  assign dequant_stage_last  = flags_pipe[STAGES-1][0];

endmodule
