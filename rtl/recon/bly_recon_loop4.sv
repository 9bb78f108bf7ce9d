// Dedicated 4x4 loop of the luma lane, from reference gather to the rebuilt block.
module bly_recon_loop4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic luma_loop_issue,
    input bly_recon_tu_t luma_loop_tu,
    input bly_token_t luma_loop_token,
    input bly_depth_e luma_loop_depth,
    input logic luma_loop_dq_en,
    input bly_trellis_rates_t luma_loop_rates,  // 4x4 luma table of the CTU
    input bly_sample_t [LOOP4_REFS-1:0] luma_loop_above,  // from (x0, y0 - 1)
    input bly_sample_t [LOOP4_REFS-1:0] luma_loop_left,  // from (x0 - 1, y0)
    input bly_sample_t luma_loop_corner,
    input beat_samples_t luma_loop_original,  // cycle 2
    output logic loop_luma_busy,
    output bly_recon_tu_t loop_luma_tu,
    output logic loop_luma_write_valid,
    output bly_sample_t [BLOCK4_SAMPLES-1:0] loop_luma_write_samples,
    output logic loop_luma_level_valid,
    output logic [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] loop_luma_level,
    output logic loop_luma_done
);

  localparam int DC_SUM_W = SAMPLE_W + 4;
  localparam int PRED_SUM_W = SAMPLE_W + 3;
  localparam int QUANT_SCALE_W = 15;
  localparam int QUANT_SHIFT_W = 5;
  localparam int QUANT_PRODUCT_W = 32;
  localparam int DEQUANT_SCALE_W = 7;
  localparam int DEQUANT_PRODUCT_W = LEVEL_W + DEQUANT_SCALE_W + 1;
  localparam int DEQUANT_WIDE_W = DEQUANT_PRODUCT_W + 12;
  localparam int LEVEL_MAX = 32767;
  localparam int COEF_MAX = 32767;
  localparam int RECON_SUM_W = COEF_W + 2;

  typedef logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] coef_block_t;
  typedef logic [QUANT_PRODUCT_W-1:0] quant_product_t;
  typedef logic signed [DEQUANT_WIDE_W-1:0] dequant_wide_t;

  // BLOCK RECORD
  // The loop closes before the next 4x4 window opens, so one block is in flight at a time and its
  // own values are held once, from issue to the write of its reconstruction.
  bly_recon_tu_t                       tu;
  bly_depth_e                          depth;
  logic                                dependent;
  logic          [  QUANT_SCALE_W-1:0] quant_scale;
  logic          [  QUANT_SHIFT_W-1:0] quant_shift;
  logic          [QUANT_PRODUCT_W-1:0] quant_offset;
  logic          [DEQUANT_SCALE_W-1:0] dequant_scale;
  logic                                dequant_left;  // QP / 6 at least the dequant shift
  logic          [        SHIFT_W-1:0] dequant_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dependent <= 1'b0;
    end else if (luma_loop_issue) begin
      dependent <= luma_loop_dq_en;
    end
  end

  always_ff @(posedge clk) begin
    if (luma_loop_issue) begin
      logic [3:0] qp_exponent;
      logic [3:0] scale_shift;
      logic [5:0] shift;
      qp_exponent = qp_div6(luma_loop_token.qp);
      scale_shift = fwd_shift_first(luma_loop_depth, SIZE_4);  // bd + n - 9 at n = 2
      shift       = 6'd27 + 6'(qp_exponent) - 6'(depth_bits(luma_loop_depth));
      tu <= luma_loop_tu;
      depth <= luma_loop_depth;
      quant_scale <= QUANT_SCALE[qp_mod6(luma_loop_token.qp)];
      quant_shift <= QUANT_SHIFT_W'(shift);
      quant_offset <= QUANT_PRODUCT_W'(QUANT_ROUND_NUM) << (shift - 6'(QUANT_ROUND_SHIFT));
      dequant_scale <= DEQUANT_SCALE[qp_mod6(luma_loop_token.qp)];
      dequant_left <= (qp_exponent >= scale_shift);
      dequant_shift <= (qp_exponent >= scale_shift) ? qp_exponent - scale_shift
                                                    : scale_shift - qp_exponent;
    end
  end

  assign loop_luma_tu = tu;

  // VALID CHAIN
  logic valid_s1;
  logic valid_s2;
  logic valid_s4;
  logic valid_s6;
  logic valid_s7;
  logic valid_s8;
  logic valid_s9;
  logic valid_s10;
  logic valid_s11;
  logic valid_s12;
  logic valid_s13;
  logic valid_s14;
  logic valid_s15;
  logic valid_s17;
  logic valid_s19;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1       <= 1'b0;
      valid_s2       <= 1'b0;
      valid_s7       <= 1'b0;
      valid_s8       <= 1'b0;
      valid_s9       <= 1'b0;
      valid_s10      <= 1'b0;
      valid_s11      <= 1'b0;
      valid_s12      <= 1'b0;
      valid_s13      <= 1'b0;
      valid_s14      <= 1'b0;
      valid_s15      <= 1'b0;
      loop_luma_busy <= 1'b0;
    end else begin
      valid_s1  <= luma_loop_issue;
      valid_s2  <= valid_s1;
      valid_s7  <= valid_s6;
      valid_s8  <= valid_s7;
      valid_s9  <= valid_s8;
      valid_s10 <= valid_s9;
      valid_s11 <= valid_s10;
      valid_s12 <= valid_s11;
      valid_s13 <= valid_s12;
      valid_s14 <= valid_s13;
      valid_s15 <= valid_s14;
      if (luma_loop_issue) loop_luma_busy <= 1'b1;
      else if (valid_s19) loop_luma_busy <= 1'b0;
    end
  end

  // REFERENCE GATHER
  // DC needs the near run of each side, and the first sample of each far run feeds substitution.
  // The lane hands over the samples, and the loop decides their availability.
  logic [1:0] gather_above_ok;  // near run, far run
  logic [1:0] gather_left_ok;
  logic       gather_corner_ok;

  always_comb begin
    logic [1:0] block_x;
    logic [1:0] block_y;
    logic [BLOCK4_INDEX_W-1:0] own;
    block_x = luma_loop_tu.x0[3:2];
    block_y = luma_loop_tu.y0[3:2];
    own     = block4_z(block_x, block_y);

    if (block_y == '0) begin
      gather_above_ok[0] = luma_loop_token.above_available;
      gather_above_ok[1] = luma_loop_token.above_available &&
          ((block_x != 2'd3) || !luma_loop_token.last_col);
    end else begin
      gather_above_ok[0] = 1'b1;
      gather_above_ok[1] = (block_x != 2'd3) && (block4_z(block_x + 2'd1, block_y - 2'd1) < own);
    end

    if (block_x == '0) begin
      gather_left_ok[0] = luma_loop_token.left_available;
      gather_left_ok[1] = luma_loop_token.left_available && (block_y != 2'd3);
    end else begin
      gather_left_ok[0] = 1'b1;
      gather_left_ok[1] = (block_y != 2'd3) && (block4_z(block_x - 2'd1, block_y + 2'd1) < own);
    end

    if (block_x == '0 && block_y == '0) begin
      gather_corner_ok = luma_loop_token.above_available && luma_loop_token.left_available;
    end else if (block_x == '0) begin
      gather_corner_ok = luma_loop_token.left_available;
    end else if (block_y == '0) begin
      gather_corner_ok = luma_loop_token.above_available;
    end else begin
      gather_corner_ok = 1'b1;
    end
  end

  // SUBSTITUTION AND DC SUM
  // Every unavailable run takes the last sample visited before it, from the bottom of the left
  // column to the end of the row above, so a missing far-left run takes the first sample found.
  bly_sample_t [BLOCK4_SIZE-1:0] substitute_above;
  bly_sample_t [BLOCK4_SIZE-1:0] substitute_left;
  logic        [   DC_SUM_W-1:0] dc_sum;

  always_comb begin
    bly_sample_t first;
    bly_sample_t far_left;
    bly_sample_t corner;
    if (gather_left_ok[0]) first = luma_loop_left[BLOCK4_SIZE-1];
    else if (gather_corner_ok) first = luma_loop_corner;
    else if (gather_above_ok[0]) first = luma_loop_above[0];
    else if (gather_above_ok[1]) first = luma_loop_above[BLOCK4_SIZE];
    else first = bly_sample_t'(1) << (depth_bits(luma_loop_depth) - 4'd1);

    far_left = gather_left_ok[1] ? luma_loop_left[BLOCK4_SIZE] : first;
    for (int i = 0; i < BLOCK4_SIZE; i++) begin
      substitute_left[i] = gather_left_ok[0] ? luma_loop_left[i] : far_left;
    end
    corner = gather_corner_ok ? luma_loop_corner : substitute_left[0];
    for (int i = 0; i < BLOCK4_SIZE; i++) begin
      substitute_above[i] = gather_above_ok[0] ? luma_loop_above[i] : corner;
    end

    dc_sum = DC_SUM_W'(BLOCK4_SIZE);
    for (int i = 0; i < BLOCK4_SIZE; i++) begin
      dc_sum = dc_sum + DC_SUM_W'(substitute_above[i]) + DC_SUM_W'(substitute_left[i]);
    end
  end

  bly_sample_t [BLOCK4_SIZE-1:0] above_s1;
  bly_sample_t [BLOCK4_SIZE-1:0] left_s1;
  bly_sample_t                   dc_s1;

  always_ff @(posedge clk) begin
    if (luma_loop_issue) begin
      above_s1 <= substitute_above;
      left_s1  <= substitute_left;
      dc_s1    <= bly_sample_t'(dc_sum >> 3);
    end
  end

  // PREDICTION
  // Only DC is predicted in this release, so the luma mode in the TU record is not decoded yet.
  // The prediction is parked in the loop until the residual returns. Its row butterflies are
  // taken off those of the original in the first forward pass, which never forms the residual.
  bly_sample_t [BLOCK4_SAMPLES-1:0] prediction;
  bly_sample_t [BLOCK4_SAMPLES-1:0] parked_s2;
  logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][RESID_W:0] butterflies_s2;

  always_comb begin
    logic [PRED_SUM_W-1:0] dc_times3;
    dc_times3 = PRED_SUM_W'(dc_s1) + (PRED_SUM_W'(dc_s1) << 1);
    prediction = {BLOCK4_SAMPLES{dc_s1}};
    prediction[0] = bly_sample_t'((PRED_SUM_W'(left_s1[0]) + (PRED_SUM_W'(dc_s1) << 1) +
                                   PRED_SUM_W'(above_s1[0]) + PRED_SUM_W'(2)) >> 2);
    for (int i = 1; i < BLOCK4_SIZE; i++) begin
      prediction[i] = bly_sample_t'((PRED_SUM_W'(above_s1[i]) + dc_times3 + PRED_SUM_W'(2)) >> 2);
      prediction[i*BLOCK4_SIZE] =
          bly_sample_t'((PRED_SUM_W'(left_s1[i]) + dc_times3 + PRED_SUM_W'(2)) >> 2);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      parked_s2 <= prediction;
      for (int y = 0; y < BLOCK4_SIZE; y++) begin
        logic signed [RESID_W:0] p0, p1, p2, p3;
        p0 = $signed({2'b0, prediction[y*BLOCK4_SIZE]});
        p1 = $signed({2'b0, prediction[y*BLOCK4_SIZE+1]});
        p2 = $signed({2'b0, prediction[y*BLOCK4_SIZE+2]});
        p3 = $signed({2'b0, prediction[y*BLOCK4_SIZE+3]});
        butterflies_s2[y][0] <= p0 + p3;
        butterflies_s2[y][1] <= p1 + p2;
        butterflies_s2[y][2] <= p0 - p3;
        butterflies_s2[y][3] <= p1 - p2;
      end
    end
  end

  // FORWARD TRANSFORM
  coef_block_t row_coef;
  coef_block_t column_input;
  coef_block_t column_coef;
  logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][RESID_W-1:0] original_rows;

  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int x = 0; x < BLOCK4_SIZE; x++) begin
        original_rows[y][x] = RESID_W'(luma_loop_original[y*BLOCK4_SIZE+x]);
      end
    end
  end

  bly_recon_fdct4 #(
      .IN_W(RESID_W)
  ) u_fdct_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .loop_fdct_valid  (valid_s2),
      .loop_fdct_shift  (fwd_shift_first(depth, SIZE_4)),
      .loop_fdct_samples(original_rows),
      .loop_fdct_less   (butterflies_s2),
      .fdct_loop_valid  (valid_s4),
      .fdct_loop_coef   (row_coef)
  );

  always_comb begin
    for (int k = 0; k < BLOCK4_SIZE; k++) begin
      for (int y = 0; y < BLOCK4_SIZE; y++) column_input[k][y] = row_coef[y][k];
    end
  end

  bly_recon_fdct4 #(
      .IN_W(COEF_W)
  ) u_fdct_columns (
      .clk              (clk),
      .rst_n            (rst_n),
      .loop_fdct_valid  (valid_s4),
      .loop_fdct_shift  (fwd_shift_second(SIZE_4)),
      .loop_fdct_samples(column_input),
      .loop_fdct_less   ('0),
      .fdct_loop_valid  (valid_s6),
      .fdct_loop_coef   (column_coef)
  );

  // Lanes are in raster order of the coefficients, vertical frequency first.
  logic signed [BLOCK4_SAMPLES-1:0][COEF_W-1:0] coef_lanes;

  always_comb begin
    for (int v = 0; v < BLOCK4_SIZE; v++) begin
      for (int u = 0; u < BLOCK4_SIZE; u++) coef_lanes[v*BLOCK4_SIZE+u] = column_coef[u][v];
    end
  end

  // TRELLIS
  logic                                          trellis_valid;
  logic signed [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] trellis_level;
  logic signed [BLOCK4_SAMPLES-1:0][ COEF_W-1:0] trellis_coef;

  bly_recon_trellis4 u_trellis (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_trellis_issue(luma_loop_issue),
      .loop_trellis_qp   (luma_loop_token.qp),
      .loop_trellis_depth(luma_loop_depth),
      .loop_trellis_rates(luma_loop_rates),
      .loop_trellis_valid(valid_s6 && dependent),
      .loop_trellis_coef (coef_lanes),
      .trellis_loop_valid(trellis_valid),
      .trellis_loop_level(trellis_level),
      .trellis_loop_coef (trellis_coef)
  );

  // SCALAR QUANTIZATION
  logic           [BLOCK4_SAMPLES-1:0][ COEF_W-1:0] magnitude_s7;
  logic           [BLOCK4_SAMPLES-1:0]              negative_s7;
  logic           [BLOCK4_SAMPLES-1:0]              negative_s8;
  logic           [BLOCK4_SAMPLES-1:0]              negative_s9;
  quant_product_t [BLOCK4_SAMPLES-1:0]              product_s8;
  quant_product_t [BLOCK4_SAMPLES-1:0]              rounded_s9;
  logic           [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] level_s10;

  always_ff @(posedge clk) begin
    if (valid_s6 && !dependent) begin
      for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
        negative_s7[lane] <= coef_lanes[lane][COEF_W-1];
        magnitude_s7[lane] <= coef_lanes[lane][COEF_W-1] ? COEF_W'(-coef_lanes[lane])
                                                         : COEF_W'(coef_lanes[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s7 && !dependent) begin
      for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
        product_s8[lane] <= quant_product_t'(magnitude_s7[lane] * quant_scale);
      end
      negative_s8 <= negative_s7;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s8 && !dependent) begin
      for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
        rounded_s9[lane] <= product_s8[lane] + quant_offset;
      end
      negative_s9 <= negative_s8;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s9 && !dependent) begin
      for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
        logic [QUANT_PRODUCT_W-1:0] magnitude;
        logic [LEVEL_W-1:0] level;
        magnitude = rounded_s9[lane] >> quant_shift;
        level = (magnitude > QUANT_PRODUCT_W'(LEVEL_MAX)) ? LEVEL_W'(LEVEL_MAX)
                                                           : LEVEL_W'(magnitude);
        level_s10[lane] <= negative_s9[lane] ? -level : level;
      end
    end
  end

  // SCALAR DEQUANTIZATION
  // The rounding offset of the scaled level only matters when QP / 6 is below the dequant shift,
  // so the scaled level is shifted by the difference and needs no add wider than the product.
  // The result is held until cycle 15, where the trellis result would arrive.
  logic signed [BLOCK4_SAMPLES-1:0][DEQUANT_PRODUCT_W-1:0] dequant_product_s11;
  logic signed [BLOCK4_SAMPLES-1:0][           COEF_W-1:0] dequant_s12;

  always_ff @(posedge clk) begin
    if (valid_s10 && !dependent) begin
      for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
        dequant_product_s11[lane] <=
            DEQUANT_PRODUCT_W'($signed(level_s10[lane]) * $signed({1'b0, dequant_scale}));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s11 && !dependent) begin
      for (int lane = 0; lane < BLOCK4_SAMPLES; lane++) begin
        dequant_wide_t product;
        dequant_wide_t scaled;
        product = dequant_wide_t'($signed(dequant_product_s11[lane]));
        if (dequant_left) begin
          scaled = product <<< dequant_shift;
        end else begin
          scaled = (product + (dequant_wide_t'(1) <<< (dequant_shift - 1'b1))) >>> dequant_shift;
        end
        if (scaled > dequant_wide_t'(COEF_MAX)) dequant_s12[lane] <= COEF_W'(COEF_MAX);
        else if (scaled < -dequant_wide_t'(COEF_MAX) - dequant_wide_t'(1))
          dequant_s12[lane] <= COEF_W'(-COEF_MAX - 1);
        else dequant_s12[lane] <= COEF_W'(scaled);
      end
    end
  end

  // LEVELS AND DEQUANTIZED BLOCK
  logic signed [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] level_s15;
  logic signed [BLOCK4_SAMPLES-1:0][ COEF_W-1:0] dequant_s15;
  coef_block_t                                   dequant_columns;

  assign level_s15   = dependent ? trellis_level : level_s10;
  assign dequant_s15 = dependent ? trellis_coef : dequant_s12;

  always_comb begin
    for (int v = 0; v < BLOCK4_SIZE; v++) begin
      for (int u = 0; u < BLOCK4_SIZE; u++) dequant_columns[u][v] = dequant_s15[v*BLOCK4_SIZE+u];
    end
  end

  assign loop_luma_level_valid = valid_s15;
  assign loop_luma_level       = level_s15;

  // INVERSE TRANSFORM
  // The dequantized block is held by column, so the first pass runs down the columns.
  coef_block_t column_samples;
  coef_block_t row_input;
  coef_block_t residual_s19;

  bly_recon_idct4 #(
      .CLIP(1'b1)
  ) u_idct_columns (
      .clk              (clk),
      .rst_n            (rst_n),
      .loop_idct_valid  (valid_s15),
      .loop_idct_shift  (INV_SHIFT_FIRST),
      .loop_idct_coef   (dequant_columns),
      .idct_loop_valid  (valid_s17),
      .idct_loop_samples(column_samples)
  );

  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int u = 0; u < BLOCK4_SIZE; u++) row_input[y][u] = column_samples[u][y];
    end
  end

  bly_recon_idct4 #(
      .CLIP(1'b0)
  ) u_idct_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .loop_idct_valid  (valid_s17),
      .loop_idct_shift  (inv_shift_second(depth)),
      .loop_idct_coef   (row_input),
      .idct_loop_valid  (valid_s19),
      .idct_loop_samples(residual_s19)
  );

  // RECONSTRUCTION
  bly_sample_t [BLOCK4_SAMPLES-1:0] rebuilt;

  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int x = 0; x < BLOCK4_SIZE; x++) begin
        logic signed [RECON_SUM_W-1:0] sum;
        sum = $signed(RECON_SUM_W'(parked_s2[y*BLOCK4_SIZE+x])) +
            RECON_SUM_W'($signed(residual_s19[y][x]));
        if (sum < 0) rebuilt[y*BLOCK4_SIZE+x] = '0;
        else if (sum > $signed(RECON_SUM_W'(depth_max(depth))))
          rebuilt[y*BLOCK4_SIZE+x] = depth_max(depth);
        else rebuilt[y*BLOCK4_SIZE+x] = bly_sample_t'(sum);
      end
    end
  end

  assign loop_luma_write_valid   = valid_s19;
  assign loop_luma_write_samples = rebuilt;
  assign loop_luma_done          = valid_s19;

  // Only some fields of the token are read here.
  logic unused;
  assign unused = ^{luma_loop_token, trellis_valid};

endmodule
