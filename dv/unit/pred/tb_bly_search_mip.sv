// Unit testbench of the search MIP lane against reduced blocks from the Python reference.
module tb_bly_search_mip;

  import bly_pkg::*;
  import bly_xform_pkg::*;

  localparam int PASS_CYCLES = 368;
  localparam int PASS_READS = 80;
  localparam int OUTPUT_LANES = 32;
  localparam int WATCHDOG_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DEVICES UNDER TEST
  logic                                                         prepare;
  logic                                                         write;
  logic        [            MIP_ADDR_W-1:0]                     word_address;
  logic        [                      31:0]                     word_data;
  bly_depth_e                                                   depth;
  logic                                                         boundary_valid;
  logic        [            BLOCK_ID_W-1:0]                     boundary_block;
  bly_sample_t [                       3:0]                     boundary_top;
  bly_sample_t [                       3:0]                     boundary_left;
  logic                                                         start;
  logic                                                         table_read;
  logic        [        MIP_ROW_ADDR_W-1:0]                     table_row;
  logic        [         MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0]   table_weights;
  logic                                                         busy;
  logic                                                         out_valid;
  logic        [                       1:0]                     out_size;
  logic        [                       5:0]                     out_output;
  logic        [                       3:0]                     out_matrix;
  bly_sample_t [      OUTPUT_LANES-1:0]                     out_samples;

  bly_mip_table u_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_warn           (1'b0),
      .ctrl_mip_wr_prepare(prepare),
      .ctrl_mip_wr_valid  (write),
      .ctrl_mip_wr_addr   (word_address),
      .ctrl_mip_wr_data   (word_data),
      .pred_table_read    (table_read),
      .pred_table_row     (table_row),
      .table_pred_weights (table_weights)
  );

  bly_search_mip u_mip (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .search_mip_depth         (depth),
      .search_mip_boundary_valid(boundary_valid),
      .search_mip_block         (boundary_block),
      .search_mip_top           (boundary_top),
      .search_mip_left          (boundary_left),
      .search_mip_start         (start),
      .mip_table_read           (table_read),
      .mip_table_row            (table_row),
      .table_mip_weights        (table_weights),
      .busy                     (busy),
      .mip_search_valid         (out_valid),
      .mip_search_size          (out_size),
      .mip_search_output        (out_output),
      .mip_search_matrix        (out_matrix),
      .mip_search_samples       (out_samples)
  );

  // VECTORS
  int fd;
  int table_bytes[MIP_TABLE_BYTES];
  int boundaries[21][8];
  int expected_4x4[16][16][2][16];  // block, matrix, transpose, output
  int expected_8x8[4][8][2][16];
  int expected_16x16[6][2][64];
  int seen_4x4[16][16][2][16];
  int seen_8x8[4][8][2][16];
  int seen_16x16[6][2][64];

  function automatic int next_value();
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "short vector file");
    return value;
  endfunction

  task automatic read_pass(output int depth_value);
    depth_value = next_value();
    for (int index = 0; index < MIP_TABLE_BYTES; index++) table_bytes[index] = next_value();
    for (int block = 0; block < 21; block++)
      for (int index = 0; index < 8; index++) boundaries[block][index] = next_value();
    for (int block = 0; block < 16; block++)
      for (int matrix = 0; matrix < 16; matrix++)
        for (int transpose = 0; transpose < 2; transpose++)
          for (int output_index = 0; output_index < 16; output_index++)
            expected_4x4[block][matrix][transpose][output_index] = next_value();
    for (int block = 0; block < 4; block++)
      for (int matrix = 0; matrix < 8; matrix++)
        for (int transpose = 0; transpose < 2; transpose++)
          for (int output_index = 0; output_index < 16; output_index++)
            expected_8x8[block][matrix][transpose][output_index] = next_value();
    for (int matrix = 0; matrix < 6; matrix++)
      for (int transpose = 0; transpose < 2; transpose++)
        for (int output_index = 0; output_index < 64; output_index++)
          expected_16x16[matrix][transpose][output_index] = next_value();
  endtask

  // MONITOR
  int errors;
  int compared;
  int valid_cycles;
  int cycles;
  int start_cycle;
  int first_valid;
  int reads;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog");
    if (rst_n && table_read) reads++;
    if (rst_n && out_valid) begin
      int lanes;
      if (valid_cycles == 0) first_valid = cycles;
      valid_cycles++;
      lanes = (out_size == SIZE_4) ? 32 : 16;
      for (int lane = 0; lane < lanes; lane++) begin
        int want;
        int block;
        int matrix;
        int transpose;
        int output_index;
        transpose = lane % 2;
        output_index = int'(out_output);
        if (out_size == SIZE_4) begin
          block = lane / 2;
          matrix = int'(out_matrix);
          want = expected_4x4[block][matrix][transpose][output_index];
          seen_4x4[block][matrix][transpose][output_index]++;
        end else if (out_size == SIZE_8) begin
          block = (lane % 8) / 2;
          matrix = int'(out_matrix);
          output_index += lane / 8;
          want = expected_8x8[block][matrix][transpose][output_index];
          seen_8x8[block][matrix][transpose][output_index]++;
        end else begin
          block = 20;
          matrix = int'(out_matrix);
          output_index += lane / 2;
          want = expected_16x16[matrix][transpose][output_index];
          seen_16x16[matrix][transpose][output_index]++;
        end
        compared++;
        if (int'(out_samples[lane]) != want) begin
          if (errors < 20)
            $display("MISMATCH size %0d block %0d matrix %0d transpose %0d output %0d: got %0d want %0d",
                     out_size, block, matrix, transpose, output_index, out_samples[lane], want);
          errors++;
        end
      end
    end
  end

  // SEQUENCE
  task automatic write_table();
    for (int word = 0; word < MIP_TABLE_BYTES / 4; word++) begin
      @(negedge clk);
      write = 1'b0;
      prepare = 1'b1;
      word_address = MIP_ADDR_W'(word);
      word_data = {
        8'(table_bytes[4*word+3]),
        8'(table_bytes[4*word+2]),
        8'(table_bytes[4*word+1]),
        8'(table_bytes[4*word])
      };
      @(negedge clk);
      prepare = 1'b0;
      write = 1'b1;
    end
    @(negedge clk);
    write = 1'b0;
  endtask

  task automatic check_seen(int pass);
    int missing = 0;
    foreach (seen_4x4[block, matrix, transpose, output_index])
      if (seen_4x4[block][matrix][transpose][output_index] != 1) missing++;
    foreach (seen_8x8[block, matrix, transpose, output_index])
      if (seen_8x8[block][matrix][transpose][output_index] != 1) missing++;
    foreach (seen_16x16[matrix, transpose, output_index])
      if (seen_16x16[matrix][transpose][output_index] != 1) missing++;
    if (missing != 0) begin
      $display("ERROR pass %0d: %0d reduced samples not produced exactly once", pass, missing);
      errors++;
    end
    if (reads != PASS_READS) begin
      $display("ERROR pass %0d: %0d table reads, expected %0d", pass, reads, PASS_READS);
      errors++;
    end
    if (valid_cycles != PASS_CYCLES) begin
      $display("ERROR pass %0d: %0d output cycles, expected %0d", pass, valid_cycles, PASS_CYCLES);
      errors++;
    end
  endtask

  initial begin
    string path;
    int passes;
    int depth_value;
    int latency;
    prepare = 1'b0;
    write = 1'b0;
    word_address = '0;
    word_data = '0;
    depth = DEPTH_8;
    boundary_valid = 1'b0;
    boundary_block = '0;
    boundary_top = '0;
    boundary_left = '0;
    start = 1'b0;
    errors = 0;
    compared = 0;
    cycles = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "missing +vectors=");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    passes = next_value();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    for (int pass = 0; pass < passes; pass++) begin
      read_pass(depth_value);
      depth = (depth_value == 8) ? DEPTH_8 : (depth_value == 10) ? DEPTH_10 : DEPTH_12;
      write_table();
      for (int block = 0; block < 21; block++) begin
        @(negedge clk);
        boundary_valid = 1'b1;
        boundary_block = BLOCK_ID_W'(block);
        for (int index = 0; index < 4; index++) begin
          boundary_top[index]  = bly_sample_t'(boundaries[block][index]);
          boundary_left[index] = bly_sample_t'(boundaries[block][4+index]);
        end
      end
      foreach (seen_4x4[block, matrix, transpose, output_index])
        seen_4x4[block][matrix][transpose][output_index] = 0;
      foreach (seen_8x8[block, matrix, transpose, output_index])
        seen_8x8[block][matrix][transpose][output_index] = 0;
      foreach (seen_16x16[matrix, transpose, output_index])
        seen_16x16[matrix][transpose][output_index] = 0;
      valid_cycles = 0;
      reads = 0;
      @(negedge clk);
      boundary_valid = 1'b0;
      start = 1'b1;
      start_cycle = cycles;
      @(negedge clk);
      start = 1'b0;
      wait (!busy);
      repeat (10) @(negedge clk);
      latency = first_valid - start_cycle;
      check_seen(pass);
      $display("pass %0d depth %0d: %0d table reads, %0d output cycles from %0d cycles after the start",
               pass, depth_value, reads, valid_cycles, latency);
    end
    if (errors != 0) $fatal(1, "FAIL search MIP lane: %0d errors in %0d samples", errors, compared);
    $display("PASS search MIP lane: %0d passes, %0d reduced samples, %0d cycles a pass", passes,
             compared, PASS_CYCLES);
    $finish;
  end

endmodule
