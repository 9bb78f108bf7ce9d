// Assertions on slice buffer ownership.
module bly_slice_buffer_checker (
    input logic clk,
    input logic core_rst_n,
    input logic code_slice_wr_valid,
    input logic code_slice_wr_half,
    input logic sched_sbuf_rd_valid,
    input logic read_half
);

  a_halves_apart :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      code_slice_wr_valid && sched_sbuf_rd_valid |-> code_slice_wr_half != read_half)
  else $error("code wrote the half the slot scheduler is reading");

endmodule

bind bly_slice_buffer bly_slice_buffer_checker u_slice_buffer_checker (
    .clk                (clk),
    .core_rst_n         (core_rst_n),
    .code_slice_wr_valid(code_slice_wr_valid),
    .code_slice_wr_half (code_slice_wr_half),
    .sched_sbuf_rd_valid(sched_sbuf_rd_valid),
    .read_half          (read_half_q)
);
