// One byte-order copy of the MIP weight table, written by word over APB and read 64 bytes at a time.
module bly_mip_table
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

    // reads of one 64-byte row, data in the next cycle
    input  logic                                        pred_table_read,
    input  logic [MIP_ROW_ADDR_W-1:0]                   pred_table_row,
    output logic [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_pred_weights
);

  localparam int ROW_W = MIP_ROW_BYTES * MIP_WEIGHT_W;
  localparam int WORD_INDEX_W = $clog2(MIP_ROW_BYTES / 4);

  // ADDRESS SPLIT
  logic [MIP_ROW_ADDR_W-1:0] write_row;
  logic [  WORD_INDEX_W-1:0] write_word;

  assign write_row  = ctrl_mip_wr_addr[WORD_INDEX_W+:MIP_ROW_ADDR_W];
  assign write_word = ctrl_mip_wr_addr[WORD_INDEX_W-1:0];

  // WRITE MERGE
  // The macros have no write mask. The row is read in the prepare cycles of the APB transfer and
  // the merged row is written in the cycle the access completes, so an answered write never
  // depends on a later cycle that a reset warning could block.
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] merged_row;

  always_comb begin
    merged_row = read_row;
    merged_row[int'(write_word)*32+:32] = ctrl_mip_wr_data;
  end

  // STORAGE
  logic                      ram_enable;
  logic                      ram_write;
  logic [MIP_ROW_ADDR_W-1:0] ram_address;

  assign ram_enable  = ctrl_mip_wr_prepare || ctrl_mip_wr_valid || pred_table_read;
  assign ram_write   = ctrl_mip_wr_valid;
  assign ram_address = (ctrl_mip_wr_prepare || ctrl_mip_wr_valid) ? write_row : pred_table_row;

  bly_sram_sp #(
      .DEPTH(MIP_ROWS),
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

  assign table_pred_weights = read_row;

endmodule
