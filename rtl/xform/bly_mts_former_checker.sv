// Assertions on the readout and the halves of the five-pair group store.
module bly_mts_former_checker
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       pass_store_valid,
    input logic       pass_store_last,
    input logic       write_half,
    input logic       complete,
    input logic       reading,
    input logic [3:0] read_count,
    input logic [3:0] read_last,
    input logic       read_half
);

  // FRAMING
  // The columns of a TU leave the transpose stores back to back.
  a_columns_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_store_valid && !pass_store_last |=> pass_store_valid);

  // READOUT
  // A TU completes no earlier than the last read of the previous one, and no column is written
  // into the half being read.
  a_readout_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    complete |-> !reading || read_count == read_last);

  a_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    pass_store_valid && reading |-> write_half != read_half);

endmodule

bind bly_mts_group_store bly_mts_former_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .pass_store_valid(pass_store_valid),
    .pass_store_last (pass_store_last),
    .write_half      (write_half),
    .complete        (complete),
    .reading         (reading),
    .read_count      (read_count),
    .read_last       (read_last),
    .read_half       (read_half)
);
