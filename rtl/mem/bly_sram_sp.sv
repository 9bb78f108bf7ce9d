// Single-port RAM wrapper, tiled from ASAP7 macros above the flop limit.
module bly_sram_sp #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_warn,    // blocks the access in the cycle before reset
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data    // valid in the cycle after a read
);

  import bly_mem_pkg::*;

  localparam int SHAPE = pick_sp_shape(DEPTH, WIDTH);

  logic access;

  assign access = enable & ~rst_warn;

  if (SHAPE == SHAPE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] storage[DEPTH];

    always_ff @(posedge clk) begin
      if (access && write) storage[address] <= write_data;
      if (access && !write) read_data <= storage[address];
    end

  end else begin : g_macros

    localparam int MACRO_WORDS = sp_words(SHAPE);
    localparam int MACRO_BITS = sp_bits(SHAPE);
    localparam int MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int COLUMNS = ceil_div(WIDTH, MACRO_BITS);
    localparam int BANKS = ceil_div(DEPTH, MACRO_WORDS);
    localparam int BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int PADDED_W = COLUMNS * MACRO_BITS;

    logic [    PADDED_W-1:0]               padded_write;
    logic [       BANKS-1:0][PADDED_W-1:0] bank_read;
    logic [      BANK_W-1:0]               bank_select;
    logic [      BANK_W-1:0]               bank_select_q;
    logic [MACRO_ADDR_W-1:0]               macro_address;

    assign padded_write = PADDED_W'(write_data);

    // ADDRESS SPLIT
    if (BANKS > 1) begin : g_banked
      assign bank_select = address[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_single
      assign bank_select = '0;
    end

    if (ADDR_W >= MACRO_ADDR_W) begin : g_address_wide
      assign macro_address = address[MACRO_ADDR_W-1:0];
    end else begin : g_address_narrow
      assign macro_address = MACRO_ADDR_W'(address);
    end

    // MACRO ARRAY
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        bly_sram_sp_macro #(
            .SHAPE(SHAPE)
        ) u_macro (
            .clk       (clk),
            .enable    (access && (bank_select == BANK_W'(bank))),
            .write     (write),
            .address   (macro_address),
            .write_data(padded_write[column*MACRO_BITS+:MACRO_BITS]),
            .read_data (bank_read[bank][column*MACRO_BITS+:MACRO_BITS])
        );
      end
    end

    // READ SELECT
    always_ff @(posedge clk) begin
      if (access && !write) bank_select_q <= bank_select;
    end

    assign read_data = bank_read[bank_select_q][WIDTH-1:0];

  end

endmodule
