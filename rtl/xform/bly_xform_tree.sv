// Carry-save adder tree, shift and clip of one output lane of a transform pass.
module bly_xform_tree
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,

    input logic signed [      XFORM_TERM_W-1:0] pass_tree_terms     [LANES],
    input logic signed [XFORM_CORRECTION_W-1:0] pass_tree_correction,
    input logic                                 pass_tree_valid,
    input logic                                 pass_tree_invert,
    input logic        [           SHIFT_W-1:0] pass_tree_shift,

    output logic signed [COEF_W-1:0] tree_pass_clipped
);

  // The module has no parameters of its own, so that synthesis can keep one netlist for all lanes.
  typedef logic [XFORM_SUM_W-1:0] sum_t;

  localparam int OPERANDS = LANES + 1;  // terms and the correction

  function automatic int reduced(input int count);
    return (count / 3) * 2 + count % 3;
  endfunction

  function automatic int count_at(input int level);
    int count;
    count = OPERANDS;
    for (int step = 0; step < level; step++) count = reduced(count);
    return count;
  endfunction

  function automatic int csa_levels();
    int levels;
    levels = 0;
    while (count_at(levels) > 2) levels++;
    return levels;
  endfunction

  localparam int LEVELS = csa_levels();

  // OPERANDS
  sum_t operands[OPERANDS];

  always_comb begin
    for (int term = 0; term < LANES; term++) operands[term] = sum_t'(pass_tree_terms[term]);
    operands[LANES] = sum_t'(pass_tree_correction);
  end

  // CARRY-SAVE LEVELS
  // The terms reduce to two vectors without a carry chain, so the one carry-propagate add below
  // fits one stage with the reduction in front of it. The sum wraps at its width, which never
  // changes the result because the exact sum fits.
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int IN_COUNT = count_at(level);
    localparam int GROUPS = IN_COUNT / 3;
    localparam int OUT_COUNT = reduced(IN_COUNT);

    sum_t inputs [ IN_COUNT];
    sum_t outputs[OUT_COUNT];

    if (level == 0) begin : g_first
      assign inputs = operands;
    end else begin : g_next
      assign inputs = g_level[level-1].outputs;
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      sum_t a;
      sum_t b;
      sum_t c;

      assign a = inputs[3*group];
      assign b = inputs[3*group+1];
      assign c = inputs[3*group+2];
      assign outputs[2*group] = a ^ b ^ c;
      assign outputs[2*group+1] = ((a & b) | (a & c) | (b & c)) << 1;
    end

    for (genvar rest = 0; rest < IN_COUNT % 3; rest++) begin : g_rest
      assign outputs[2*GROUPS+rest] = inputs[3*GROUPS+rest];
    end
  end

  // CARRY-PROPAGATE ADD
  sum_t sum_s1;

  always_ff @(posedge clk) begin
    if (pass_tree_valid) sum_s1 <= g_level[LEVELS-1].outputs[0] + g_level[LEVELS-1].outputs[1];
  end

  // SHIFT AND CLIP
  always_comb begin
    sum_t sum;
    sum_t shifted;
    sum = pass_tree_invert ? ~sum_s1 : sum_s1;
    shifted = sum_t'($signed(sum) >>> pass_tree_shift);
    if ($signed(shifted) > $signed(sum_t'(XFORM_COEF_MAX)))
      tree_pass_clipped = COEF_W'(XFORM_COEF_MAX);
    else if ($signed(shifted) < $signed(sum_t'(XFORM_COEF_MIN)))
      tree_pass_clipped = COEF_W'(XFORM_COEF_MIN);
    else tree_pass_clipped = COEF_W'(shifted);
  end

endmodule
