// Assertions on the access rules of a MIP table copy.
module bly_mip_table_checker (
    input logic clk,
    input logic rst_n,
    input logic ctrl_mip_wr_valid,
    input logic merge_pending,
    input logic pred_table_read
);

  // Reads and writes never meet, because software writes only while the encoder is idle.
  a_no_read_during_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_table_read |-> !ctrl_mip_wr_valid && !merge_pending);

  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_mip_wr_valid |=> !ctrl_mip_wr_valid);

endmodule

bind bly_mip_table bly_mip_table_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctrl_mip_wr_valid(ctrl_mip_wr_valid),
    .merge_pending    (merge_pending),
    .pred_table_read  (pred_table_read)
);
