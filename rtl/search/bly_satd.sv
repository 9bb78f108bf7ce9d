// Hadamard absolute sums of four 4x4 blocks or of one 8x8 block per cycle.
module bly_satd
  import bly_pkg::*;
#(
    parameter int TAG_W = 8,
    parameter int RESIDUAL_W = 13,
    parameter int SUM_W = 24
) (
    input logic clk,
    input logic rst_n,

    // residual of an 8x8 region as four 4x4 quadrants [0 1; 2 3], raster inside each
    input logic                                          stage_satd_valid,
    input logic                                          stage_satd_size8,
    input logic        [TAG_W-1:0]                       stage_satd_tag,
    input logic signed [      3:0][15:0][RESIDUAL_W-1:0] stage_satd_residual,

    // per-quadrant sums: the 4x4 transform of each quadrant, or its part of the 8x8 transform
    output logic                        satd_stage_valid,
    output logic [TAG_W-1:0]            satd_stage_tag,
    output logic [      3:0][SUM_W-1:0] satd_stage_sum,
    output logic [      3:0][SUM_W-1:0] satd_stage_dc      // |coefficient (0, 0)| of each 4x4
);

  localparam int H4_W = RESIDUAL_W + 4;
  localparam int H8_W = H4_W + 2;
  localparam int HALF_SUM_W = H8_W + 2;
  localparam int PIPE_STAGES = 5;

  typedef logic signed [3:0][15:0][H4_W-1:0] h4_block_t;
  typedef logic [3:0][15:0][H8_W-1:0] abs_block_t;

  function automatic logic [H8_W-1:0] magnitude(input logic signed [H8_W-1:0] value);
    return value < 0 ? H8_W'(-value) : H8_W'(value);
  endfunction

  // CONTROL PIPELINE
  logic [PIPE_STAGES-1:0] valid_pipe;
  logic [PIPE_STAGES-1:0][TAG_W-1:0] tag_pipe;
  logic [PIPE_STAGES-1:0] size8_pipe;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[PIPE_STAGES-2:0], stage_satd_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (stage_satd_valid) begin
      tag_pipe[0]   <= stage_satd_tag;
      size8_pipe[0] <= stage_satd_size8;
    end
    for (int stage = 1; stage < PIPE_STAGES; stage++) begin
      if (valid_pipe[stage-1]) begin
        tag_pipe[stage]   <= tag_pipe[stage-1];
        size8_pipe[stage] <= size8_pipe[stage-1];
      end
    end
  end

  // ROW TRANSFORMS
  h4_block_t row_h4_s1;

  always_ff @(posedge clk) begin
    if (stage_satd_valid) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        for (int row = 0; row < 4; row++) begin
          logic signed [H4_W-1:0] a0, a1, a2, a3;
          a0 = H4_W'($signed(stage_satd_residual[quadrant][4*row]));
          a1 = H4_W'($signed(stage_satd_residual[quadrant][4*row+1]));
          a2 = H4_W'($signed(stage_satd_residual[quadrant][4*row+2]));
          a3 = H4_W'($signed(stage_satd_residual[quadrant][4*row+3]));
          row_h4_s1[quadrant][4*row]   <= (a0 + a1) + (a2 + a3);
          row_h4_s1[quadrant][4*row+1] <= (a0 - a1) + (a2 - a3);
          row_h4_s1[quadrant][4*row+2] <= (a0 + a1) - (a2 + a3);
          row_h4_s1[quadrant][4*row+3] <= (a0 - a1) - (a2 - a3);
        end
      end
    end
  end

  // COLUMN TRANSFORMS
  h4_block_t col_h4_s2;

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        for (int col = 0; col < 4; col++) begin
          logic signed [H4_W-1:0] a0, a1, a2, a3;
          a0 = $signed(row_h4_s1[quadrant][col]);
          a1 = $signed(row_h4_s1[quadrant][4+col]);
          a2 = $signed(row_h4_s1[quadrant][8+col]);
          a3 = $signed(row_h4_s1[quadrant][12+col]);
          col_h4_s2[quadrant][col]    <= (a0 + a1) + (a2 + a3);
          col_h4_s2[quadrant][4+col]  <= (a0 - a1) + (a2 - a3);
          col_h4_s2[quadrant][8+col]  <= (a0 + a1) - (a2 + a3);
          col_h4_s2[quadrant][12+col] <= (a0 - a1) - (a2 - a3);
        end
      end
    end
  end

  // 8X8 BUTTERFLY AND MAGNITUDES
  abs_block_t magnitude_s3;
  logic [3:0][H4_W-1:0] dc_s3;

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      for (int index = 0; index < 16; index++) begin
        logic signed [H8_W-1:0] t0, t1, t2, t3;
        t0 = H8_W'($signed(col_h4_s2[0][index]));
        t1 = H8_W'($signed(col_h4_s2[1][index]));
        t2 = H8_W'($signed(col_h4_s2[2][index]));
        t3 = H8_W'($signed(col_h4_s2[3][index]));
        if (size8_pipe[1]) begin
          magnitude_s3[0][index] <= magnitude((t0 + t1) + (t2 + t3));
          magnitude_s3[1][index] <= magnitude((t0 - t1) + (t2 - t3));
          magnitude_s3[2][index] <= magnitude((t0 + t1) - (t2 + t3));
          magnitude_s3[3][index] <= magnitude((t0 - t1) - (t2 - t3));
        end else begin
          magnitude_s3[0][index] <= magnitude(t0);
          magnitude_s3[1][index] <= magnitude(t1);
          magnitude_s3[2][index] <= magnitude(t2);
          magnitude_s3[3][index] <= magnitude(t3);
        end
      end
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        dc_s3[quadrant] <= H4_W'(magnitude(H8_W'($signed(col_h4_s2[quadrant][0]))));
      end
    end
  end

  // PARTIAL SUMS
  logic [3:0][1:0][HALF_SUM_W-1:0] half_sum_s4;
  logic [3:0][H4_W-1:0] dc_s4;

  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        for (int half = 0; half < 2; half++) begin
          logic [HALF_SUM_W-1:0] total;
          total = '0;
          for (int index = 0; index < 8; index++) begin
            total = total + HALF_SUM_W'(magnitude_s3[quadrant][8*half+index]);
          end
          half_sum_s4[quadrant][half] <= total;
        end
      end
      dc_s4 <= dc_s3;
    end
  end

  // QUADRANT SUMS
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        satd_stage_sum[quadrant] <= SUM_W'(half_sum_s4[quadrant][0]) +
            SUM_W'(half_sum_s4[quadrant][1]);
        satd_stage_dc[quadrant] <= SUM_W'(dc_s4[quadrant]);
      end
    end
  end

  assign satd_stage_valid = valid_pipe[4];
  assign satd_stage_tag   = tag_pipe[4];

endmodule
