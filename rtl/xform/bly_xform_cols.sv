// One-dimensional transform pass down the rows of a TU, accumulated beat by beat.
module bly_xform_cols
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter bit INVERSE = 1'b0,
    parameter int IN_W = COEF_W,
    parameter int OUT_W = COEF_W
) (
    input logic clk,
    input logic rst_n,

    input logic                                    pass_cols_valid,
    input bly_xform_beat_t                         pass_cols_beat,
    input bly_kernel_e                             pass_cols_kernel,
    input logic            [SHIFT_W-1:0]           pass_cols_shift,
    input logic signed     [  LANES-1:0][IN_W-1:0] pass_cols_data,

    output logic                                   cols_pass_valid,
    output bly_xform_beat_t                        cols_pass_beat,
    output logic signed     [LANES-1:0][OUT_W-1:0] cols_pass_data
);

  localparam int ACC_STAGES = 3;  // operands, products, row group sums
  localparam int PRODUCT_BITS = IN_W + KERNEL_COEF_W - 1;
  localparam int GROUP_W = PRODUCT_BITS + 2;
  localparam int OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_W - 1));
  localparam int SLOTS = LANES;

  typedef logic signed [XFORM_ACC_W-1:0] acc_t;
  typedef logic signed [KERNEL_COEF_W-1:0] coef_t;

  function automatic logic [3:0] size_mask(input logic [1:0] log2_size_m2);
    return 4'((5'd4 << log2_size_m2) - 5'd1);
  endfunction

  // Weight of input row in_row for output row out_row.
  function automatic coef_t weight(input bly_kernel_e kernel, input logic [1:0] log2_size_m2,
                                   input logic [3:0] out_row, input logic [3:0] in_row);
    if (INVERSE) return kernel_coef(kernel, log2_size_m2, in_row, out_row);
    return kernel_coef(kernel, log2_size_m2, out_row, in_row);
  endfunction

  // INPUT BEAT INDEX
  logic [3:0] beat_index_s0;
  logic [3:0] beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else if (pass_cols_valid) begin
      beat_count <= pass_cols_beat.last ? 4'd0 : beat_index_s0 + 4'd1;
    end
  end

  assign beat_index_s0 = pass_cols_beat.first ? 4'd0 : beat_count;

  // SIDEBAND PIPELINE
  logic                          valid_pipe[ACC_STAGES];
  bly_xform_beat_t               beat_pipe [ACC_STAGES];
  logic            [SHIFT_W-1:0] shift_pipe[ACC_STAGES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ACC_STAGES; stage++) valid_pipe[stage] <= 1'b0;
    end else begin
      valid_pipe[0] <= pass_cols_valid;
      for (int stage = 1; stage < ACC_STAGES; stage++) valid_pipe[stage] <= valid_pipe[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (pass_cols_valid) begin
      beat_pipe[0]  <= pass_cols_beat;
      shift_pipe[0] <= pass_cols_shift;
    end
    for (int stage = 1; stage < ACC_STAGES; stage++) begin
      if (valid_pipe[stage-1]) begin
        beat_pipe[stage]  <= beat_pipe[stage-1];
        shift_pipe[stage] <= shift_pipe[stage-1];
      end
    end
  end

  // OPERANDS
  // Multiplier (s, l) feeds slot s of lane l. A 16x16 beat uses it for output row s. An 8x8 beat
  // pairs multipliers s and s + 4 (s < 4) for output row 2s + l / 8, one per input row of the
  // beat, and a 4x4 beat adds multipliers 0, 4, 8 and 12 for output row l / 4. The weights depend
  // only on the kernel, the beat and at most four lane groups, so each slot looks up seven.
  logic signed [ IN_W-1:0] operand_s1[SLOTS][LANES];
  coef_t                   weight_s1 [SLOTS][LANES];

  always_ff @(posedge clk) begin
    if (pass_cols_valid) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        coef_t weight16;
        coef_t weight8[2];
        coef_t weight4[4];
        weight16 = weight(pass_cols_kernel, SIZE_16, 4'(slot), beat_index_s0);
        for (int half = 0; half < 2; half++) begin
          weight8[half] = weight(pass_cols_kernel, SIZE_8, 4'(2 * (slot % 4) + half),
                                 4'({beat_index_s0[2:0], 1'b0} + 4'(slot / 4)));
        end
        for (int quarter = 0; quarter < 4; quarter++) begin
          weight4[quarter] = weight(pass_cols_kernel, SIZE_4, 4'(quarter), 4'(slot / 4));
        end
        for (int lane = 0; lane < LANES; lane++) begin
          case (pass_cols_beat.tu.log2_size_m2)
            SIZE_16: begin
              operand_s1[slot][lane] <= $signed(pass_cols_data[lane]);
              weight_s1[slot][lane]  <= weight16;
            end
            SIZE_8: begin
              operand_s1[slot][lane] <= (slot < 8) ?
                  $signed(pass_cols_data[lane%8+8*(slot/4)]) : '0;
              weight_s1[slot][lane] <= (slot < 8) ? weight8[lane/8] : '0;
            end
            default: begin
              operand_s1[slot][lane] <= (slot % 4 == 0) ?
                  $signed(pass_cols_data[lane%4+slot]) : '0;
              weight_s1[slot][lane] <= (slot % 4 == 0) ? weight4[lane/4] : '0;
            end
          endcase
        end
      end
    end
  end

  // PRODUCTS
  logic signed [PRODUCT_BITS-1:0] products_s2[SLOTS][LANES];

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          products_s2[slot][lane] <= operand_s1[slot][lane] * weight_s1[slot][lane];
        end
      end
    end
  end

  // ROW GROUP SUMS
  logic signed [GROUP_W-1:0] groups_s3[SLOTS][LANES];

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (beat_pipe[1].tu.log2_size_m2 == SIZE_16) begin
            groups_s3[slot][lane] <= GROUP_W'(products_s2[slot][lane]);
          end else if (beat_pipe[1].tu.log2_size_m2 == SIZE_8) begin
            groups_s3[slot][lane] <= (slot < 4) ?
                GROUP_W'(products_s2[slot][lane]) + GROUP_W'(products_s2[slot+4][lane]) : '0;
          end else begin
            groups_s3[slot][lane] <= (slot == 0) ?
                GROUP_W'(products_s2[0][lane]) + GROUP_W'(products_s2[4][lane]) +
                GROUP_W'(products_s2[8][lane]) + GROUP_W'(products_s2[12][lane]) : '0;
          end
        end
      end
    end
  end

  // ACCUMULATE
  // Slot s of the accumulator holds output beat s, so the finished sums move to the hold
  // registers as they are and shift out one beat a cycle while the next TU accumulates. The
  // rounding offset is the starting value.
  acc_t accumulator[SLOTS][LANES];
  acc_t hold       [SLOTS][LANES];
  acc_t total      [SLOTS][LANES];
  acc_t rounding;

  assign rounding = acc_t'(1) <<< (shift_pipe[2] - SHIFT_W'(1));

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        total[slot][lane] = (beat_pipe[2].first ? rounding : accumulator[slot][lane]) +
                            acc_t'(groups_s3[slot][lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) accumulator <= total;
  end

  // READOUT
  logic                        reading;
  logic          [        3:0] read_beat;
  bly_xform_tu_t               hold_tu;
  logic          [SHIFT_W-1:0] hold_shift;
  logic                        capture;

  assign capture = valid_pipe[2] && beat_pipe[2].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_beat <= '0;
    end else if (capture) begin
      reading   <= 1'b1;
      read_beat <= '0;
    end else if (reading) begin
      reading   <= (5'(read_beat) + 5'd1 != xform_beats(hold_tu.log2_size_m2));
      read_beat <= read_beat + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      hold       <= total;
      hold_tu    <= beat_pipe[2].tu;
      hold_shift <= shift_pipe[2];
    end else if (reading) begin
      for (int slot = 0; slot < SLOTS - 1; slot++) hold[slot] <= hold[slot+1];
    end
  end

  // SHIFT AND CLIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cols_pass_valid <= 1'b0;
    else cols_pass_valid <= reading;
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      cols_pass_beat.first <= (read_beat == 4'd0);
      cols_pass_beat.last  <= (5'(read_beat) + 5'd1 == xform_beats(hold_tu.log2_size_m2));
      cols_pass_beat.tu    <= hold_tu;
      for (int lane = 0; lane < LANES; lane++) begin
        acc_t shifted;
        shifted = hold[0][lane] >>> hold_shift;
        if (shifted > acc_t'(OUT_MAX)) cols_pass_data[lane] <= OUT_W'(OUT_MAX);
        else if (shifted < acc_t'(OUT_MIN)) cols_pass_data[lane] <= OUT_W'(OUT_MIN);
        else cols_pass_data[lane] <= OUT_W'(shifted);
      end
    end
  end

endmodule
