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
    input  logic                     fetch_rowbuf_read_half,
    input  logic                     fetch_rowbuf_luma_read,
    input  logic [  LUMA_ADDR_W-1:0] fetch_rowbuf_luma_address,
    input  logic                     fetch_rowbuf_chroma_read,
    input  logic [CHROMA_ADDR_W-1:0] fetch_rowbuf_chroma_address,
    output logic [       WORD_W-1:0] rowbuf_fetch_luma_data,
    output logic [       WORD_W-1:0] rowbuf_fetch_chroma_data,
    output logic [      PIXEL_W-1:0] rowbuf_fetch_luma_length,     // with the data
    output logic [     SAMPLE_W-1:0] rowbuf_fetch_luma_last,
    output logic [      PIXEL_W-1:0] rowbuf_fetch_chroma_length,
    output logic [   2*SAMPLE_W-1:0] rowbuf_fetch_chroma_last
);

  localparam int LUMA_RECORD_W = PIXEL_W + SAMPLE_W;
  localparam int CHROMA_RECORD_W = PIXEL_W + 2 * SAMPLE_W;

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
  // One record per line and half, read with the line's words. A record is written only into the
  // half being filled and read only from a ready half, so the two ports never meet on a word.
  logic [  LUMA_RECORD_W-1:0] luma_record;
  logic [CHROMA_RECORD_W-1:0] chroma_record;

  bly_sram_1r1w #(
      .DEPTH(2 * CTU_SIZE),
      .WIDTH(LUMA_RECORD_W)
  ) u_luma_records (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (fetch_rowbuf_luma_read),
      .read_address ({fetch_rowbuf_read_half, fetch_rowbuf_luma_address[LUMA_ADDR_W-1-:4]}),
      .read_data    (luma_record),
      .write_enable (luma_rowbuf_line_end),
      .write_address({luma_rowbuf_line_half, luma_rowbuf_line_index}),
      .write_data   ({luma_rowbuf_line_length, luma_rowbuf_line_last})
  );

  bly_sram_1r1w #(
      .DEPTH(2 * CTU_CHROMA_SIZE),
      .WIDTH(CHROMA_RECORD_W)
  ) u_chroma_records (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (fetch_rowbuf_chroma_read),
      .read_address ({fetch_rowbuf_read_half, fetch_rowbuf_chroma_address[CHROMA_ADDR_W-1-:3]}),
      .read_data    (chroma_record),
      .write_enable (chroma_rowbuf_line_end),
      .write_address({chroma_rowbuf_line_half, chroma_rowbuf_line_index}),
      .write_data   ({chroma_rowbuf_line_length, chroma_rowbuf_line_last})
  );

  assign {rowbuf_fetch_luma_length, rowbuf_fetch_luma_last}     = luma_record;
  assign {rowbuf_fetch_chroma_length, rowbuf_fetch_chroma_last} = chroma_record;

endmodule
