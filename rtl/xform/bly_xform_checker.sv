// Assertions on the framing and the drain of a transpose store.
module bly_xform_checker
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                pass_transpose_valid,
    input logic                pass_transpose_first,
    input bly_xform_tu_t       pass_transpose_tu,
    input logic          [3:0] write_count,
    input logic                start,
    input logic                draining,
    input logic                transpose_pass_valid,
    input logic                transpose_pass_last
);

  // FRAMING
  // A TU starts with its first beat and never starts while another one is half delivered.
  a_first_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_transpose_valid |-> (pass_transpose_first == (write_count == 4'd0)));

  bly_xform_tu_t last_tu;

  always_ff @(posedge clk) begin
    if (pass_transpose_valid) last_tu <= pass_transpose_tu;
  end

  a_size_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_transpose_valid && !pass_transpose_first |-> pass_transpose_tu == last_tu);

  // DRAIN
  // A TU may complete only after the previous one has left the store, because both drain through
  // the same output and the next but one TU writes the half of the previous one.
  a_drain_free :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !draining);

  a_output_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
    transpose_pass_valid && !transpose_pass_last |=> transpose_pass_valid);

endmodule

bind bly_xform_transpose bly_xform_checker u_checker (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pass_transpose_valid(pass_transpose_valid),
    .pass_transpose_first(pass_transpose_beat.first),
    .pass_transpose_tu   (pass_transpose_beat.tu),
    .write_count         (write_count),
    .start               (start),
    .draining            (draining),
    .transpose_pass_valid(transpose_pass_valid),
    .transpose_pass_last (transpose_pass_beat.last)
);
