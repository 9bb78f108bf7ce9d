// One single-port ASAP7 macro of the shape chosen by the wrapper.
module bly_sram_sp_macro #(
    parameter  int SHAPE  = 0,
    localparam int WORDS  = bly_mem_pkg::SP_WORDS[SHAPE],
    localparam int BITS   = bly_mem_pkg::SP_BITS [SHAPE],
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] address,
    input  logic [  BITS-1:0] write_data,
    output logic [  BITS-1:0] read_data
);

  import bly_mem_pkg::*;

  if (SHAPE == int'(SP_2048X39)) begin : g_2048x39
    fakeram7_2048x39 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_256X256)) begin : g_256x256
    fakeram7_256x256 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_64X256)) begin : g_64x256
    fakeram7_64x256 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_256X128)) begin : g_256x128
    fakeram_256x128 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_256X64)) begin : g_256x64
    fakeram_256x64 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_256X32)) begin : g_256x32
    fakeram7_256x32 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_128X64)) begin : g_128x64
    fakeram7_128x64 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else if (SHAPE == int'(SP_512X8)) begin : g_512x8
    fakeram_512x8 u_ram (
        .clk    (clk),
        .ce_in  (enable),
        .we_in  (write),
        .addr_in(address),
        .wd_in  (write_data),
        .rd_out (read_data)
    );
  end else begin : g_unknown
    $error("bly_sram_sp_macro: no macro of shape %0d", SHAPE);
  end

endmodule
