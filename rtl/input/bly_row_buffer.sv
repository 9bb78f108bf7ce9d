// Ping-pong row buffer with the length and last sample of every stored line.
module bly_row_buffer
  import bly_pkg::*;
#(
    parameter  int MAX_WIDTH     = 3840,
    localparam int WORD_W        = 16 * SAMPLE_W,
    localparam int WORD_ADDR_W   = $clog2(MAX_WIDTH / CTU_SIZE),
    localparam int LUMA_ADDR_W   = 4 + WORD_ADDR_W,
    localparam int CHROMA_ADDR_W = 3 + WORD_ADDR_W
) (
    input logic clk,
    input logic rst_warn,

    // LUMA SINK
    input logic                   luma_rowbuf_write_valid,
    input logic                   luma_rowbuf_write_half,
    input logic [LUMA_ADDR_W-1:0] luma_rowbuf_write_address,
    input logic [     WORD_W-1:0] luma_rowbuf_write_data,
    input logic                   luma_rowbuf_line_end,
    input logic                   luma_rowbuf_line_half,
    input logic [            3:0] luma_rowbuf_line_index,
    input logic [    PIXEL_W-1:0] luma_rowbuf_line_length,
    input logic [   SAMPLE_W-1:0] luma_rowbuf_line_last,

    // CHROMA SINK
    input logic                     chroma_rowbuf_write_valid,
    input logic                     chroma_rowbuf_write_half,
    input logic [CHROMA_ADDR_W-1:0] chroma_rowbuf_write_address,
    input logic [       WORD_W-1:0] chroma_rowbuf_write_data,
    input logic                     chroma_rowbuf_line_end,
    input logic                     chroma_rowbuf_line_half,
    input logic [              2:0] chroma_rowbuf_line_index,
    input logic [      PIXEL_W-1:0] chroma_rowbuf_line_length,
    input logic [   2*SAMPLE_W-1:0] chroma_rowbuf_line_last,

    // FETCH
    input  logic                                           fetch_rowbuf_read_half,
    input  logic                                           fetch_rowbuf_luma_read,
    input  logic [  LUMA_ADDR_W-1:0]                       fetch_rowbuf_luma_address,
    input  logic                                           fetch_rowbuf_chroma_read,
    input  logic [CHROMA_ADDR_W-1:0]                       fetch_rowbuf_chroma_address,
    output logic [       WORD_W-1:0]                       rowbuf_fetch_luma_data,
    output logic [       WORD_W-1:0]                       rowbuf_fetch_chroma_data,
    output logic [              1:0][15:0][   PIXEL_W-1:0] rowbuf_fetch_luma_length,
    output logic [              1:0][15:0][  SAMPLE_W-1:0] rowbuf_fetch_luma_last,
    output logic [              1:0][ 7:0][   PIXEL_W-1:0] rowbuf_fetch_chroma_length,
    output logic [              1:0][ 7:0][2*SAMPLE_W-1:0] rowbuf_fetch_chroma_last
);

  // HALVES
  logic [1:0][WORD_W-1:0] luma_read_data;
  logic [1:0][WORD_W-1:0] chroma_read_data;
  logic                   luma_read_half_q;
  logic                   chroma_read_half_q;

  for (genvar half = 0; half < 2; half++) begin : g_half
    logic                     luma_write;
    logic                     luma_read;
    logic                     chroma_write;
    logic                     chroma_read;
    logic [  LUMA_ADDR_W-1:0] luma_address;
    logic [CHROMA_ADDR_W-1:0] chroma_address;

    assign luma_write = luma_rowbuf_write_valid && (luma_rowbuf_write_half == 1'(half));
    assign luma_read = fetch_rowbuf_luma_read && (fetch_rowbuf_read_half == 1'(half));
    assign luma_address = luma_write ? luma_rowbuf_write_address : fetch_rowbuf_luma_address;
    assign chroma_write = chroma_rowbuf_write_valid && (chroma_rowbuf_write_half == 1'(half));
    assign chroma_read = fetch_rowbuf_chroma_read && (fetch_rowbuf_read_half == 1'(half));
    assign chroma_address = chroma_write ? chroma_rowbuf_write_address :
                                           fetch_rowbuf_chroma_address;

    bly_sram_sp #(
        .DEPTH(16 << WORD_ADDR_W),
        .WIDTH(WORD_W)
    ) u_luma (
        .clk       (clk),
        .rst_warn  (rst_warn),
        .enable    (luma_write | luma_read),
        .write     (luma_write),
        .address   (luma_address),
        .write_data(luma_rowbuf_write_data),
        .read_data (luma_read_data[half])
    );

    bly_sram_sp #(
        .DEPTH(8 << WORD_ADDR_W),
        .WIDTH(WORD_W)
    ) u_chroma (
        .clk       (clk),
        .rst_warn  (rst_warn),
        .enable    (chroma_write | chroma_read),
        .write     (chroma_write),
        .address   (chroma_address),
        .write_data(chroma_rowbuf_write_data),
        .read_data (chroma_read_data[half])
    );
  end

  always_ff @(posedge clk) begin
    if (fetch_rowbuf_luma_read) luma_read_half_q <= fetch_rowbuf_read_half;
    if (fetch_rowbuf_chroma_read) chroma_read_half_q <= fetch_rowbuf_read_half;
  end

  assign rowbuf_fetch_luma_data   = luma_read_data[luma_read_half_q];
  assign rowbuf_fetch_chroma_data = chroma_read_data[chroma_read_half_q];

  // LINE RECORDS
  always_ff @(posedge clk) begin
    if (luma_rowbuf_line_end) begin
      rowbuf_fetch_luma_length[luma_rowbuf_line_half][luma_rowbuf_line_index] <=
          luma_rowbuf_line_length;
      rowbuf_fetch_luma_last[luma_rowbuf_line_half][luma_rowbuf_line_index] <=
          luma_rowbuf_line_last;
    end
    if (chroma_rowbuf_line_end) begin
      rowbuf_fetch_chroma_length[chroma_rowbuf_line_half][chroma_rowbuf_line_index] <=
          chroma_rowbuf_line_length;
      rowbuf_fetch_chroma_last[chroma_rowbuf_line_half][chroma_rowbuf_line_index] <=
          chroma_rowbuf_line_last;
    end
  end

endmodule
