`timescale 1ps / 1ps

module bly_tb_top;

  import bly_pkg::*;
  import bly_tb_pkg::*;

  localparam int HALF_PERIOD_PS = 1042;

  // CLOCK, RESETS AND PORTS
  logic        clk = 0;
  logic        rst_n = 0;
  logic        preset_n = 0;
  logic [63:0] time_ns;

  logic        s_luma_tvalid;
  logic        s_luma_tready;
  logic [31:0] s_luma_tdata;
  logic        s_luma_tlast;
  logic        s_luma_tuser;
  logic        s_chroma_tvalid;
  logic        s_chroma_tready;
  logic [31:0] s_chroma_tdata;
  logic        s_chroma_tlast;
  logic        s_chroma_tuser;

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  logic        m_slice_tvalid;
  logic        m_slice_tready;
  logic [63:0] m_slice_tdata;
  logic        m_slice_tlast;
  logic [ 1:0] m_slice_tuser;
  logic        irq;

  initial forever #(HALF_PERIOD_PS) clk = ~clk;

  // The state before the first reset reaches the logic is undefined, so the bound checkers start
  // one edge later.
  initial begin
    $assertoff;
    repeat (RESET_EDGES + 1) @(posedge clk);
    $asserton;
  end

  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DEVICES
  bly_tb_time_base time_base (
      .clk    (clk),
      .time_ns(time_ns)
  );

  bly_tb_apb_host apb (
      .clk    (clk),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  bly_tb_isp isp (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_luma_tvalid  (s_luma_tvalid),
      .s_luma_tready  (s_luma_tready),
      .s_luma_tdata   (s_luma_tdata),
      .s_luma_tlast   (s_luma_tlast),
      .s_luma_tuser   (s_luma_tuser),
      .s_chroma_tvalid(s_chroma_tvalid),
      .s_chroma_tready(s_chroma_tready),
      .s_chroma_tdata (s_chroma_tdata),
      .s_chroma_tlast (s_chroma_tlast),
      .s_chroma_tuser (s_chroma_tuser),
      .time_ns        (time_ns)
  );

  bly_tb_serializer serializer (
      .clk           (clk),
      .rst_n         (rst_n),
      .m_slice_tvalid(m_slice_tvalid),
      .m_slice_tready(m_slice_tready),
      .m_slice_tdata (m_slice_tdata),
      .m_slice_tlast (m_slice_tlast),
      .m_slice_tuser (m_slice_tuser)
  );

  bly_venc_top #(
      .MAX_WIDTH(MAX_WIDTH_LIMIT)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .preset_n       (preset_n),
      .s_luma_tvalid  (s_luma_tvalid),
      .s_luma_tready  (s_luma_tready),
      .s_luma_tdata   (s_luma_tdata),
      .s_luma_tlast   (s_luma_tlast),
      .s_luma_tuser   (s_luma_tuser),
      .s_chroma_tvalid(s_chroma_tvalid),
      .s_chroma_tready(s_chroma_tready),
      .s_chroma_tdata (s_chroma_tdata),
      .s_chroma_tlast (s_chroma_tlast),
      .s_chroma_tuser (s_chroma_tuser),
      .time_ns        (time_ns),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .m_slice_tvalid (m_slice_tvalid),
      .m_slice_tready (m_slice_tready),
      .m_slice_tdata  (m_slice_tdata),
      .m_slice_tlast  (m_slice_tlast),
      .m_slice_tuser  (m_slice_tuser),
      .irq            (irq)
  );

  // INTERNAL PROBES
  // Only the unit signals named in the microarchitecture document are probed, and the
  // reconstruction writes of the reconstruct lanes.
  logic                                 recon_obs_valid;
  bly_token_t                           recon_obs_token;
  logic                                 recon_obs_fallback;
  bly_sample_t [  CTU_LUMA_SAMPLES-1:0] recon_obs_luma;
  bly_sample_t [CTU_CHROMA_SAMPLES-1:0] recon_obs_cb;
  bly_sample_t [CTU_CHROMA_SAMPLES-1:0] recon_obs_cr;

  bly_tb_recon_monitor recon_monitor (
      .clk           (clk),
      .rst_n         (dut.core_rst_n),
      .slot          (dut.u_recon_stage.seq_recon_slot),
      .commit        (dut.u_recon_stage.ec_recon_commit),
      .luma_valid    (dut.u_recon_stage.u_luma.rebuilt_valid),
      .luma_tu       (dut.u_recon_stage.u_luma.rebuilt_tu),
      .luma_beat     (dut.u_recon_stage.u_luma.rebuilt_beat),
      .luma_samples  (dut.u_recon_stage.u_luma.rebuilt_samples),
      .chroma_valid  (dut.u_recon_stage.u_chroma.rebuilt_valid),
      .chroma_tu     (dut.u_recon_stage.u_chroma.rebuilt_tu),
      .chroma_beat   (dut.u_recon_stage.u_chroma.rebuilt_beat),
      .chroma_samples(dut.u_recon_stage.u_chroma.rebuilt_samples),
      .flat          (dut.u_recon_stage.fallback_top_flat),
      .obs_valid     (recon_obs_valid),
      .obs_token     (recon_obs_token),
      .obs_fallback  (recon_obs_fallback),
      .obs_luma      (recon_obs_luma),
      .obs_cb        (recon_obs_cb),
      .obs_cr        (recon_obs_cr)
  );

  always @(posedge clk) begin
    if (recon_obs_valid) begin
      automatic bly_tb_ctu ctu = new();
      ctu.cycle = cycle;
      ctu.token = recon_obs_token;
      ctu.fallback = recon_obs_fallback;
      foreach (ctu.luma[i]) ctu.luma[i] = recon_obs_luma[i];
      foreach (ctu.cb[i]) ctu.cb[i] = recon_obs_cb[i];
      foreach (ctu.cr[i]) ctu.cr[i] = recon_obs_cr[i];
      observed_ctus.push_back(ctu);
    end
  end

  // The decision record is stable through reconstruct's slot, so it is taken at count 0. Quadrant
  // splits are ignored when the CTU is not split.
  always @(posedge clk) begin
    if (dut.core_rst_n && dut.seq_recon_slot.start) begin
      automatic bly_tb_decision decision = new();
      decision.cycle = cycle;
      decision.token = dut.seq_recon_slot.token;
      decision.partition = 0;
      if (dut.decide_recon_decision.split16)
        decision.partition = 1 | int'(dut.decide_recon_decision.split8) << 1;
      decision.qp = int'(dut.decide_recon_decision.qp);
      observed_decisions.push_back(decision);
    end
  end

  bly_tb_stage_probe #(
      .NAME("fetch")
  ) fetch_probe (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (dut.seq_fetch_slot)
  );

  bly_tb_stage_probe #(
      .NAME("search")
  ) search_probe (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (dut.seq_search_slot)
  );

  bly_tb_stage_probe #(
      .NAME("decide")
  ) decide_probe (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (dut.seq_decide_slot)
  );

  bly_tb_stage_probe #(
      .NAME("recon")
  ) recon_probe (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (dut.seq_recon_slot)
  );

  bly_tb_stage_probe #(
      .NAME("code")
  ) code_probe (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (dut.seq_code_slot)
  );

  // MIP TABLE COPIES
  // Each monitor mirrors the rows that one copy's RAM takes, with the reset warning that blocks
  // the wrapper.
  bly_tb_mip_monitor #(
      .ROWS     (bly_xform_pkg::MIP_ROWS),
      .ROW_BYTES(bly_xform_pkg::MIP_ROW_BYTES)
  ) search_mip_monitor (
      .clk        (clk),
      .write_taken(dut.u_search_stage.u_mip_table.ram_enable
                   && dut.u_search_stage.u_mip_table.ram_write
                   && !dut.u_search_stage.u_mip_table.rst_warn),
      .address    (dut.u_search_stage.u_mip_table.ram_address),
      .write_data (dut.u_search_stage.u_mip_table.merged_row)
  );

  bly_tb_mip_monitor #(
      .ROWS     (bly_xform_pkg::MIP_ROWS),
      .ROW_BYTES(bly_xform_pkg::MIP_ROW_BYTES)
  ) decide_mip_monitor (
      .clk        (clk),
      .write_taken(dut.u_decide_stage.u_predict.u_mip_table.ram_enable
                   && dut.u_decide_stage.u_predict.u_mip_table.ram_write
                   && !dut.u_decide_stage.u_predict.u_mip_table.rst_warn),
      .address    (dut.u_decide_stage.u_predict.u_mip_table.ram_address),
      .write_data (dut.u_decide_stage.u_predict.u_mip_table.merged_row)
  );

  bly_tb_mip_monitor #(
      .ROWS     (bly_xform_pkg::MIP_ROWS),
      .ROW_BYTES(bly_xform_pkg::MIP_ROW_BYTES)
  ) recon_mip_monitor (
      .clk        (clk),
      .write_taken(dut.u_recon_stage.u_mip_table.ram_enable
                   && dut.u_recon_stage.u_mip_table.ram_write
                   && !dut.u_recon_stage.u_mip_table.rst_warn),
      .address    (dut.u_recon_stage.u_mip_table.ram_address),
      .write_data (dut.u_recon_stage.u_mip_table.merged_row)
  );

  // Frames are given their context entry one edge after their start-of-frame beat, when the
  // registered request meets the range check of the bank that the frame contexts take.
  bly_tb_frame ctx_frame[2];
  bly_tb_frame sof_frame;

  always @(posedge clk) begin
    if (dut.input_ctrl_sof_numbered && sof_frame != null) begin
      sof_frame.granted = dut.input_ctrl_sof_open && dut.reg_ctx_bank_valid;
      if (sof_frame.granted) begin
        sof_frame.ctx = int'(dut.input_ctrl_sof_ctx);
        ctx_frame[dut.input_ctrl_sof_ctx] = sof_frame;
      end
    end
    sof_frame = (dut.s_luma_tvalid && dut.s_luma_tready && dut.s_luma_tuser[0]) ? isp.current : null;
  end

  `include "bly_tb_scoreboard.svh"
  `include "bly_tb_tests.svh"
  `include "bly_tb_register_tests.svh"
  `include "bly_tb_mip_tests.svh"
  `include "bly_tb_gap_tests.svh"
  `include "bly_tb_mode_tests.svh"
  `include "bly_tb_search_mip_tests.svh"
  `include "bly_tb_defect_tests.svh"
  `include "bly_tb_lead_tests.svh"

endmodule
