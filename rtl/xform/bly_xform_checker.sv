// Assertions on the framing and the hold array of a transform pass.
module bly_xform_checker
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                pass_cols_valid,
    input logic                pass_cols_first,
    input bly_xform_tu_t       pass_cols_tu,
    input logic          [3:0] beat_count,
    input logic                capture,
    input logic                reading,
    input logic          [3:0] read_beat,
    input logic          [1:0] hold_size,
    input logic                cols_pass_valid,
    input logic                cols_pass_last
);

  // FRAMING
  // A TU starts with its first beat and never starts while another one is half delivered.
  a_first_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_cols_valid |-> (pass_cols_first == (beat_count == 4'd0)));

  bly_xform_tu_t last_tu;

  always_ff @(posedge clk) begin
    if (pass_cols_valid) last_tu <= pass_cols_tu;
  end

  a_size_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_cols_valid && !pass_cols_first |-> pass_cols_tu == last_tu);

  // HOLD ARRAY
  // The next TU may land in the hold array only in the cycle of the last read of the previous.
  a_capture_after_readout :
  assert property (@(posedge clk) disable iff (!rst_n)
    capture && reading |-> 5'(read_beat) + 5'd1 == xform_beats(
      hold_size
  ));

  a_output_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
    cols_pass_valid && !cols_pass_last |=> cols_pass_valid);

endmodule

bind bly_xform_cols bly_xform_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pass_cols_valid(pass_cols_valid),
    .pass_cols_first(pass_cols_beat.first),
    .pass_cols_tu   (pass_cols_beat.tu),
    .beat_count     (beat_count),
    .capture        (capture),
    .reading        (reading),
    .read_beat      (read_beat),
    .hold_size      (hold_tu.log2_size_m2),
    .cols_pass_valid(cols_pass_valid),
    .cols_pass_last (cols_pass_beat.last)
);
