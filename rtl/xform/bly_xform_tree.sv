// Adder tree, shift and clip of one output lane of the row pass.
module bly_xform_tree
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,

    input logic signed [         PRODUCT_W-1:0] rows_tree_terms      [LANES],
    input logic signed [XFORM_CORRECTION_W-1:0] rows_tree_correction,
    input logic        [      XFORM_LEVELS-1:0] rows_tree_level_valid,
    input logic                                 rows_tree_invert,
    input logic        [           SHIFT_W-1:0] rows_tree_shift,

    output logic signed [COEF_W-1:0] tree_rows_clipped
);

  // The module has no parameters of its own, so that synthesis can keep one netlist for all lanes.
  typedef logic signed [XFORM_ACC_W-1:0] acc_t;

  // ADDER TREE
  // One registered level per stage, because the sums pass 24 bits. Level n is PRODUCT_W + n bits
  // wide at most.
  for (genvar level = 1; level <= XFORM_LEVELS; level++) begin : g_level
    localparam int SUM_W = (PRODUCT_W + level < XFORM_ACC_W) ? PRODUCT_W + level : XFORM_ACC_W;
    logic signed [SUM_W-1:0] sums[LANES>>level];

    if (level == 1) begin : g_first
      always_ff @(posedge clk) begin
        if (rows_tree_level_valid[0]) begin
          for (int term = 0; term < LANES / 2; term++) begin
            sums[term] <= SUM_W'(rows_tree_terms[2*term]) + SUM_W'(rows_tree_terms[2*term+1]) +
                          ((term == 0) ? SUM_W'(rows_tree_correction) : SUM_W'(0));
          end
        end
      end
    end else begin : g_next
      always_ff @(posedge clk) begin
        if (rows_tree_level_valid[level-1]) begin
          for (int term = 0; term < (LANES >> level); term++) begin
            sums[term] <= SUM_W'(g_level[level-1].sums[2*term]) +
                          SUM_W'(g_level[level-1].sums[2*term+1]);
          end
        end
      end
    end
  end

  // SHIFT AND CLIP
  always_comb begin
    acc_t sum;
    acc_t shifted;
    sum = acc_t'(g_level[XFORM_LEVELS].sums[0]);
    if (rows_tree_invert) sum = ~sum;
    shifted = sum >>> rows_tree_shift;
    if (shifted > acc_t'(XFORM_COEF_MAX)) tree_rows_clipped = COEF_W'(XFORM_COEF_MAX);
    else if (shifted < acc_t'(XFORM_COEF_MIN)) tree_rows_clipped = COEF_W'(XFORM_COEF_MIN);
    else tree_rows_clipped = COEF_W'(shifted);
  end

endmodule
