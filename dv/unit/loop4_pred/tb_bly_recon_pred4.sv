// Unit testbench of the 4x4 loop's mode preparation and prediction against the C model.
module tb_bly_recon_pred4;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;

  localparam int ISSUE_DELAY = 3;  // preparation at count 21 + 20 b, issue at 24 + 20 b
  localparam int PREDICTION_CYCLE = 2;
  localparam int LOOP_ROWS = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICE UNDER TEST
  logic                                                   prep_valid;
  bly_luma_mode_t                                         prep_mode;
  bly_depth_e                                             depth;
  logic                                                   table_read;
  logic            [MIP_ROW_ADDR_W-1:0]                   table_row;
  logic            [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_weights;
  logic                                                   prepared_valid;
  bly_loop4_prep_t                                        prepared;
  logic                                                   issue;
  bly_sample_t     [ 2*BLOCK4_SIZE-1:0]                   above;
  bly_sample_t     [ 2*BLOCK4_SIZE-1:0]                   left;
  bly_sample_t                                            corner;
  logic            [    LOOP4_RUNS-1:0]                   runs;
  logic                                                   prediction_valid;
  bly_sample_t     [BLOCK4_SAMPLES-1:0]                   prediction;

  bly_recon_prep4 u_prep (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_prep_valid   (prep_valid),
      .loop_prep_mode    (prep_mode),
      .loop_prep_depth   (depth),
      .prep_table_read   (table_read),
      .prep_table_row    (table_row),
      .table_prep_weights(table_weights),
      .prep_loop_valid   (prepared_valid),
      .prep_loop_prepared(prepared)
  );

  bly_recon_pred4 u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .loop_pred_issue   (issue),
      .loop_pred_depth   (depth),
      .loop_pred_prepared(prepared),
      .loop_pred_above   (above),
      .loop_pred_left    (left),
      .loop_pred_corner  (corner),
      .loop_pred_runs    (runs),
      .pred_loop_valid   (prediction_valid),
      .pred_loop_samples (prediction)
  );

  // TABLE ROWS
  // Rows answer one cycle after the request, as the table wrapper does.
  logic [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] rows[LOOP_ROWS];
  logic [MIP_ROW_ADDR_W-1:0] row_taken;
  int table_reads;

  always_ff @(posedge clk) begin
    if (table_read) row_taken <= table_row;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) table_reads <= 0;
    else if (table_read) table_reads <= table_reads + 1;
  end

  assign table_weights = rows[int'(row_taken)%LOOP_ROWS];

  // VECTORS
  int handle;
  int blocks;
  int errors;
  int mip_blocks;

  function automatic bly_depth_e depth_code(input int bits);
    return bits == 12 ? DEPTH_12 : bits == 10 ? DEPTH_10 : DEPTH_8;
  endfunction

  task automatic load_table();
    for (int row = 0; row < LOOP_ROWS; row++) begin
      for (int b = 0; b < MIP_ROW_BYTES; b++) begin
        int value;
        if ($fscanf(handle, "%d", value) != 1)
          $fatal(1, "table byte %0d of row %0d missing", b, row);
        rows[row][b] = MIP_WEIGHT_W'(value);
      end
    end
  endtask

  initial begin
    string path;
    int depth_bits_value, mip, transpose, index, run_flags;
    int expected[BLOCK4_SAMPLES];
    int value;

    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    handle = $fopen(path, "r");
    if (handle == 0) $fatal(1, "cannot open %s", path);
    load_table();

    prep_valid = 1'b0;
    issue      = 1'b0;
    prep_mode  = '0;
    depth      = DEPTH_8;
    above      = '0;
    left       = '0;
    corner     = '0;
    runs       = '0;
    blocks     = 0;
    errors     = 0;
    mip_blocks = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(posedge clk);

    while ($fscanf(
        handle, "%d %d %d %d %d", depth_bits_value, mip, transpose, index, run_flags
    ) == 5) begin
      depth = depth_code(depth_bits_value);
      prep_mode = '{mip: mip[0], transpose: transpose[0], index: 6'(index)};
      runs = LOOP4_RUNS'(run_flags);
      for (int i = 0; i < 2 * BLOCK4_SIZE; i++) begin
        void'($fscanf(handle, "%d", value));
        above[i] = bly_sample_t'(value);
      end
      for (int i = 0; i < 2 * BLOCK4_SIZE; i++) begin
        void'($fscanf(handle, "%d", value));
        left[i] = bly_sample_t'(value);
      end
      void'($fscanf(handle, "%d", value));
      corner = bly_sample_t'(value);
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        if ($fscanf(handle, "%d", expected[i]) != 1) $fatal(1, "vector %0d is short", blocks);
      end

      // preparation, then the issue three cycles later
      prep_valid <= 1'b1;
      @(posedge clk);
      prep_valid <= 1'b0;
      repeat (ISSUE_DELAY - 1) @(posedge clk);
      #1;
      if (!prepared_valid) $fatal(1, "preparation of vector %0d not ready at its issue", blocks);
      issue <= 1'b1;
      @(posedge clk);
      issue <= 1'b0;
      repeat (PREDICTION_CYCLE - 1) @(posedge clk);
      #1;
      if (!prediction_valid) $fatal(1, "prediction of vector %0d not valid in cycle 2", blocks);
      for (int i = 0; i < BLOCK4_SAMPLES; i++) begin
        if (int'(prediction[i]) != expected[i]) begin
          errors++;
          if (errors <= 10) begin
            $display(
                "vector %0d depth %0d mip %0d transpose %0d mode %0d runs %05b sample %0d: %0d, model %0d",
                blocks, depth_bits_value, mip, transpose, index, run_flags, i, prediction[i],
                expected[i]);
          end
        end
      end
      blocks++;
      if (mip != 0) mip_blocks++;
      @(posedge clk);
    end
    $fclose(handle);

    if (blocks == 0) $fatal(1, "no vectors read from %s", path);
    if (table_reads != mip_blocks) begin
      $fatal(1, "%0d table reads for %0d MIP blocks", table_reads, mip_blocks);
    end
    if (errors != 0) $fatal(1, "loop4_pred: %0d of %0d blocks wrong samples", errors, blocks);
    $display("loop4_pred: %0d blocks (%0d MIP) match the model", blocks, mip_blocks);
    $finish;
  end

endmodule
