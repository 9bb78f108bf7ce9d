// Dedicated 4x4 loop of the luma lane, from reference gather to the rebuilt block.
module bly_recon_loop4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
  import bly_trellis_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic luma_loop_following_valid,  // count 21 + 20 b
    input bly_recon_tu_t luma_loop_following,
    output logic loop_table_read,
    output logic [MIP_ROW_ADDR_W-1:0] loop_table_row,
    input logic [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_loop_weights,
    input logic luma_loop_issue,
    input bly_recon_tu_t luma_loop_tu,
    input bly_token_t luma_loop_token,
    input bly_depth_e luma_loop_depth,
    input logic luma_loop_dq_en,
    input bly_trellis_rates_t luma_loop_rates,  // 4x4 luma table of the CTU
    input bly_sample_t [LOOP4_REFS-1:0] luma_loop_above,  // from (x0, y0 - 1)
    input bly_sample_t [LOOP4_REFS-1:0] luma_loop_left,  // from (x0 - 1, y0)
    input bly_sample_t luma_loop_corner,
    input logic [LOOP4_RUNS-1:0] luma_loop_runs,  // below-left first
    input beat_samples_t luma_loop_original,  // cycle 2
    output logic loop_luma_busy,
    output bly_recon_tu_t loop_luma_tu,
    output logic loop_luma_write_valid,
    output bly_sample_t [BLOCK4_SAMPLES-1:0] loop_luma_write_samples,
    output logic loop_luma_level_valid,
    output logic [BLOCK4_SAMPLES-1:0][LEVEL_W-1:0] loop_luma_level,
    output logic loop_luma_done
);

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
  bly_kernel_e                         horizontal;
  bly_kernel_e                         vertical;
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
      horizontal <= mts_hor(luma_loop_tu.mts);
      vertical <= mts_ver(luma_loop_tu.mts);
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
  logic valid_s3;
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
      valid_s3       <= 1'b0;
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
      valid_s3  <= valid_s2;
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

  // MODE PREPARATION
  // The record of the next 4x4 CU arrives three cycles before its issue, so the prepared values
  // are flops when the predictor takes them and stay put until the next preparation.
  logic            prepared_valid;
  bly_loop4_prep_t prepared;

  bly_recon_prep4 u_prep (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_prep_valid   (luma_loop_following_valid),
      .loop_prep_mode    (luma_loop_following.luma_mode),
      .loop_prep_depth   (luma_loop_depth),
      .prep_table_read   (loop_table_read),
      .prep_table_row    (loop_table_row),
      .table_prep_weights(table_loop_weights),
      .prep_loop_valid   (prepared_valid),
      .prep_loop_prepared(prepared)
  );

  // PREDICTION
  logic                             prediction_valid;
  bly_sample_t [BLOCK4_SAMPLES-1:0] prediction;

  bly_recon_pred4 u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_pred_issue   (luma_loop_issue),
      .loop_pred_depth   (luma_loop_depth),
      .loop_pred_prepared(prepared),
      .loop_pred_above   (luma_loop_above),
      .loop_pred_left    (luma_loop_left),
      .loop_pred_corner  (luma_loop_corner),
      .loop_pred_runs    (luma_loop_runs),
      .pred_loop_valid   (prediction_valid),
      .pred_loop_samples (prediction)
  );

  // RESIDUAL
  // The original block arrives from the copy in cycle 2 with the prediction, which is parked
  // until the inverse transform returns.
  bly_sample_t [BLOCK4_SAMPLES-1:0] parked_s3;
  logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][RESID_W-1:0] residual_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      parked_s3 <= prediction;
      for (int y = 0; y < BLOCK4_SIZE; y++) begin
        for (int x = 0; x < BLOCK4_SIZE; x++) begin
          residual_s3[y][x] <= RESID_W'(luma_loop_original[y*BLOCK4_SIZE+x]) -
              RESID_W'(prediction[y*BLOCK4_SIZE+x]);
        end
      end
    end
  end

  // FORWARD TRANSFORM
  coef_block_t row_coef;
  coef_block_t column_input;
  coef_block_t column_coef;

  bly_recon_frow4 u_forward_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .loop_row_valid   (valid_s3),
      .loop_row_kernel  (horizontal),
      .loop_row_shift   (fwd_shift_first(depth, SIZE_4)),
      .loop_row_residual(residual_s3),
      .row_loop_valid   (valid_s4),
      .row_loop_coef    (row_coef)
  );

  always_comb begin
    for (int k = 0; k < BLOCK4_SIZE; k++) begin
      for (int y = 0; y < BLOCK4_SIZE; y++) column_input[k][y] = row_coef[y][k];
    end
  end

  bly_recon_xform4 #(
      .INVERSE(1'b0),
      .CLIP   (1'b1)
  ) u_forward_columns (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_xform_valid  (valid_s4),
      .loop_xform_kernel (vertical),
      .loop_xform_shift  (fwd_shift_second(SIZE_4)),
      .loop_xform_vectors(column_input),
      .xform_loop_valid  (valid_s6),
      .xform_loop_vectors(column_coef)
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

  bly_recon_xform4 #(
      .INVERSE(1'b1),
      .CLIP   (1'b1)
  ) u_inverse_columns (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_xform_valid  (valid_s15),
      .loop_xform_kernel (vertical),
      .loop_xform_shift  (INV_SHIFT_FIRST),
      .loop_xform_vectors(dequant_columns),
      .xform_loop_valid  (valid_s17),
      .xform_loop_vectors(column_samples)
  );

  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int u = 0; u < BLOCK4_SIZE; u++) row_input[y][u] = column_samples[u][y];
    end
  end

  bly_recon_xform4 #(
      .INVERSE(1'b1),
      .CLIP   (1'b0)
  ) u_inverse_rows (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_xform_valid  (valid_s17),
      .loop_xform_kernel (horizontal),
      .loop_xform_shift  (inv_shift_second(depth)),
      .loop_xform_vectors(row_input),
      .xform_loop_valid  (valid_s19),
      .xform_loop_vectors(residual_s19)
  );

  // RECONSTRUCTION
  bly_sample_t [BLOCK4_SAMPLES-1:0] rebuilt;

  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int x = 0; x < BLOCK4_SIZE; x++) begin
        logic signed [RECON_SUM_W-1:0] sum;
        sum = $signed(RECON_SUM_W'(parked_s3[y*BLOCK4_SIZE+x])) +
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

  // Only some fields of the token and the following record are read here.
  logic unused;
  assign unused = ^{luma_loop_token, luma_loop_following, trellis_valid, prepared_valid,
                    prediction_valid};

endmodule
