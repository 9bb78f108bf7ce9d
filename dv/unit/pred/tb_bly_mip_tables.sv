// Unit testbench of a MIP table copy against the byte order of the table.
module tb_bly_mip_tables;

  import bly_pkg::*;
  import bly_xform_pkg::*;

  localparam int WORDS = MIP_TABLE_BYTES / 4;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rst_warn = 1'b0;

  always #5 clk = ~clk;

  // DEVICES UNDER TEST
  logic                                                      prepare;
  logic                                                      write;
  logic [            MIP_ADDR_W-1:0]                         word_address;
  logic [                      31:0]                         word_data;
  logic                                                      order_read;
  logic [        MIP_ROW_ADDR_W-1:0]                         order_row;
  logic [         MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0]       order_weights;
  bly_mip_table u_order (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_warn           (rst_warn),
      .ctrl_mip_wr_prepare(prepare),
      .ctrl_mip_wr_valid  (write),
      .ctrl_mip_wr_addr   (word_address),
      .ctrl_mip_wr_data   (word_data),
      .pred_table_read    (order_read),
      .pred_table_row     (order_row),
      .table_pred_weights (order_weights)
  );

  // EXPECTED ROWS
  logic [7:0] table_bytes[MIP_TABLE_BYTES];
  int expected_order[MIP_ROWS][MIP_ROW_BYTES];

  task automatic build_expected();
    for (int row = 0; row < MIP_ROWS; row++)
      for (int lane = 0; lane < MIP_ROW_BYTES; lane++)
        expected_order[row][lane] = int'(table_bytes[row*MIP_ROW_BYTES+lane]);
  endtask

  // APB-LIKE WRITES
  // Prepare lasts one cycle for a transfer without wait states and longer with them. A reset
  // warning may follow in the cycle right after the write.
  int warnings_after_write;

  task automatic write_word(int word, logic [31:0] data);
    int waits = $urandom_range(3) == 0 ? $urandom_range(4, 1) : 0;
    @(negedge clk);
    prepare = 1'b1;
    word_address = MIP_ADDR_W'(word);
    word_data = data;
    repeat (waits) @(negedge clk);
    @(negedge clk);
    prepare = 1'b0;
    write   = 1'b1;
    @(negedge clk);
    write = 1'b0;
    if ($urandom_range(15) == 0) begin
      rst_warn = 1'b1;
      warnings_after_write++;
      @(negedge clk);
      rst_warn = 1'b0;
    end
    repeat ($urandom_range(2)) @(negedge clk);
  endtask

  function automatic logic [31:0] table_word(int word);
    return {table_bytes[4*word+3], table_bytes[4*word+2], table_bytes[4*word+1], table_bytes[4*word]};
  endfunction

  // READ-BACK
  int errors;

  task automatic check_copies(string phase);
    int order_errors = 0;
    for (int row = 0; row < MIP_ROWS; row++) begin
      @(negedge clk);
      order_read = 1'b1;
      order_row  = MIP_ROW_ADDR_W'(row);
      @(negedge clk);
      order_read = 1'b0;
      for (int lane = 0; lane < MIP_ROW_BYTES; lane++) begin
        if (order_weights[lane] !== 8'(expected_order[row][lane])) begin
          if (order_errors < 10)
            $display("MISMATCH %s row %0d lane %0d: %h, expected %h", phase, row, lane,
                     order_weights[lane], 8'(expected_order[row][lane]));
          order_errors++;
        end
      end
    end
    errors += order_errors;
    $display("%s: %0d mismatches", phase, order_errors);
  endtask

  // SEQUENCE
  int permutation[WORDS];

  initial begin
    prepare = 1'b0;
    write = 1'b0;
    word_address = '0;
    word_data = '0;
    order_read = 1'b0;
    order_row = '0;
    errors = 0;
    warnings_after_write = 0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Stray words first, then every word once in random order, so each row is merged many times.
    for (int index = 0; index < MIP_TABLE_BYTES; index++) table_bytes[index] = 8'($urandom);
    for (int count = 0; count < 200; count++) write_word($urandom_range(WORDS - 1), $urandom);
    for (int word = 0; word < WORDS; word++) permutation[word] = word;
    permutation.shuffle();
    for (int word = 0; word < WORDS; word++)
      write_word(permutation[word], table_word(permutation[word]));
    build_expected();
    check_copies("load");

    // A core reset keeps the contents.
    @(negedge clk);
    rst_warn = 1'b1;
    @(negedge clk);
    rst_warn = 1'b0;
    rst_n = 1'b0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    check_copies("after reset");

    // Rewrite a tenth of the words with new bytes, in descending order.
    for (int word = WORDS - 1; word >= 0; word--) begin
      if ($urandom_range(9) == 0) begin
        for (int lane = 0; lane < 4; lane++) table_bytes[4*word+lane] = 8'($urandom);
        write_word(word, table_word(word));
      end
    end
    build_expected();
    check_copies("rewrite");

    if (warnings_after_write == 0) $fatal(1, "no reset warning followed a write");
    if (errors != 0) $fatal(1, "FAIL MIP table copy: %0d mismatches", errors);
    $display("PASS MIP table copy: %0d words, %0d writes followed by a reset warning", WORDS,
             warnings_after_write);
    $finish;
  end

endmodule
