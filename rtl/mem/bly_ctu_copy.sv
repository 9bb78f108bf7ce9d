// One stage's copy of the CTU buffer: original sample planes and left columns of four entries.
module bly_ctu_copy
  import bly_pkg::*;
#(
    parameter  int ENTRIES = CTU_BUF_ENTRIES,
    localparam int ENTRY_W = (ENTRIES > 1) ? $clog2(ENTRIES) : 1
) (
    input  logic                                          clk,
    input  logic                                          rst_warn,
    input  logic                                          fetch_stage_row_valid,
    input  bly_ctu_row_t                                  fetch_stage_row,
    input  logic                                          stage_copy_read,
    input  logic            [ENTRY_W-1:0]                 stage_copy_read_entry,
    input  bly_plane_addr_t                               stage_copy_read_addr,
    output bly_sample_t     [PLANE_LANES-1:0]             copy_stage_samples,    // two cycles later
    input  logic                                          stage_copy_left_read,
    input  logic            [ENTRY_W-1:0]                 stage_copy_left_entry,
    input  logic            [PLANE_ROW_W-1:0]             stage_copy_left_row,
    output bly_sample_t     [1:0]                         copy_stage_left        // one cycle later
);

  localparam int LEFT_DEPTH = ENTRIES * PLANE_ROWS;
  localparam int LEFT_ADDR_W = $clog2(LEFT_DEPTH);

  bly_plane_addr_t write_addr;

  assign write_addr = '{shape: PLANE_ROW, y: fetch_stage_row.row, x: 4'd0};

  // SAMPLE PLANES
  bly_plane_ram #(
      .WIDTH (SAMPLE_W),
      .PLANES(ENTRIES),
      .ROWS  (PLANE_ROWS)
  ) u_planes (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(fetch_stage_row_valid),
      .write_plane (ENTRY_W'(fetch_stage_row.entry)),
      .write_addr  (write_addr),
      .write_mask  ('1),
      .write_data  (fetch_stage_row.samples),
      .read_enable (stage_copy_read),
      .read_plane  (stage_copy_read_entry),
      .read_addr   (stage_copy_read_addr),
      .read_data   (copy_stage_samples)
  );

  // LEFT COLUMNS
  logic [LEFT_ADDR_W-1:0] left_write_address;
  logic [LEFT_ADDR_W-1:0] left_read_address;

  assign left_write_address = LEFT_ADDR_W'(ENTRY_W'(fetch_stage_row.entry)) * LEFT_ADDR_W'(PLANE_ROWS) +
                              LEFT_ADDR_W'(fetch_stage_row.row);
  assign left_read_address  = LEFT_ADDR_W'(stage_copy_left_entry) * LEFT_ADDR_W'(PLANE_ROWS) +
                              LEFT_ADDR_W'(stage_copy_left_row);

  bly_sram_1r1w #(
      .DEPTH(LEFT_DEPTH),
      .WIDTH(2 * SAMPLE_W)
  ) u_left (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (stage_copy_left_read),
      .read_address (left_read_address),
      .read_data    (copy_stage_left),
      .write_enable (fetch_stage_row_valid),
      .write_address(left_write_address),
      .write_data   (fetch_stage_row.left)
  );

endmodule
