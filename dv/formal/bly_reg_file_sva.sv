module bly_reg_file_sva
  import bly_ctrl_pkg::*;
(
    input logic                  clk,
    input logic                  apb_rst_n,
    input logic                  apb_rst_gate,
    input logic                  core_rst_gate,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic [           1:0] ctx_reg_used,
    input logic                  ctrl_core_enable,
    input logic                  ctrl_mip_wr_valid
);

  // The checks start with the first register reset, because the state before it is random.
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) reset_seen_q <= 1'b1;
  end

  assign checking = apb_rst_n && reset_seen_q;

  // REFERENCE OF THE ACCESS RESPONSE
  logic aligned;
  logic in_map;
  logic read_only;
  logic mip;
  logic refused;
  logic expect_error;
  logic expect_error_q;
  logic expect_error_prev_q;  // decode of the cycle before, the setup of a MIP window write
  logic model_enable_q;
  logic access_done;

  assign aligned = (paddr[1:0] == 2'b00);
  assign mip = (paddr >= 16'h1000) && (paddr < 16'h2400);
  assign in_map = (paddr <= 16'h0028) || ((paddr >= 16'h0040) && (paddr <= 16'h0080)) || mip;
  assign read_only = (paddr == 16'h0000) || (paddr == 16'h0008) || (paddr == 16'h000C)
      || (paddr == 16'h0028);
  assign refused = model_enable_q || (ctx_reg_used != 2'b00) || (penable && !core_rst_gate)
      || (pstrb != 4'hF);
  assign expect_error = !aligned || !in_map || (pwrite && read_only) || (!pwrite && mip)
      || (pwrite && mip && refused);
  assign access_done = psel && penable && pready;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      model_enable_q <= 1'b0;
      expect_error_q <= 1'b0;
      expect_error_prev_q <= 1'b0;
    end else begin
      if (psel) expect_error_q <= expect_error;
      if (psel) expect_error_prev_q <= expect_error_q;
      if (access_done && pwrite && !pslverr && (paddr == 16'h0004) && pstrb[0]) begin
        model_enable_q <= pwdata[0];
      end
    end
  end

  // RESPONSE
  a_ready_out_of_reset :
  assert property (@(posedge clk) disable iff (!checking) pready |-> apb_rst_gate)
  else $error("pready high in register reset or its warning cycle");

  a_no_wait_state :
  assert property (@(posedge clk) disable iff (!checking) psel && penable && apb_rst_gate && $past(
      apb_rst_gate
  ) && !(pwrite && mip) |-> pready)
  else $error("wait state outside reset");

  a_mip_wait_state :
  assert property (@(posedge clk) disable iff (!checking)
      psel && !penable && pwrite && mip && apb_rst_gate && $past(apb_rst_gate)
      |=> !pready ##1 (pready || !apb_rst_gate))
  else $error("MIP table write without exactly one wait state");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!checking)
      access_done && pslverr && !pwrite |-> prdata == '0)
  else $error("read with pslverr returned data");

  a_error :
  assert property (@(posedge clk) disable iff (!checking)
      access_done |-> pslverr == (expect_error_q || (mip && !core_rst_gate)
      || (pwrite && mip && expect_error_prev_q)))
  else $error("pslverr differs from the register map");

  // REGISTERS
  a_enable :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_core_enable == (model_enable_q && apb_rst_gate))
  else $error("ENABLE differs from the writes to CTRL");

  a_mip_write :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_mip_wr_valid == (access_done && pwrite && mip && !pslverr))
  else $error("MIP table write without an accepted access, or an accepted one lost");

  a_id_read :
  assert property (@(posedge clk) disable iff (!checking)
      access_done && !pwrite && (paddr == 16'h0000) |-> prdata == ID_VALUE)
  else $error("ID read wrong");

  a_core_reset_read :
  assert property (@(posedge clk) disable iff (!checking)
      access_done && !pwrite && (paddr == 16'h0008) |-> prdata[4] == !core_rst_gate)
  else $error("STATUS.CORE_RESET differs from the core reset in the cycle the read completes");

  a_ctrl_read :
  assert property (@(posedge clk) disable iff (!checking)
      access_done && !pwrite && (paddr == 16'h0004) && !pslverr
      |-> (prdata[0] == $past(
      model_enable_q
  )) && (prdata[31:2] == '0))
  else $error("CTRL read does not return ENABLE as it stood before the access phase");

endmodule

bind bly_reg_file bly_reg_file_sva u_reg_file_sva (
    .clk              (clk),
    .apb_rst_n        (apb_rst_n),
    .apb_rst_gate     (apb_gate),
    .core_rst_gate    (core_gate),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pwdata           (pwdata),
    .pstrb            (pstrb),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .ctx_reg_used     (ctx_reg_used),
    .ctrl_core_enable (ctrl_core_enable),
    .ctrl_mip_wr_valid(ctrl_mip_wr_valid)
);
