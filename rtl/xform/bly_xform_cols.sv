// One-dimensional transform pass down the rows of a TU, accumulated beat by beat.
module bly_xform_cols
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter bit INVERSE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic                                      pass_cols_valid,
    input bly_xform_beat_t                           pass_cols_beat,
    input bly_kernel_e                               pass_cols_kernel,
    input logic            [SHIFT_W-1:0]             pass_cols_shift,
    input logic signed     [  LANES-1:0][COEF_W-1:0] pass_cols_data,

    output logic                                    cols_pass_valid,
    output bly_xform_beat_t                         cols_pass_beat,
    output logic signed     [LANES-1:0][COEF_W-1:0] cols_pass_data
);

  localparam int ACC_STAGES = 3;  // operands, products, row group sums
  localparam int SLOTS = LANES;
  localparam int SIDEBAND_W = $bits(bly_xform_beat_t) + SHIFT_W;

  typedef logic signed [XFORM_ACC_W-1:0] acc_t;
  typedef logic signed [KERNEL_COEF_W-1:0] coef_t;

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
  logic                             valid_pipe   [ACC_STAGES];
  logic            [SIDEBAND_W-1:0] sideband_pipe[ACC_STAGES];
  bly_xform_beat_t                  beat_pipe    [ACC_STAGES];
  logic            [   SHIFT_W-1:0] shift_pipe   [ACC_STAGES];

  bly_xform_delay #(
      .STAGES(ACC_STAGES),
      .WIDTH (SIDEBAND_W)
  ) u_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (pass_cols_valid),
      .pass_delay_sideband({pass_cols_beat, pass_cols_shift}),
      .delay_pass_valid   (valid_pipe),
      .delay_pass_sideband(sideband_pipe)
  );

  always_comb begin
    for (int stage = 0; stage < ACC_STAGES; stage++) begin
      {beat_pipe[stage], shift_pipe[stage]} = sideband_pipe[stage];
    end
  end

  // OPERANDS
  // Multiplier (s, l) feeds slot s of lane l. A 16x16 beat uses it for output row s. An 8x8 beat
  // pairs multipliers s and s + 4 (s < 4) for output row 2s + l / 8, one per input row of the
  // beat, and a 4x4 beat adds multipliers 0, 4, 8 and 12 for output row l / 4. The weights depend
  // only on the kernel, the beat and at most four lane groups, so each slot looks up seven.
  logic signed [COEF_W-1:0] operand_s1[LANES][SLOTS];
  coef_t                    weight_s1 [LANES][SLOTS];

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
              operand_s1[lane][slot] <= $signed(pass_cols_data[lane]);
              weight_s1[lane][slot]  <= weight16;
            end
            SIZE_8: begin
              operand_s1[lane][slot] <= (slot < 8) ?
                  $signed(pass_cols_data[lane%8+8*(slot/4)]) : '0;
              weight_s1[lane][slot] <= (slot < 8) ? weight8[lane/8] : '0;
            end
            default: begin
              operand_s1[lane][slot] <= (slot % 4 == 0) ?
                  $signed(pass_cols_data[lane%4+slot]) : '0;
              weight_s1[lane][slot] <= (slot % 4 == 0) ? weight4[lane/4] : '0;
            end
          endcase
        end
      end
    end
  end

  // READOUT CONTROL
  logic                        reading;
  logic          [        3:0] read_beat;
  bly_xform_tu_t               hold_tu;
  logic          [SHIFT_W-1:0] hold_shift;
  logic                        capture;
  acc_t                        rounding;

  assign capture  = valid_pipe[2] && beat_pipe[2].last;
  assign rounding = acc_t'(1) <<< (shift_pipe[2] - SHIFT_W'(1));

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
      hold_tu    <= beat_pipe[2].tu;
      hold_shift <= shift_pipe[2];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cols_pass_valid <= 1'b0;
    else cols_pass_valid <= reading;
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      cols_pass_beat.first <= (read_beat == 4'd0);
      cols_pass_beat.last  <= (5'(read_beat) + 5'd1 == xform_beats(hold_tu.log2_size_m2));
      cols_pass_beat.tu    <= hold_tu;
    end
  end

  // LANE COLUMNS
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bly_xform_column u_column (
        .clk                    (clk),
        .cols_column_operand_s1 (operand_s1[lane]),
        .cols_column_weight_s1  (weight_s1[lane]),
        .cols_column_valid_s1   (valid_pipe[0]),
        .cols_column_valid_s2   (valid_pipe[1]),
        .cols_column_size_s2    (beat_pipe[1].tu.log2_size_m2),
        .cols_column_valid_s3   (valid_pipe[2]),
        .cols_column_first_s3   (beat_pipe[2].first),
        .cols_column_rounding_s3(rounding),
        .cols_column_capture    (capture),
        .cols_column_reading    (reading),
        .cols_column_shift      (hold_shift),
        .column_cols_data       (cols_pass_data[lane])
    );
  end

endmodule
