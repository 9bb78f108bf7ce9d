// Assertions on frame context allocation.
module bly_frame_ctx_checker (
    input logic       clk,
    input logic       core_rst_n,
    input logic [1:0] used_q,
    input logic [1:0] ctrl_seq_ctx_open,
    input logic [1:0] seq_ctrl_ctx_release,
    input logic       ctrl_input_sof_grant,
    input logic       ctx_ctrl_config_error,
    input logic       ctx_ctrl_no_free_context
);

  a_open_free_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n) (ctrl_seq_ctx_open & used_q) == 2'b00)
  else $error("frame opened in an entry that is in use");

  a_release_used_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      (seq_ctrl_ctx_release & ~used_q) == 2'b00)
  else $error("release of an entry that is not in use");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!core_rst_n) $onehot0(
      {ctrl_input_sof_grant, ctx_ctrl_config_error, ctx_ctrl_no_free_context}
  ))
  else $error("start of frame with more than one outcome");

  a_open_one_entry :
  assert property (@(posedge clk) disable iff (!core_rst_n) $onehot0(ctrl_seq_ctx_open))
  else $error("one start of frame opened two entries");

endmodule

bind bly_frame_ctx bly_frame_ctx_checker u_frame_ctx_checker (
    .clk                     (clk),
    .core_rst_n              (core_rst_n),
    .used_q                  (used_q),
    .ctrl_seq_ctx_open       (ctrl_seq_ctx_open),
    .seq_ctrl_ctx_release    (seq_ctrl_ctx_release),
    .ctrl_input_sof_grant    (ctrl_input_sof_grant),
    .ctx_ctrl_config_error   (ctx_ctrl_config_error),
    .ctx_ctrl_no_free_context(ctx_ctrl_no_free_context)
);
