// One copy of the MIP weight table, written by word over APB and read 64 bytes at a time.
module bly_mip_table
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // word writes while the encoder is idle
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

  // WRITE MERGE
  // The macros have no write mask, so a word write reads its row first and writes the merged
  // row in the next cycle. APB needs two cycles per transfer, so writes never overlap.
  logic                      merge_pending;
  logic [MIP_ROW_ADDR_W-1:0] merge_row;
  logic [  WORD_INDEX_W-1:0] merge_word;
  logic [              31:0] merge_data;
  logic [         ROW_W-1:0] read_row;
  logic [         ROW_W-1:0] merged_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) merge_pending <= 1'b0;
    else merge_pending <= ctrl_mip_wr_valid;
  end

  always_ff @(posedge clk) begin
    if (ctrl_mip_wr_valid) begin
      merge_row  <= ctrl_mip_wr_addr[WORD_INDEX_W+:MIP_ROW_ADDR_W];
      merge_word <= ctrl_mip_wr_addr[WORD_INDEX_W-1:0];
      merge_data <= ctrl_mip_wr_data;
    end
  end

  always_comb begin
    merged_row = read_row;
    merged_row[int'(merge_word)*32+:32] = merge_data;
  end

  // STORAGE
  logic                      ram_enable;
  logic                      ram_write;
  logic [MIP_ROW_ADDR_W-1:0] ram_address;

  always_comb begin
    ram_enable = ctrl_mip_wr_valid || merge_pending || pred_table_read;
    ram_write  = merge_pending;
    if (merge_pending) ram_address = merge_row;
    else if (ctrl_mip_wr_valid) ram_address = ctrl_mip_wr_addr[WORD_INDEX_W+:MIP_ROW_ADDR_W];
    else ram_address = pred_table_row;
  end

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
