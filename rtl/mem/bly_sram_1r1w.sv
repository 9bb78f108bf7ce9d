// One-read one-write RAM wrapper, tiled from ASAP7 register files above the flop limit.
module bly_sram_1r1w #(
    parameter  int DEPTH           = 64,
    parameter  int WIDTH           = 64,
    parameter  bit REGISTERED_READ = 1'b1,  // 0 gives the word in the cycle of its address
    localparam int ADDR_W          = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_warn,       // blocks both ports in the cycle before reset
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [ WIDTH-1:0] read_data,      // valid in the cycle after a read
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [ WIDTH-1:0] write_data
);

  import bly_mem_pkg::*;

  localparam int SHAPE = pick_rf_shape(DEPTH, WIDTH);

  // A direct read uses neither the read enable nor the warning.
  /* verilator lint_off UNUSEDSIGNAL */
  logic read_access;
  /* verilator lint_on UNUSEDSIGNAL */
  logic write_access;

  assign read_access  = read_enable & ~rst_warn;
  assign write_access = write_enable & ~rst_warn;

  if (SHAPE == SHAPE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (write_access) storage[write_address] <= write_data;
    end

    // A direct read is a multiplexer on the flops and sees no write of its own cycle. It accesses
    // no macro, so neither the enable nor the reset warning applies to it.
    if (REGISTERED_READ) begin : g_read_register
      always_ff @(posedge clk) begin
        if (read_access) read_data <= storage[read_address];
      end
    end else begin : g_read_direct
      assign read_data = storage[read_address];
    end

  end else begin : g_macros

    if (!REGISTERED_READ) begin : g_no_direct_read
      $error("bly_sram_1r1w: a direct read needs an array within the flop limit");
    end

    localparam int MACRO_WORDS = rf_words(SHAPE);
    localparam int MACRO_BITS = rf_bits(SHAPE);
    localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int COLUMNS = ceil_div(WIDTH, MACRO_BITS);
    localparam int BANKS = ceil_div(DEPTH, MACRO_WORDS);
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_BITS;

    logic [    PADDED_W-1:0]               padded_write;
    logic [       BANKS-1:0][PADDED_W-1:0] bank_read;
    logic [      BANK_W-1:0]               read_bank;
    logic [      BANK_W-1:0]               read_bank_q;
    logic [      BANK_W-1:0]               write_bank;
    logic [MACRO_ADDR_W-1:0]               macro_read_address;
    logic [MACRO_ADDR_W-1:0]               macro_write_address;

    assign padded_write = PADDED_W'(write_data);

    // ADDRESS SPLIT
    if (BANKS > 1) begin : g_banked
      assign read_bank  = read_address[ADDR_W-1:MACRO_ADDR_W];
      assign write_bank = write_address[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign read_bank  = '0;
      assign write_bank = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_address_wide
      assign macro_read_address  = read_address[MACRO_ADDR_W-1:0];
      assign macro_write_address = write_address[MACRO_ADDR_W-1:0];
    end else begin : g_address_narrow
      assign macro_read_address  = MACRO_ADDR_W'(read_address);
      assign macro_write_address = MACRO_ADDR_W'(write_address);
    end

    // MACRO ARRAY
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bly_sram_1r1w_macro #(
            .SHAPE(SHAPE)
        ) u_macro (
            .clk          (clk),
            .read_enable  (read_access && (read_bank == BANK_W'(bank))),
            .read_address (macro_read_address),
            .read_data    (bank_read[bank][column*MACRO_BITS+:MACRO_BITS]),
            .write_enable (write_access && (write_bank == BANK_W'(bank))),
            .write_address(macro_write_address),
            .write_data   (padded_write[column*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // READ SELECT
    always_ff @(posedge clk) begin
      if (read_access) read_bank_q <= read_bank;
    end

    assign read_data = bank_read[read_bank_q][WIDTH-1:0];

  end

endmodule
