// Mirrors every row that one MIP table copy's RAM takes, for the table checks of the tests.
module bly_tb_mip_monitor #(
    parameter  int ROWS      = 80,
    parameter  int ROW_BYTES = 64,
    localparam int ADDR_W    = $clog2(ROWS)
) (
    input logic                   clk,
    input logic                   write_taken,
    input logic [     ADDR_W-1:0] address,
    input logic [ROW_BYTES*8-1:0] write_data
);

  logic [ROW_BYTES*8-1:0] rows[ROWS];
  int unsigned writes = 0;

  always @(posedge clk) begin
    if (write_taken) begin
      rows[address] <= write_data;
      writes++;
    end
  end

endmodule
