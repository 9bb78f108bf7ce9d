// Random accesses to one one-read one-write wrapper, checked against a plain array.
module bly_sram_check_rf #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic clk,
    output int   errors,
    output int   reads
);

  logic              rst_warn = 1'b0;
  logic              read_enable = 1'b0;
  logic [ADDR_W-1:0] read_address = '0;
  logic [ WIDTH-1:0] read_data;
  logic              write_enable = 1'b0;
  logic [ADDR_W-1:0] write_address = '0;
  logic [ WIDTH-1:0] write_data = '0;
  logic [ WIDTH-1:0] reference           [DEPTH];
  logic [ WIDTH-1:0] expected;
  logic              check = 1'b0;

  bly_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data),
      .write_enable (write_enable),
      .write_address(write_address),
      .write_data   (write_data)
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
    for (int index = 0; index < DEPTH; index++) begin
      @(negedge clk);
      write_enable  = 1'b1;
      write_address = ADDR_W'(index);
      write_data    = random_word();
      reference[index] = write_data;
    end

    // A read of the word written in the same cycle is not checked, because its value is not
    // defined by the macro.
    forever begin
      @(negedge clk);
      if (check && read_data !== expected) begin
        errors++;
        if (errors < 5) $display("ERROR %m read %0h, expected %0h", read_data, expected);
      end
      check         = 1'b0;
      rst_warn      = ($urandom_range(19) == 0);
      read_enable   = ($urandom_range(3) != 0);
      write_enable  = ($urandom_range(1) == 0);
      read_address  = ADDR_W'($urandom_range(DEPTH - 1));
      write_address = ADDR_W'($urandom_range(DEPTH - 1));
      write_data    = random_word();
      if (read_enable && !rst_warn && !(write_enable && write_address == read_address)) begin
        expected = reference[read_address];
        check    = 1'b1;
        reads++;
      end
      if (write_enable && !rst_warn) reference[write_address] = write_data;
    end
  end

endmodule
