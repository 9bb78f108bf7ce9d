// Search's copy of the CTU buffer: two entries in four plane maps and their left columns.
module bly_search_copy
  import bly_pkg::*;
#(
    localparam int ENTRIES = 2,
    localparam int LANES64 = 4 * PLANE_LANES
) (
    input  logic                              clk,
    input  logic                              rst_warn,
    input  logic                              fetch_search_row_valid,
    // Bit 1 of the entry is not needed here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_ctu_row_t                      fetch_search_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                              search_copy_read,
    input  logic                              search_copy_read_entry,
    input  bly_plane_addr_t                   search_copy_read_addr,
    output bly_sample_t     [    LANES64-1:0] copy_search_samples,     // two cycles later
    input  logic                              search_copy_left_read,
    input  logic                              search_copy_left_entry,
    input  logic            [PLANE_ROW_W-1:0] search_copy_left_row,
    output bly_sample_t     [            1:0] copy_search_left         // one cycle later
);

  localparam int LEFT_DEPTH = ENTRIES * PLANE_ROWS;
  localparam int LEFT_ADDR_W = $clog2(LEFT_DEPTH);

  // Fetch hands out entries by its load count modulo 4, so bit 0 alternates between the entry
  // that search holds and the one fetch is writing.
  logic write_entry;

  assign write_entry = fetch_search_row.entry[0];

  // SAMPLE PLANES
  bly_wide_plane_ram #(
      .WIDTH (SAMPLE_W),
      .PLANES(ENTRIES),
      .ROWS  (PLANE_ROWS)
  ) u_planes (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(fetch_search_row_valid),
      .write_plane (write_entry),
      .write_addr  ('{shape: PLANE_ROW, y: fetch_search_row.row, x: 4'd0}),
      .write_data  (fetch_search_row.samples),
      .read_enable (search_copy_read),
      .read_plane  (search_copy_read_entry),
      .read_addr   (search_copy_read_addr),
      .read_data   (copy_search_samples)
  );

  // LEFT COLUMNS
  logic [LEFT_ADDR_W-1:0] left_write_address;
  logic [LEFT_ADDR_W-1:0] left_read_address;

  assign left_write_address = (write_entry ? LEFT_ADDR_W'(PLANE_ROWS) : '0) +
                              LEFT_ADDR_W'(fetch_search_row.row);
  assign left_read_address  = (search_copy_left_entry ? LEFT_ADDR_W'(PLANE_ROWS) : '0) +
                              LEFT_ADDR_W'(search_copy_left_row);

  bly_sram_1r1w #(
      .DEPTH(LEFT_DEPTH),
      .WIDTH(2 * SAMPLE_W)
  ) u_left (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (search_copy_left_read),
      .read_address (left_read_address),
      .read_data    (copy_search_left),
      .write_enable (fetch_search_row_valid),
      .write_address(left_write_address),
      .write_data   (fetch_search_row.left)
  );

endmodule
