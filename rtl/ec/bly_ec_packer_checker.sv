// Assertions of the payload packer: carries, pending bits and the write queue.
module bly_ec_packer_checker
  import bly_ec_pkg::*;
#(
    parameter int PEND_W = 96,
    parameter int FILL_W = 7,
    parameter int QUEUE_PTR_W = 3
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 coder_packer_valid,
    input logic                 coder_packer_carry,
    input logic                 held,
    input logic [   PEND_W-1:0] pend,
    input logic [   FILL_W-1:0] pend_fill,
    input logic [   FILL_W-1:0] fill_padded,
    input logic [QUEUE_PTR_W:0] queue_used,
    input logic [          1:0] queue_push_count
);

  localparam int QUEUE_DEPTH = 1 << QUEUE_PTR_W;

  // A carry needs a zero in the bits it can still reach.
  a_carry_has_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      coder_packer_valid && coder_packer_carry && !held |->
      pend_fill != '0 && |(~pend & ~(PEND_W'({PEND_W{1'b1}}) >> pend_fill)));

  a_pending_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      coder_packer_valid |-> int'(fill_padded) <= PEND_W);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_used) + int'(queue_push_count) <= QUEUE_DEPTH);

  c_carry_into_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      coder_packer_valid && coder_packer_carry && held);

endmodule

bind bly_ec_packer bly_ec_packer_checker #(
    .PEND_W     (PEND_W),
    .FILL_W     (FILL_W),
    .QUEUE_PTR_W(QUEUE_PTR_W)
) u_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .coder_packer_valid(coder_packer_valid),
    .coder_packer_carry(coder_packer_carry),
    .held              (held),
    .pend              (pend),
    .pend_fill         (pend_fill),
    .fill_padded       (fill_padded),
    .queue_used        (queue_used),
    .queue_push_count  (queue_push_count)
);
