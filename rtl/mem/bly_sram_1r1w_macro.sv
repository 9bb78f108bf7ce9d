// One ASAP7 register file of the shape chosen by the wrapper, both ports on one clock.
module bly_sram_1r1w_macro #(
    parameter  int SHAPE  = 0,
    localparam int WORDS  = bly_mem_pkg::RF_WORDS[SHAPE],
    localparam int BITS   = bly_mem_pkg::RF_BITS [SHAPE],
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_address,
    output logic [  BITS-1:0] read_data,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_address,
    input  logic [  BITS-1:0] write_data
);

  import bly_mem_pkg::*;

  // The wrapper never writes part of a word, so the mask is tied high.
  localparam logic [BITS-1:0] FULL_MASK = '1;

  if (SHAPE == int'(RF_128X64)) begin : g_128x64
    fakeregfile_128x64 u_ram (
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data),
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in (FULL_MASK)
    );
  end else if (SHAPE == int'(RF_64X64)) begin : g_64x64
    fakeregfile_64x64 u_ram (
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data),
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in (FULL_MASK)
    );
  end else if (SHAPE == int'(RF_32X46)) begin : g_32x46
    fakeregfile_32x46 u_ram (
        .rclk     (clk),
        .ren_in   (read_enable),
        .raddr_in (read_address),
        .rdata_out(read_data),
        .wclk     (clk),
        .wen_in   (write_enable),
        .waddr_in (write_address),
        .wdata_in (write_data),
        .wmask_in (FULL_MASK)
    );
  end else begin : g_unknown
    $error("bly_sram_1r1w_macro: no register file of shape %0d", SHAPE);
  end

endmodule
