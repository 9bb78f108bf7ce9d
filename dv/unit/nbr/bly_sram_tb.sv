// Unit testbench of the RAM wrappers against plain arrays, over flop and tiled shapes.
module bly_sram_tb;

  localparam int OPERATIONS = 20000;

  logic clk = 1'b0;
  int errors[8];
  int reads[8];

  always #1 clk = ~clk;

  // SHAPES
  bly_sram_check_sp #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_sp_flops (
      .clk(clk),
      .errors(errors[0]),
      .reads(reads[0])
  );
  bly_sram_check_sp #(
      .DEPTH(4096),
      .WIDTH(192)
  ) u_sp_rowbuf (
      .clk(clk),
      .errors(errors[1]),
      .reads(reads[1])
  );
  bly_sram_check_sp #(
      .DEPTH(240),
      .WIDTH(384)
  ) u_sp_line (
      .clk(clk),
      .errors(errors[2]),
      .reads(reads[2])
  );
  bly_sram_check_sp #(
      .DEPTH(2884),
      .WIDTH(64)
  ) u_sp_slice (
      .clk(clk),
      .errors(errors[3]),
      .reads(reads[3])
  );
  bly_sram_check_sp #(
      .DEPTH(1000),
      .WIDTH(8)
  ) u_sp_narrow (
      .clk(clk),
      .errors(errors[4]),
      .reads(reads[4])
  );
  bly_sram_check_rf #(
      .DEPTH(32),
      .WIDTH(16)
  ) u_rf_flops (
      .clk(clk),
      .errors(errors[5]),
      .reads(reads[5])
  );
  bly_sram_check_rf #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_rf_single (
      .clk(clk),
      .errors(errors[6]),
      .reads(reads[6])
  );
  bly_sram_check_rf #(
      .DEPTH(300),
      .WIDTH(100)
  ) u_rf_tiled (
      .clk(clk),
      .errors(errors[7]),
      .reads(reads[7])
  );

  initial begin
    int total_errors;
    int total_reads;
    repeat (OPERATIONS + 20) @(posedge clk);
    total_errors = 0;
    total_reads  = 0;
    for (int index = 0; index < 8; index++) begin
      total_errors += errors[index];
      total_reads += reads[index];
      if (reads[index] == 0) total_errors++;
    end
    if (total_errors == 0) begin
      $display("BLY_UNIT PASS %0d reads checked", total_reads);
      $finish;
    end else begin
      $display("BLY_UNIT FAIL %0d errors in %0d reads", total_errors, total_reads);
      $fatal(1);
    end
  end

endmodule
