// Assertions on the access rules of a MIP table copy.
module bly_mip_table_checker
  import bly_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ctrl_mip_wr_prepare,
    input logic                  ctrl_mip_wr_valid,
    input logic [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    input logic                  stage_table_read
);

  // Stage reads and table writes never meet, because software writes only while the encoder is
  // idle.
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    stage_table_read |-> !ctrl_mip_wr_prepare && !ctrl_mip_wr_valid);

  a_write_after_prepare :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_mip_wr_valid |-> $past(ctrl_mip_wr_prepare) && ($past(ctrl_mip_wr_addr) == ctrl_mip_wr_addr));

  a_prepare_not_completing :
  assert property (@(posedge clk) disable iff (!rst_n) !(ctrl_mip_wr_prepare && ctrl_mip_wr_valid));

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_mip_wr_valid |=> !ctrl_mip_wr_valid);

endmodule

bind bly_mip_table bly_mip_table_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .ctrl_mip_wr_prepare(ctrl_mip_wr_prepare),
    .ctrl_mip_wr_valid  (ctrl_mip_wr_valid),
    .ctrl_mip_wr_addr   (ctrl_mip_wr_addr),
    .stage_table_read   (pred_table_read)
);
