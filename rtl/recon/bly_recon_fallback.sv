// Fallback lane of reconstruct: DC offsets per 8x8 block and the flat reconstruction.
module bly_recon_fallback
  import bly_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   top_fallback_busy,
    input  logic            [    SLOT_COUNT_W-1:0] top_fallback_count,
    input  bly_depth_e                             top_fallback_depth,
    input  logic                                   top_fallback_chroma_420,
    input  logic                                   top_fallback_above_available,
    input  logic                                   top_fallback_left_available,
    output logic                                   fallback_top_read,
    output bly_plane_addr_t                        fallback_top_addr,
    input  beat_samples_t                          top_fallback_original,
    input  bly_above_t                             nbr_recon_above,
    input  bly_sample_t     [        CTU_SIZE-1:0] top_fallback_left_luma,
    input  bly_sample_t     [ CTU_CHROMA_SIZE-1:0] top_fallback_left_cb,
    input  bly_sample_t     [ CTU_CHROMA_SIZE-1:0] top_fallback_left_cr,
    output logic                                   recon_ec_fallback_valid,
    output bly_fallback_t                          recon_ec_fallback,
    output bly_sample_t     [FALLBACK_OFFSETS-1:0] fallback_top_flat
);

  // SCHEDULE
  localparam int EDGE_COUNT = NBR_READY_COUNT;
  localparam int DC_COUNT = EDGE_COUNT + 1;
  localparam int SUMS_COUNT = FALLBACK_READ_ROWS + PLANE_READ_LATENCY + 1;  // block sums final
  localparam int MEAN_COUNT = SUMS_COUNT;
  localparam int QUANT_COUNT = MEAN_COUNT + 1;
  localparam int FLAT_COUNT = MEAN_COUNT + 2;

  // WIDTHS
  localparam int HALF_ROW = PLANE_LANES / 2;
  localparam int ROW_SUM_W = SAMPLE_W + 3;
  localparam int BLOCK_SUM_W = SAMPLE_W + 6;
  localparam int EDGE_SUM_W = SAMPLE_W + 5;
  localparam int DIFF_W = SAMPLE_W + 2;
  localparam int FLAT_SUM_W = SAMPLE_W + 3;
  localparam int LUMA_BLOCKS = 4;
  localparam int CB_BLOCK = 4;
  localparam int CR_BLOCK = 5;

  typedef logic [ROW_SUM_W-1:0] row_sum_t;
  typedef logic [BLOCK_SUM_W-1:0] block_sum_t;
  typedef logic [EDGE_SUM_W-1:0] edge_sum_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [FALLBACK_OFFSET_W-1:0] offset_t;

  // Offset step as a shift per bit depth, with a half-step rounding offset.
  function automatic int unsigned offset_shift(input bly_depth_e depth);
    case (depth)
      DEPTH_10: return 3;
      DEPTH_12: return 5;
      default:  return 1;
    endcase
  endfunction

  function automatic bly_sample_t sample_mid(input bly_depth_e depth);
    case (depth)
      DEPTH_10: return bly_sample_t'(512);
      DEPTH_12: return bly_sample_t'(2048);
      default:  return bly_sample_t'(128);
    endcase
  endfunction

  // DC of one component after substitution of a missing side by the first sample of the other.
  function automatic bly_sample_t dc_value(
      input edge_sum_t above_sum, input edge_sum_t left_sum, input bly_sample_t above_first,
      input bly_sample_t left_first, input logic above_ok, input logic left_ok, input int log2_size,
      input bly_depth_e depth);
    logic [EDGE_SUM_W:0] total;
    if (!above_ok && !left_ok) return sample_mid(depth);
    if (above_ok && left_ok) total = (EDGE_SUM_W + 1)'(above_sum) + (EDGE_SUM_W + 1)'(left_sum);
    else if (above_ok)
      total = (EDGE_SUM_W + 1)'(above_sum) + ((EDGE_SUM_W + 1)'(above_first) << log2_size);
    else total = (EDGE_SUM_W + 1)'(left_sum) + ((EDGE_SUM_W + 1)'(left_first) << log2_size);
    total = total + (EDGE_SUM_W + 1)'(1 << log2_size);
    return bly_sample_t'(total >> (log2_size + 1));
  endfunction

  // COPY READS
  // Rows 0 to 23 of the entry are read at counts 0 to 23, before any other reader of the copy
  // starts. A row holds one row of two luma blocks or of the Cb and Cr blocks.
  logic                   read_valid[PLANE_READ_LATENCY];
  logic [PLANE_ROW_W-1:0] read_row  [PLANE_READ_LATENCY];

  assign fallback_top_read = top_fallback_busy &&
      (top_fallback_count < SLOT_COUNT_W'(FALLBACK_READ_ROWS));
  assign fallback_top_addr = '{shape: PLANE_ROW, y: PLANE_ROW_W'(top_fallback_count), x: 4'd0};

  bly_xform_delay #(
      .STAGES(PLANE_READ_LATENCY),
      .WIDTH (PLANE_ROW_W)
  ) u_read_delay (
      .clk                (clk),
      .rst_n              (rst_n),
      .pass_delay_valid   (fallback_top_read),
      .pass_delay_sideband(fallback_top_addr.y),
      .delay_pass_valid   (read_valid),
      .delay_pass_sideband(read_row)
  );

  // ROW SUMS
  logic                              row_valid_s1;
  logic       [     PLANE_ROW_W-1:0] row_s1;
  row_sum_t   [                 1:0] row_sum_s1;  // left and right half of the row
  block_sum_t [FALLBACK_OFFSETS-1:0] block_sum_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_valid_s1 <= 1'b0;
    else row_valid_s1 <= read_valid[PLANE_READ_LATENCY-1];
  end

  always_ff @(posedge clk) begin
    if (read_valid[PLANE_READ_LATENCY-1]) begin
      for (int half = 0; half < 2; half++) begin
        row_sum_t sum;
        sum = '0;
        for (int lane = 0; lane < HALF_ROW; lane++) begin
          sum = sum + row_sum_t'(top_fallback_original[half*HALF_ROW+lane]);
        end
        row_sum_s1[half] <= sum;
      end
      row_s1 <= read_row[PLANE_READ_LATENCY-1];
    end
  end

  // BLOCK SUMS
  // Luma blocks are numbered in z-order, so row y feeds blocks 2 (y div 8) and 2 (y div 8) + 1,
  // and a chroma row feeds Cb and Cr.
  always_ff @(posedge clk) begin
    if (row_valid_s1) begin
      for (int half = 0; half < 2; half++) begin
        int block;
        block = (row_s1 >= PLANE_ROW_W'(PLANE_CHROMA_ROW)) ? CB_BLOCK + half
                                                          : 2 * int'(row_s1[3]) + half;
        if (row_s1[2:0] == 3'd0) block_sum_s2[block] <= block_sum_t'(row_sum_s1[half]);
        else block_sum_s2[block] <= block_sum_s2[block] + block_sum_t'(row_sum_s1[half]);
      end
    end
  end

  // EDGE SUMS AT THE ROW ABOVE
  edge_sum_t   luma_above_sum;
  edge_sum_t   luma_left_sum;
  edge_sum_t   cb_above_sum;
  edge_sum_t   cb_left_sum;
  edge_sum_t   cr_above_sum;
  edge_sum_t   cr_left_sum;
  edge_sum_t   luma_above_sum_s1;
  edge_sum_t   luma_left_sum_s1;
  edge_sum_t   cb_above_sum_s1;
  edge_sum_t   cb_left_sum_s1;
  edge_sum_t   cr_above_sum_s1;
  edge_sum_t   cr_left_sum_s1;
  bly_sample_t luma_above_first_s1;
  bly_sample_t luma_left_first_s1;
  bly_sample_t cb_above_first_s1;
  bly_sample_t cb_left_first_s1;
  bly_sample_t cr_above_first_s1;
  bly_sample_t cr_left_first_s1;
  logic        edge_enable;
  logic        dc_enable;

  assign edge_enable = top_fallback_busy && (top_fallback_count == SLOT_COUNT_W'(EDGE_COUNT));
  assign dc_enable   = top_fallback_busy && (top_fallback_count == SLOT_COUNT_W'(DC_COUNT));

  always_comb begin
    luma_above_sum = '0;
    luma_left_sum  = '0;
    for (int i = 0; i < CTU_SIZE; i++) begin
      luma_above_sum = luma_above_sum + edge_sum_t'(nbr_recon_above.luma[CTU_SIZE+i]);
      luma_left_sum  = luma_left_sum + edge_sum_t'(top_fallback_left_luma[i]);
    end
    cb_above_sum = '0;
    cb_left_sum  = '0;
    cr_above_sum = '0;
    cr_left_sum  = '0;
    for (int i = 0; i < CTU_CHROMA_SIZE; i++) begin
      cb_above_sum = cb_above_sum + edge_sum_t'(nbr_recon_above.cb[CTU_CHROMA_SIZE+i]);
      cb_left_sum  = cb_left_sum + edge_sum_t'(top_fallback_left_cb[i]);
      cr_above_sum = cr_above_sum + edge_sum_t'(nbr_recon_above.cr[CTU_CHROMA_SIZE+i]);
      cr_left_sum  = cr_left_sum + edge_sum_t'(top_fallback_left_cr[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (edge_enable) begin
      luma_above_sum_s1   <= luma_above_sum;
      luma_left_sum_s1    <= luma_left_sum;
      cb_above_sum_s1     <= cb_above_sum;
      cb_left_sum_s1      <= cb_left_sum;
      cr_above_sum_s1     <= cr_above_sum;
      cr_left_sum_s1      <= cr_left_sum;
      luma_above_first_s1 <= nbr_recon_above.luma[CTU_SIZE];
      luma_left_first_s1  <= top_fallback_left_luma[0];
      cb_above_first_s1   <= nbr_recon_above.cb[CTU_CHROMA_SIZE];
      cb_left_first_s1    <= top_fallback_left_cb[0];
      cr_above_first_s1   <= nbr_recon_above.cr[CTU_CHROMA_SIZE];
      cr_left_first_s1    <= top_fallback_left_cr[0];
    end
  end

  // DC PREDICTIONS
  bly_sample_t                        luma_dc;
  bly_sample_t                        cb_dc;
  bly_sample_t                        cr_dc;
  bly_sample_t [FALLBACK_OFFSETS-1:0] dc_s2;

  assign luma_dc = dc_value(
      luma_above_sum_s1,
      luma_left_sum_s1,
      luma_above_first_s1,
      luma_left_first_s1,
      top_fallback_above_available,
      top_fallback_left_available,
      $clog2(
          CTU_SIZE
      ),
      top_fallback_depth
  );
  assign cb_dc = dc_value(
      cb_above_sum_s1,
      cb_left_sum_s1,
      cb_above_first_s1,
      cb_left_first_s1,
      top_fallback_above_available,
      top_fallback_left_available,
      $clog2(
          CTU_CHROMA_SIZE
      ),
      top_fallback_depth
  );
  assign cr_dc = dc_value(
      cr_above_sum_s1,
      cr_left_sum_s1,
      cr_above_first_s1,
      cr_left_first_s1,
      top_fallback_above_available,
      top_fallback_left_available,
      $clog2(
          CTU_CHROMA_SIZE
      ),
      top_fallback_depth
  );

  always_ff @(posedge clk) begin
    if (dc_enable) begin
      for (int block = 0; block < LUMA_BLOCKS; block++) dc_s2[block] <= luma_dc;
      dc_s2[CB_BLOCK] <= cb_dc;
      dc_s2[CR_BLOCK] <= cr_dc;
    end
  end

  // OFFSETS
  diff_t   [FALLBACK_OFFSETS-1:0] diff_s3;
  offset_t [FALLBACK_OFFSETS-1:0] offset_s4;
  logic                           mean_enable;
  logic                           quant_enable;
  logic                           flat_enable;

  assign mean_enable  = top_fallback_busy && (top_fallback_count == SLOT_COUNT_W'(MEAN_COUNT));
  assign quant_enable = top_fallback_busy && (top_fallback_count == SLOT_COUNT_W'(QUANT_COUNT));
  assign flat_enable  = top_fallback_busy && (top_fallback_count == SLOT_COUNT_W'(FLAT_COUNT));

  always_ff @(posedge clk) begin
    if (mean_enable) begin
      for (int block = 0; block < FALLBACK_OFFSETS; block++) begin
        diff_s3[block] <= diff_t'((block_sum_s2[block] + BLOCK_SUM_W'(32)) >> 6) -
            diff_t'(dc_s2[block]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (quant_enable) begin
      for (int block = 0; block < FALLBACK_OFFSETS; block++) begin
        diff_t   magnitude;
        offset_t rounded;
        magnitude = diff_s3[block][DIFF_W-1] ? -diff_s3[block] : diff_s3[block];
        rounded = offset_t'((magnitude + diff_t'(1 << (offset_shift(top_fallback_depth) - 1))) >>>
                            offset_shift(top_fallback_depth));
        if (block >= CB_BLOCK && !top_fallback_chroma_420) offset_s4[block] <= '0;
        else if (diff_s3[block][DIFF_W-1]) offset_s4[block] <= -offset_t'(rounded);
        else offset_s4[block] <= offset_t'(rounded);
      end
    end
  end

  // FLAT RECONSTRUCTION
  always_ff @(posedge clk) begin
    if (flat_enable) begin
      for (int block = 0; block < FALLBACK_OFFSETS; block++) begin
        logic signed [FLAT_SUM_W-1:0] flat;
        flat = FLAT_SUM_W'(dc_s2[block]) +
            (FLAT_SUM_W'(offset_s4[block]) <<< offset_shift(top_fallback_depth));
        if (flat < 0) fallback_top_flat[block] <= '0;
        else if (flat > FLAT_SUM_W'(depth_max(top_fallback_depth)))
          fallback_top_flat[block] <= depth_max(top_fallback_depth);
        else fallback_top_flat[block] <= bly_sample_t'(flat);
      end
    end
  end

  // RECORD TO THE BINARIZER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recon_ec_fallback_valid <= 1'b0;
    end else begin
      recon_ec_fallback_valid <= top_fallback_busy &&
          (top_fallback_count == SLOT_COUNT_W'(FALLBACK_COUNT - 1));
    end
  end

  always_comb begin
    for (int block = 0; block < FALLBACK_OFFSETS; block++) begin
      recon_ec_fallback.offset[block] = offset_s4[block];
    end
  end

endmodule
