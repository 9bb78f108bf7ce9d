module bly_reg_file_formal
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic preset_n_in,
    input logic core_rst_gate_next,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [           2:0] pprot,

    input logic                              ctx_reg_sof_numbered,
    input logic                              ctx_reg_bank_taken,
    input logic        [                1:0] ctx_reg_used,
    input bly_events_t                       unit_ctrl_events,
    input logic                              sched_reg_slice_valid,
    input logic        [PAYLOAD_BYTES_W-1:0] sched_reg_payload_bytes,
    input logic        [PAYLOAD_BYTES_W-1:0] sched_reg_budget_bytes,
    input logic        [      CTU_ROW_W-1:0] sched_reg_row
);

  // RESET
  logic apb_rst_n;
  logic apb_rst_warn;
  logic apb_rst_gate;
  logic apb_rst_warn_next;
  logic apb_rst_gate_next;
  logic core_rst_gate;
  logic init_q = 1'b1;

  bly_reset_sync u_apb_sync (
      .clk          (clk),
      .rst_n_in     (preset_n_in),
      .rst_n_out    (apb_rst_n),
      .rst_warn     (apb_rst_warn),
      .rst_gate     (apb_rst_gate),
      .rst_warn_next(apb_rst_warn_next),
      .rst_gate_next(apb_rst_gate_next)
  );

  // The core gate is free here, so the unit's own copy of it stands for the gate of each cycle.
  assign core_rst_gate = u_regs.core_gate;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !apb_rst_n);

  // REGISTER FILE
  logic          [    APB_DATA_W-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               ctrl_core_enable;
  bly_cfg_bank_t                      reg_ctx_bank;
  logic                               reg_ctx_bank_valid;
  logic          [FRAME_NUMBER_W-1:0] reg_ctx_frame_number;
  logic                               ctrl_mip_wr_prepare;
  logic                               ctrl_mip_wr_valid;
  logic          [    MIP_ADDR_W-1:0] ctrl_mip_wr_addr;
  logic          [    APB_DATA_W-1:0] ctrl_mip_wr_data;
  logic                               irq;

  bly_reg_file #(
      .MAX_WIDTH(1280)
  ) u_regs (
      .clk                    (clk),
      .apb_rst_n              (apb_rst_n),
      .apb_rst_gate_next      (apb_rst_gate_next),
      .core_rst_gate_next     (core_rst_gate_next),
      .psel                   (psel),
      .penable                (penable),
      .pwrite                 (pwrite),
      .paddr                  (paddr),
      .pwdata                 (pwdata),
      .pstrb                  (pstrb),
      .pprot                  (pprot),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .ctrl_core_enable       (ctrl_core_enable),
      .reg_ctx_bank           (reg_ctx_bank),
      .reg_ctx_bank_valid     (reg_ctx_bank_valid),
      .reg_ctx_frame_number   (reg_ctx_frame_number),
      .ctx_reg_sof_numbered   (ctx_reg_sof_numbered),
      .ctx_reg_bank_taken     (ctx_reg_bank_taken),
      .ctx_reg_used           (ctx_reg_used),
      .unit_ctrl_events       (unit_ctrl_events),
      .sched_reg_slice_valid  (sched_reg_slice_valid),
      .sched_reg_payload_bytes(sched_reg_payload_bytes),
      .sched_reg_budget_bytes (sched_reg_budget_bytes),
      .sched_reg_row          (sched_reg_row),
      .ctrl_mip_wr_prepare    (ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid      (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr       (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data       (ctrl_mip_wr_data),
      .irq                    (irq)
  );

  // APB HOST
  logic                  psel_q;
  logic                  penable_q;
  logic                  pready_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [APB_STRB_W-1:0] pstrb_q;
  logic                  gate_q;
  logic                  in_transfer;

  always_ff @(posedge clk) begin
    psel_q    <= psel && !init_q;
    penable_q <= penable;
    pready_q  <= pready;
    pwrite_q  <= pwrite;
    paddr_q   <= paddr;
    pwdata_q  <= pwdata;
    pstrb_q   <= pstrb;
    gate_q    <= apb_rst_gate && !init_q;
  end

  assign in_transfer = psel_q && !(penable_q && pready_q);

  always_comb begin
    assume (!penable || psel);
    assume (!(psel_q && !penable_q) || (psel && penable));
    assume (!(psel_q && penable_q && !pready_q) || (psel && penable));
    assume (!penable || (psel_q && !(penable_q && pready_q)));
    assume (!in_transfer || ((pwrite == pwrite_q) && (paddr == paddr_q) && (pwdata == pwdata_q)
        && (pstrb == pstrb_q)));
  end

  // REFERENCE OF THE ACCESS RESPONSE
  // Decode follows the register map of the Interface specification. The response reflects
  // the state in the cycle before the access phase completes.
  logic aligned;
  logic in_map;
  logic read_only;
  logic mip;
  logic refused;
  logic expect_error;
  logic expect_error_q;
  logic expect_error_prev_q;
  logic model_enable_q;
  logic model_enable_prev_q;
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

  always_ff @(posedge clk) model_enable_prev_q <= model_enable_q;

  // PROPERTIES
  always_comb begin
    if (apb_rst_n) begin
      assert (!pready || apb_rst_gate);
      assert (!(psel && penable && apb_rst_gate && gate_q && !(pwrite && mip)) || pready);
      assert (!(psel && penable && pwrite && mip && psel_q && !penable_q) || !pready);
      assert (!(access_done && pslverr && !pwrite) || (prdata == '0));
      assert (!access_done || (pslverr == (expect_error_q || (mip && !core_rst_gate)
          || (pwrite && mip && expect_error_prev_q))));
      assert (ctrl_core_enable == (model_enable_q && apb_rst_gate));
      assert (ctrl_mip_wr_valid == (access_done && pwrite && mip && !pslverr));
      assert (!(access_done && !pwrite && (paddr == 16'h0000)) || (prdata == ID_VALUE));
      assert (!(access_done && !pwrite && (paddr == 16'h0008)) || (prdata[4] == !core_rst_gate));
      assert (!(access_done && !pwrite && (paddr == 16'h0004) && !pslverr)
          || ((prdata[0] == model_enable_prev_q) && (prdata[31:2] == '0)));

      // The enable register matches the reference, a lemma for k-induction.
      assert (u_regs.enable_q == model_enable_q);
    end
    if (!init_q) assert (u_regs.apb_gate == apb_rst_gate);
  end

endmodule
