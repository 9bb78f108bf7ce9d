// Random accesses to one single-port wrapper, checked against a plain array.
module bly_sram_check_sp #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    output int   errors,
    output int   reads
);

  logic              rst_warn = 1'b0;
  logic              enable = 1'b0;
  logic              write = 1'b0;
  logic [ADDR_W-1:0] address = '0;
  logic [ WIDTH-1:0] write_data = '0;
  logic [ WIDTH-1:0] read_data;
  logic [ WIDTH-1:0] reference       [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check = 1'b0;

  bly_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk       (clk),
      .rst_warn  (rst_warn),
      .enable    (enable),
      .write     (write),
      .address   (address),
      .write_data(write_data),
      .read_data (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  initial begin
    errors = 0;
    reads  = 0;
    for (int index = 0; index < DEPTH; index++) reference[index] = 'x;

    // Every word is written once so that reads have a known value.
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      enable           = 1'b1;
      write            = 1'b1;
      address          = ADDR_W'(index);
      write_data       = random_word();
      reference[index] = write_data;
    end

    forever begin
      @(negedge clk);
      if (check && read_data !== expected) begin
        errors++;
        if (errors < 5) $display("ERROR %m read %0h, expected %0h", read_data, expected);
      end
      check      = 1'b0;
      rst_warn   = ($urandom_range(19) == 0);
      enable     = ($urandom_range(3) != 0);
      write      = ($urandom_range(1) == 0);
      address    = ADDR_W'($urandom_range(DEPTH - 1));
      write_data = random_word();
      if (enable && !rst_warn && write) reference[address] = write_data;
      if (enable && !rst_warn && !write) begin
        expected = reference[address];
        check    = 1'b1;
        reads++;
      end
    end
  end

endmodule
