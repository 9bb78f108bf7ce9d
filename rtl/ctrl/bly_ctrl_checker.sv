// Assertions on the register file.
module bly_ctrl_checker
  import bly_ctrl_pkg::*;
(
    input logic                  clk,
    input logic                  apb_rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pready,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  pwrite,
    input logic                  enable_q,
    input logic [           1:0] ctx_reg_used,
    input logic                  ctrl_mip_wr_valid,
    input logic                  pending_q,
    input logic [           2:0] settle_q,
    input logic [NUM_EVENTS-1:0] irq_status_q,
    input logic [NUM_EVENTS-1:0] irq_enable_q,
    input logic                  irq
);

  // APB HOST RULES
  a_access_follows_setup :
  assert property (@(posedge clk) disable iff (!apb_rst_n) psel && !penable |=> psel && penable)
  else $error("APB access phase does not follow its setup phase");

  a_address_held :
  assert property (@(posedge clk) disable iff (!apb_rst_n) psel && !(penable && pready) |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ))
  else $error("APB address or direction changed inside a transfer");

  // MIP TABLE
  a_mip_write_idle :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      ctrl_mip_wr_valid |-> !enable_q && (ctx_reg_used == 2'b00))
  else $error("MIP table written while the encoder is enabled or busy");

  a_mip_write_completes :
  assert property (@(posedge clk) disable iff (!apb_rst_n)
      ctrl_mip_wr_valid |-> psel && penable && pready && pwrite)
  else $error("MIP table written in a cycle that completes no write access");

  // COMMIT
  a_settle_only_pending :
  assert property (@(posedge clk) disable iff (!apb_rst_n) (settle_q != 3'd0) |-> pending_q)
  else $error("commit settle count running without a pending bank");

  // INTERRUPT
  a_irq_level :
  assert property (@(posedge clk) disable iff (!apb_rst_n) ##1 irq == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("irq does not follow the masked status");

endmodule

bind bly_reg_file bly_ctrl_checker u_ctrl_checker (
    .clk              (clk),
    .apb_rst_n        (apb_rst_n),
    .psel             (psel),
    .penable          (penable),
    .pready           (pready),
    .paddr            (paddr),
    .pwrite           (pwrite),
    .enable_q         (enable_q),
    .ctx_reg_used     (ctx_reg_used),
    .ctrl_mip_wr_valid(ctrl_mip_wr_valid),
    .pending_q        (pending_q),
    .settle_q         (settle_q),
    .irq_status_q     (irq_status_q),
    .irq_enable_q     (irq_enable_q),
    .irq              (irq)
);
