// Assertions on frame context allocation.
module bly_frame_ctx_checker (
    input logic       clk,
    input logic       core_rst_n,
    input logic [1:0] used_q,
    input logic [1:0] open,
    input logic [1:0] ctrl_seq_ctx_open,
    input logic [1:0] seq_ctrl_ctx_release
);

  a_open_free_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n) (open & used_q) == 2'b00)
  else $error("start of frame opened an entry that is in use");

  a_release_used_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (seq_ctrl_ctx_release & ~used_q) == 2'b00)
  else $error("release of an entry that is not in use");

  a_open_used_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n) (ctrl_seq_ctx_open & ~used_q) == 2'b00)
  else $error("entry reported open but not in use");

  a_open_one_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n) $onehot0(ctrl_seq_ctx_open))
  else $error("one start of frame opened two entries");

endmodule

bind bly_frame_ctx bly_frame_ctx_checker u_frame_ctx_checker (
    .clk                 (clk),
    .core_rst_n          (core_rst_n),
    .used_q              (used_q),
    .open                (open),
    .ctrl_seq_ctx_open   (ctrl_seq_ctx_open),
    .seq_ctrl_ctx_release(seq_ctrl_ctx_release)
);
