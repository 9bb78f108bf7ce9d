// One-dimensional transform pass along the lanes of each beat.
module bly_xform_rows
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int IN_W = COEF_W,
    parameter int OUT_W = COEF_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                    pass_rows_valid,
    input bly_xform_beat_t                         pass_rows_beat,
    input bly_kernel_e                             pass_rows_kernel,
    input logic            [SHIFT_W-1:0]           pass_rows_shift,
    input logic signed     [  LANES-1:0][IN_W-1:0] pass_rows_data,

    output logic                                   rows_pass_valid,
    output bly_xform_beat_t                        rows_pass_beat,
    output logic signed     [LANES-1:0][OUT_W-1:0] rows_pass_data
);

  localparam int TREE_LEVELS = $clog2(LANES);
  localparam int PIPE_STAGES = TREE_LEVELS + 3;  // products, tree, rounding, clip
  localparam int OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_W - 1));

  typedef logic signed [XFORM_ACC_W-1:0] acc_t;

  // SIDEBAND PIPELINE
  logic                          valid_pipe[PIPE_STAGES];
  bly_xform_beat_t               beat_pipe [PIPE_STAGES];
  logic            [SHIFT_W-1:0] shift_pipe[PIPE_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PIPE_STAGES; stage++) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[0] <= pass_rows_valid;
      for (int stage = 1; stage < PIPE_STAGES; stage++) valid_pipe[stage] <= valid_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (pass_rows_valid) begin
      beat_pipe[0]  <= pass_rows_beat;
      shift_pipe[0] <= pass_rows_shift;
    end
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      if (valid_pipe[stage-1]) begin
        beat_pipe[stage]  <= beat_pipe[stage-1];
        shift_pipe[stage] <= shift_pipe[stage-1];
      end
    end
  end

  // PRODUCTS
  // Output lane l belongs to row group l / N and computes basis k = l mod N from the N input
  // lanes of its group.
  acc_t products_s1[LANES][LANES];

  always_ff @(posedge clk) begin
    if (pass_rows_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int term = 0; term < LANES; term++) begin
          logic [3:0] size_mask;
          logic [3:0] group_base;
          logic [3:0] basis;
          logic signed [KERNEL_COEF_W-1:0] coef;
          size_mask = 4'((5'd4 << pass_rows_beat.tu.log2_size_m2) - 5'd1);
          group_base = 4'(lane) & ~size_mask;
          basis = 4'(lane) & size_mask;
          if (4'(term) > size_mask) coef = '0;
          else if (INVERSE)
            coef = kernel_coef(pass_rows_kernel, pass_rows_beat.tu.log2_size_m2, 4'(term), basis);
          else
            coef = kernel_coef(pass_rows_kernel, pass_rows_beat.tu.log2_size_m2, basis, 4'(term));
          products_s1[lane][term] <= acc_t'(coef) * acc_t'($signed(
              pass_rows_data[group_base|4'(term)]
          ));
        end
      end
    end
  end

  // ADDER TREE
  // Level n holds LANES >> n partial sums per lane. Every level is registered because the sums
  // are wider than 24 bits.
  acc_t tree[1:TREE_LEVELS][LANES][LANES/2];

  always_ff @(posedge clk) begin
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      if (valid_pipe[level-1]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int term = 0; term < (LANES >> level); term++) begin
            if (level == 1) begin
              tree[level][lane][term] <= products_s1[lane][2*term] + products_s1[lane][2*term+1];
            end else begin
              tree[level][lane][term] <= tree[level-1][lane][2*term] + tree[level-1][lane][2*term+1];
            end
          end
        end
      end
    end
  end

  // ROUNDING
  acc_t sum_rounded[LANES];

  always_ff @(posedge clk) begin
    if (valid_pipe[TREE_LEVELS]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        sum_rounded[lane] <= tree[TREE_LEVELS][lane][0] +
                             (acc_t'(1) <<< (shift_pipe[TREE_LEVELS] - SHIFT_W'(1)));
      end
    end
  end

  // SHIFT AND CLIP
  always_ff @(posedge clk) begin
    if (valid_pipe[TREE_LEVELS+1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        acc_t shifted;
        shifted = sum_rounded[lane] >>> shift_pipe[TREE_LEVELS+1];
        if (shifted > acc_t'(OUT_MAX)) rows_pass_data[lane] <= OUT_W'(OUT_MAX);
        else if (shifted < acc_t'(OUT_MIN)) rows_pass_data[lane] <= OUT_W'(OUT_MIN);
        else rows_pass_data[lane] <= OUT_W'(shifted);
      end
    end
  end

  assign rows_pass_valid = valid_pipe[PIPE_STAGES-1];
  assign rows_pass_beat  = beat_pipe[PIPE_STAGES-1];

endmodule
