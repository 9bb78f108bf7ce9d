// Bound checker of the TU trellis.
module bly_recon_trellis_tu_checker (
    input logic clk,
    input logic rst_n,
    input logic trellis_check_start,         // first coefficient beat of a TU
    input logic trellis_check_busy,
    input logic trellis_check_matrix,        // group matrix ready for a chain add
    input logic trellis_check_select,        // chain select of the previous group
    input logic trellis_check_beat,          // coefficient beat
    input logic trellis_check_last,
    input logic trellis_check_last_expected
);

  // The trellis holds one TU, from its first coefficient beat to its last level beat.
  assert property (@(posedge clk) disable iff (!rst_n) trellis_check_start |-> !trellis_check_busy);

  // A matrix that meets a select has no path costs to add to and would be lost.
  assert property (@(posedge clk) disable iff (!rst_n)
    trellis_check_matrix |-> !trellis_check_select);

  assert property (@(posedge clk) disable iff (!rst_n)
    trellis_check_beat |-> (trellis_check_last == trellis_check_last_expected));

endmodule

bind bly_recon_trellis_tu bly_recon_trellis_tu_checker u_trellis_tu_checker (
    .clk(clk),
    .rst_n(rst_n),
    .trellis_check_start(tu_trellis_valid && tu_trellis_first),
    .trellis_check_busy(trellis_tu_busy),
    .trellis_check_matrix(matrix_valid && !matrix_first),
    .trellis_check_select(add_valid),
    .trellis_check_beat(tu_trellis_valid),
    .trellis_check_last(tu_trellis_last),
    .trellis_check_last_expected(write_beat == last_beat(
        tu_trellis_first ? tu_trellis_tu.log2_size_m2 : tu_q.log2_size_m2
    ))
);
