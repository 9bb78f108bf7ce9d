// Unit testbench of the 4x4 loop's forward and inverse passes against the C model's transforms.
module tb_bly_recon_xform4;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;

  localparam int FORWARD_CYCLES = 3;
  localparam int INVERSE_CYCLES = 4;

  typedef logic [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][COEF_W-1:0] coef_block_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICES UNDER TEST
  logic                                                        start;
  bly_kernel_e                                                 horizontal;
  bly_kernel_e                                                 vertical;
  bly_depth_e                                                  depth;
  logic        [BLOCK4_SIZE-1:0][BLOCK4_SIZE-1:0][RESID_W-1:0] residual;
  coef_block_t                                                 coefficients;
  logic                                                        row_valid;
  coef_block_t                                                 row_coef;
  coef_block_t                                                 column_input;
  logic                                                        forward_valid;
  coef_block_t                                                 forward_coef;
  logic                                                        column_valid;
  coef_block_t                                                 column_samples;
  coef_block_t                                                 row_input;
  logic                                                        inverse_valid;
  coef_block_t                                                 inverse_residual;

  bly_recon_frow4 u_forward_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .loop_row_valid   (start),
      .loop_row_kernel  (horizontal),
      .loop_row_shift   (fwd_shift_first(depth, SIZE_4)),
      .loop_row_residual(residual),
      .row_loop_valid   (row_valid),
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
      .loop_xform_valid  (row_valid),
      .loop_xform_kernel (vertical),
      .loop_xform_shift  (fwd_shift_second(SIZE_4)),
      .loop_xform_vectors(column_input),
      .xform_loop_valid  (forward_valid),
      .xform_loop_vectors(forward_coef)
  );

  bly_recon_xform4 #(
      .INVERSE(1'b1),
      .CLIP   (1'b1)
  ) u_inverse_columns (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_xform_valid  (start),
      .loop_xform_kernel (vertical),
      .loop_xform_shift  (4'd7),
      .loop_xform_vectors(coefficients),
      .xform_loop_valid  (column_valid),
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
      .loop_xform_valid  (column_valid),
      .loop_xform_kernel (horizontal),
      .loop_xform_shift  (inv_shift_second(depth)),
      .loop_xform_vectors(row_input),
      .xform_loop_valid  (inverse_valid),
      .xform_loop_vectors(inverse_residual)
  );

  // VECTORS
  function automatic bly_depth_e depth_code(input int bits);
    return bits == 12 ? DEPTH_12 : bits == 10 ? DEPTH_10 : DEPTH_8;
  endfunction

  initial begin
    string path;
    int handle, blocks, errors, depth_bits_value, pair, value;
    int expect_forward[BLOCK4_SAMPLES];
    int expect_inverse[BLOCK4_SAMPLES];
    int pair_blocks[5];

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    start = 1'b0;
    horizontal = KERNEL_DCT2;
    vertical = KERNEL_DCT2;
    depth = DEPTH_8;
    residual = '0;
    coefficients = '0;
    blocks = 0;
    errors = 0;
    pair_blocks = '{default: 0};
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    while ($fscanf(
        handle, "%d %d", depth_bits_value, pair
    ) == 2) begin
      depth = depth_code(depth_bits_value);
      horizontal = mts_hor(bly_mts_t'(pair));
      vertical = mts_ver(bly_mts_t'(pair));
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        void'($fscanf(handle, "%d", value));
        residual[i/BLOCK4_SIZE][i%BLOCK4_SIZE] = RESID_W'(value);
      end
      for (int i = 0; i < BLOCK4_SAMPLES; i++) void'($fscanf(handle, "%d", expect_forward[i]));
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        void'($fscanf(handle, "%d", value));
        coefficients[i%BLOCK4_SIZE][i/BLOCK4_SIZE] = COEF_W'(value);
      end
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        if ($fscanf(handle, "%d", expect_inverse[i]) != 1) $fatal(1, "vector %0d is short", blocks);
      end

      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      repeat (FORWARD_CYCLES - 1) @(posedge clk);
      #1;
      if (!forward_valid) $fatal(1, "forward result of vector %0d late", blocks);
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        int seen;
        seen = int'($signed(forward_coef[i%BLOCK4_SIZE][i/BLOCK4_SIZE]));
        if (seen != expect_forward[i]) begin
          errors++;
          if (errors <= 10)
            $display(
                "vector %0d depth %0d pair %0d coefficient %0d: %0d, model %0d",
                blocks,
                depth_bits_value,
                pair,
                i,
                seen,
                expect_forward[i]
            );
        end
      end
      repeat (INVERSE_CYCLES - FORWARD_CYCLES) @(posedge clk);
      #1;
      if (!inverse_valid) $fatal(1, "inverse result of vector %0d late", blocks);
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        int seen;
        seen = int'($signed(inverse_residual[i/BLOCK4_SIZE][i%BLOCK4_SIZE]));
        if (seen != expect_inverse[i]) begin
          errors++;
          if (errors <= 10)
            $display(
                "vector %0d depth %0d pair %0d residual %0d: %0d, model %0d",
                blocks,
                depth_bits_value,
                pair,
                i,
                seen,
                expect_inverse[i]
            );
        end
      end
      blocks++;
      pair_blocks[pair]++;
      @(posedge clk);
    end
    $fclose(handle);

    if (blocks == 0) $fatal(1, "no vectors read from %s", path);
    if (errors != 0) $fatal(1, "loop4_xform: %0d wrong values in %0d blocks", errors, blocks);
    $display("loop4_xform: %0d blocks (pairs %0d %0d %0d %0d %0d) match the model", blocks,
             pair_blocks[0], pair_blocks[1], pair_blocks[2], pair_blocks[3], pair_blocks[4]);
    $finish;
  end

endmodule
