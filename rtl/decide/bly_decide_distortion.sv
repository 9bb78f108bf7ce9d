// Squared reconstruction error of every TU, from the parked original and predicted beats.
module bly_decide_distortion
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    input logic       slot_start,
    input bly_depth_e frame_depth,

    input logic                                     residual_park_valid,
    input logic           [BEAT_INDEX_W-1:0]        residual_park_beat,
    input logic           [LANES-1:0][SAMPLE_W-1:0] residual_park_original,
    input logic           [LANES-1:0][SAMPLE_W-1:0] residual_park_pred,

    input logic                                 residual_inverse_valid,
    input logic                                 residual_inverse_last,
    input logic signed [LANES-1:0][RESID_W-1:0] residual_inverse_rows,

    output logic              distortion_cost_valid,
    output logic [DIST_W-1:0] distortion_cost_value
);

  localparam int PARK_W = 2 * LANES * SAMPLE_W;
  localparam int DIFF_W = SAMPLE_W + 1;
  localparam int SQUARE_W = 2 * SAMPLE_W;
  localparam int ROW_ERROR_W = SQUARE_W + 4;

  // BEAT PARK
  // Each beat's original and prediction wait here from the residual read until its inverse
  // transform output, which is the only read of the word.
  logic [BEAT_INDEX_W-1:0] recon_beat;
  logic [LANES-1:0][SAMPLE_W-1:0] park_original;
  logic [LANES-1:0][SAMPLE_W-1:0] park_pred;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recon_beat <= '0;
    end else if (slot_start) begin
      recon_beat <= '0;
    end else if (residual_inverse_valid) begin
      recon_beat <= recon_beat + 1'b1;
    end
  end

  bly_sram_1r1w #(
      .DEPTH(CTU_BEATS),
      .WIDTH(PARK_W)
  ) u_park (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (residual_inverse_valid),
      .read_address (recon_beat),
      .read_data    ({park_original, park_pred}),
      .write_enable (residual_park_valid),
      .write_address(residual_park_beat),
      .write_data   ({residual_park_original, residual_park_pred})
  );

  // RECONSTRUCTION ERROR
  logic [SAMPLE_W-1:0] sample_max;

  assign sample_max = SAMPLE_W'((1 << depth_bits(frame_depth)) - 1);

  logic e0_valid;
  logic e0_last;
  logic signed [LANES-1:0][RESID_W-1:0] e0_residual;
  logic e1_valid;
  logic e1_last;
  logic [LANES-1:0][SAMPLE_W-1:0] e1_recon;
  logic [LANES-1:0][SAMPLE_W-1:0] e1_original;
  logic e2_valid;
  logic e2_last;
  logic signed [LANES-1:0][DIFF_W-1:0] e2_diff;
  logic e3_valid;
  logic e3_last;
  logic [LANES-1:0][SQUARE_W-1:0] e3_square;
  logic e4_valid;
  logic e4_last;
  logic [1:0][ROW_ERROR_W-1:0] e4_half;
  logic e5_valid;
  logic e5_last;
  logic [ROW_ERROR_W-1:0] e5_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid <= 1'b0;
      e1_valid <= 1'b0;
      e2_valid <= 1'b0;
      e3_valid <= 1'b0;
      e4_valid <= 1'b0;
      e5_valid <= 1'b0;
    end else begin
      e0_valid <= residual_inverse_valid;
      e1_valid <= e0_valid;
      e2_valid <= e1_valid;
      e3_valid <= e2_valid;
      e4_valid <= e3_valid;
      e5_valid <= e4_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (residual_inverse_valid) begin
      e0_residual <= residual_inverse_rows;
      e0_last     <= residual_inverse_last;
    end
    if (e0_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [RESID_W+1:0] sum;
        sum = $signed({3'b000, park_pred[lane]}) + (RESID_W + 2)'($signed(e0_residual[lane]));
        if (sum < 0) begin
          e1_recon[lane] <= '0;
        end else if (sum > $signed({3'b000, sample_max})) begin
          e1_recon[lane] <= sample_max;
        end else begin
          e1_recon[lane] <= SAMPLE_W'(sum);
        end
      end
      e1_original <= park_original;
      e1_last     <= e0_last;
    end
    if (e1_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        e2_diff[lane] <=
            DIFF_W'($signed({1'b0, e1_original[lane]}) - $signed({1'b0, e1_recon[lane]}));
      end
      e2_last <= e1_last;
    end
    if (e2_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [SQUARE_W:0] wide;
        wide = (SQUARE_W + 1)'($signed(e2_diff[lane]));
        e3_square[lane] <= SQUARE_W'(wide * wide);
      end
      e3_last <= e2_last;
    end
    if (e3_valid) begin
      for (int half = 0; half < 2; half++) begin
        logic [ROW_ERROR_W-1:0] total;
        total = '0;
        for (int lane = 0; lane < LANES / 2; lane++) begin
          total = total + ROW_ERROR_W'(e3_square[LANES/2*half+lane]);
        end
        e4_half[half] <= total;
      end
      e4_last <= e3_last;
    end
    if (e4_valid) begin
      e5_row  <= e4_half[0] + e4_half[1];
      e5_last <= e4_last;
    end
  end

  // TU ACCUMULATION
  // Accumulation restarts after the last beat of every TU.
  logic accumulate_fresh;
  logic [DIST_W-1:0] tu_distortion;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accumulate_fresh <= 1'b1;
      tu_distortion    <= '0;
    end else if (slot_start) begin
      accumulate_fresh <= 1'b1;
    end else if (e5_valid) begin
      tu_distortion    <= (accumulate_fresh ? '0 : tu_distortion) + DIST_W'(e5_row);
      accumulate_fresh <= e5_last;
    end
  end

  assign distortion_cost_valid = e5_valid && e5_last;
  assign distortion_cost_value = (accumulate_fresh ? '0 : tu_distortion) + DIST_W'(e5_row);

endmodule
