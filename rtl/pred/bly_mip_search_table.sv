// Search copy of the MIP weight table, arranged by output and read 48 bytes at a time.
module bly_mip_search_table
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // APB word writes while the encoder is idle
    input logic                  ctrl_mip_wr_prepare,
    input logic                  ctrl_mip_wr_valid,
    input logic [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    input logic [          31:0] ctrl_mip_wr_data,

    // reads of one 48-byte row, data in the next cycle
    input  logic                                               lane_table_read,
    input  logic [MIP_SEARCH_ROW_ADDR_W-1:0]                   lane_table_row,
    output logic [ MIP_SEARCH_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_lane_weights
);

  localparam int ROW_W = MIP_SEARCH_ROW_BYTES * MIP_WEIGHT_W;
  localparam int SLOTS = MIP_SEARCH_ROW_BYTES / 4;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int PADDED_SLOTS = 8;  // slots of a 4x4 or 8x8 row, the rest is zero
  localparam logic [MIP_ADDR_W-1:0] WORDS_4X4 = MIP_ADDR_W'(256);
  localparam logic [MIP_ADDR_W-1:0] WORDS_8X8_END = MIP_ADDR_W'(512);

  // ADDRESS SPLIT
  // Word a holds inputs 4j to 4j + 3 of one output, so its row and slot are bit fields of a or
  // of a - 512 for the 16x16 matrices.
  logic [           MIP_ADDR_W-1:0] offset_16x16;
  logic [MIP_SEARCH_ROW_ADDR_W-1:0] write_row;
  logic [                 SLOT_W-1:0] write_slot;
  logic                               write_padded;

  assign offset_16x16 = ctrl_mip_wr_addr - WORDS_8X8_END;

  always_comb begin
    if (ctrl_mip_wr_addr < WORDS_4X4) begin
      write_row    = {2'b11, ctrl_mip_wr_addr[7], ctrl_mip_wr_addr[3:0]};
      write_slot   = {1'b0, ctrl_mip_wr_addr[6:4]};
      write_padded = 1'b1;
    end else if (ctrl_mip_wr_addr < WORDS_8X8_END) begin
      write_row    = {2'b10, ctrl_mip_wr_addr[7], ctrl_mip_wr_addr[4:1]};
      write_slot   = {1'b0, ctrl_mip_wr_addr[6:5], ctrl_mip_wr_addr[0]};
      write_padded = 1'b1;
    end else begin
      write_row    = {1'b0, offset_16x16[6:1]};
      write_slot   = {offset_16x16[9:7], offset_16x16[0]};
      write_padded = 1'b0;
    end
  end

  // WRITE MERGE
  // The macros have no write mask. The row is read in the prepare cycles of the APB transfer and
  // the merged row is written in the cycle the access completes, so an answered write never
  // depends on a later cycle that a reset warning could block.
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] merged_row;

  always_comb begin
    merged_row = read_row;
    merged_row[int'(write_slot)*32+:32] = ctrl_mip_wr_data;
    if (write_padded) merged_row[ROW_W-1:PADDED_SLOTS*32] = '0;
  end

  // STORAGE
  logic                             ram_enable;
  logic                             ram_write;
  logic [MIP_SEARCH_ROW_ADDR_W-1:0] ram_address;

  assign ram_enable  = ctrl_mip_wr_prepare || ctrl_mip_wr_valid || lane_table_read;
  assign ram_write   = ctrl_mip_wr_valid;
  assign ram_address = (ctrl_mip_wr_prepare || ctrl_mip_wr_valid) ? write_row : lane_table_row;

  bly_sram_sp #(
      .DEPTH(MIP_SEARCH_ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk       (clk),
      .rst_warn  (rst_warn),
      .enable    (ram_enable),
      .write     (ram_write),
      .address   (ram_address),
      .write_data(merged_row),
      .read_data (read_row)
  );

  assign table_lane_weights = read_row;

endmodule
