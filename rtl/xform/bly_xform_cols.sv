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

  localparam int ACC_STAGES = 3;  // products, pair sums, quad sums
  localparam int OUT_MAX = (1 << (OUT_W - 1)) - 1;
  localparam int OUT_MIN = -(1 << (OUT_W - 1));
  localparam int HALF = LANES / 2;
  localparam int QUARTER = LANES / 4;

  typedef logic signed [XFORM_ACC_W-1:0] acc_t;

  function automatic logic [3:0] size_mask(input logic [1:0] log2_size_m2);
    return 4'((5'd4 << log2_size_m2) - 5'd1);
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

  // PRODUCTS
  // Product (v, l) weights input lane l, which sits in TU row beat x rows + l / N, for output
  // row v of the same column l mod N.
  acc_t products_s1[LANES][LANES];

  always_ff @(posedge clk) begin
    if (pass_cols_valid) begin
      for (int row = 0; row < LANES; row++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          logic [3:0] input_row;
          logic signed [KERNEL_COEF_W-1:0] coef;
          input_row = 4'((beat_index_s0 << log2_rows_per_beat(pass_cols_beat.tu.log2_size_m2)) +
                         (4'(lane) >> (3'd2 + 3'(pass_cols_beat.tu.log2_size_m2))));
          if (4'(row) > size_mask(pass_cols_beat.tu.log2_size_m2)) coef = '0;
          else if (INVERSE)
            coef = kernel_coef(
              pass_cols_kernel, pass_cols_beat.tu.log2_size_m2, input_row, 4'(row)
            );
          else
            coef = kernel_coef(
              pass_cols_kernel, pass_cols_beat.tu.log2_size_m2, 4'(row), input_row
            );
          products_s1[row][lane] <= acc_t'(coef) * acc_t'($signed(pass_cols_data[lane]));
        end
      end
    end
  end

  // ROW GROUP SUMS
  // An 8x8 beat adds lanes l and l + 8, a 4x4 beat adds all four lanes of a column.
  acc_t pairs_s2[LANES][LANES];
  acc_t quads_s3[LANES][LANES];

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int row = 0; row < LANES; row++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < HALF && beat_pipe[0].tu.log2_size_m2 != SIZE_16) begin
            pairs_s2[row][lane] <= products_s1[row][lane] + products_s1[row][lane+HALF];
          end else begin
            pairs_s2[row][lane] <= products_s1[row][lane];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int row = 0; row < LANES; row++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (lane < QUARTER && beat_pipe[1].tu.log2_size_m2 == SIZE_4) begin
            quads_s3[row][lane] <= pairs_s2[row][lane] + pairs_s2[row][lane+QUARTER];
          end else begin
            quads_s3[row][lane] <= pairs_s2[row][lane];
          end
        end
      end
    end
  end

  // ACCUMULATE
  // The finished sums move to the hold array on the last beat, so the next TU can accumulate
  // while this one is read out.
  acc_t accumulator[LANES][LANES];
  acc_t hold[LANES][LANES];
  acc_t total[LANES][LANES];

  always_comb begin
    for (int row = 0; row < LANES; row++) begin
      for (int column = 0; column < LANES; column++) begin
        total[row][column] = (beat_pipe[2].first ? acc_t'(0) : accumulator[row][column]) +
                             quads_s3[row][column];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) accumulator <= total;
    if (valid_pipe[2] && beat_pipe[2].last) hold <= total;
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
      hold_tu    <= beat_pipe[2].tu;
      hold_shift <= shift_pipe[2];
    end
  end

  // ROUNDING
  logic                          round_valid;
  bly_xform_beat_t               round_beat;
  logic            [SHIFT_W-1:0] round_shift;
  acc_t                          rounded     [LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) round_valid <= 1'b0;
    else round_valid <= reading;
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      round_beat.first <= (read_beat == 4'd0);
      round_beat.last  <= (5'(read_beat) + 5'd1 == xform_beats(hold_tu.log2_size_m2));
      round_beat.tu    <= hold_tu;
      round_shift      <= hold_shift;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [3:0] row;
        logic [3:0] column;
        row = 4'((read_beat << log2_rows_per_beat(hold_tu.log2_size_m2)) +
                 (4'(lane) >> (3'd2 + 3'(hold_tu.log2_size_m2))));
        column = 4'(lane) & size_mask(hold_tu.log2_size_m2);
        rounded[lane] <= hold[row][column] + (acc_t'(1) <<< (hold_shift - SHIFT_W'(1)));
      end
    end
  end

  // SHIFT AND CLIP
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cols_pass_valid <= 1'b0;
    else cols_pass_valid <= round_valid;
  end

  always_ff @(posedge clk) begin
    if (round_valid) begin
      cols_pass_beat <= round_beat;
      for (int lane = 0; lane < LANES; lane++) begin
        acc_t shifted;
        shifted = rounded[lane] >>> round_shift;
        if (shifted > acc_t'(OUT_MAX)) cols_pass_data[lane] <= OUT_W'(OUT_MAX);
        else if (shifted < acc_t'(OUT_MIN)) cols_pass_data[lane] <= OUT_W'(OUT_MIN);
        else cols_pass_data[lane] <= OUT_W'(shifted);
      end
    end
  end

endmodule
