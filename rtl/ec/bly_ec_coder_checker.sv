// Assertions of the code stage: record reads within the slot and the bit report deadline.
module bly_ec_coder_checker
  import bly_pkg::*;
  import bly_ec_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t                      seq_code_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           reading,
    input logic                           slot_half,
    input logic                           front_code_wr_valid,
    input logic      [BIN_BUF_ADDR_W-1:0] front_code_wr_addr,
    input logic                           code_rc_bits_valid
);

  localparam int REPORT_LAST_COUNT = MAX_GROUPS + 5;

  a_read_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading |-> seq_code_slot.busy && seq_code_slot.count <= SLOT_COUNT_W'(MAX_GROUPS));

  a_report_by_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_rc_bits_valid |-> seq_code_slot.busy &&
      seq_code_slot.count <= SLOT_COUNT_W'(REPORT_LAST_COUNT));

  a_no_write_to_read_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      reading && front_code_wr_valid |-> front_code_wr_addr[BIN_BUF_ADDR_W-1] != slot_half);

endmodule

bind bly_ec_coder bly_ec_coder_checker u_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .seq_code_slot      (seq_code_slot),
    .reading            (reading),
    .slot_half          (slot_half),
    .front_code_wr_valid(front_code_wr_valid),
    .front_code_wr_addr (front_code_wr_addr),
    .code_rc_bits_valid (code_rc_bits_valid)
);
