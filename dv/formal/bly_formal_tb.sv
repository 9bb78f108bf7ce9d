`timescale 1ns / 1ps

module bly_formal_tb;

  import bly_pkg::*;
  import bly_ctrl_pkg::*;

  localparam int ROWS_LIMIT = 7;

  int unsigned cycles = 2000000;
  logic clk = 1'b0;

  always #1 clk = ~clk;

  // RESET
  logic rst_n_in = 1'b0;
  logic core_rst_n;
  logic core_rst_warn;
  logic core_rst_gate;
  logic core_rst_warn_next;
  logic core_rst_gate_next;

  bly_reset_sync u_core_sync (
      .clk          (clk),
      .rst_n_in     (rst_n_in),
      .rst_n_out    (core_rst_n),
      .rst_warn     (core_rst_warn),
      .rst_gate     (core_rst_gate),
      .rst_warn_next(core_rst_warn_next),
      .rst_gate_next(core_rst_gate_next)
  );

  // FRAME CONTEXTS
  logic                                ctrl_core_enable = 1'b0;
  bly_cfg_bank_t                       reg_ctx_bank = CFG_RESET;
  logic                                reg_ctx_bank_valid = 1'b1;
  logic           [FRAME_NUMBER_W-1:0] reg_ctx_frame_number = '0;
  logic                                sof_beat = 1'b0;
  logic           [        TIME_W-1:0] time_ns = '0;
  logic                                ctx_reg_sof_numbered;
  logic                                ctx_reg_bank_taken;
  logic           [               1:0] ctx_reg_used;
  logic           [               1:0] ctrl_input_ctx_used;
  logic                                input_ctrl_sof_ctx;
  logic                                ctrl_input_sof_grant;
  logic           [               1:0] seq_ctrl_ctx_release;
  logic           [               1:0] ctrl_seq_ctx_open;
  bly_frame_ctx_t [               1:0] ctrl_all_frame_ctx;
  logic                                core_ctrl_busy;
  logic                                ctx_ctrl_config_error;
  logic                                ctx_ctrl_no_free_context;

  // The start-of-frame decision of the input unit drives the frame contexts.
  bly_input_sof u_sof (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .rst_warn_next          (core_rst_warn_next),
      .ctrl_core_enable       (ctrl_core_enable),
      .luma_port_first_accept (sof_beat),
      .ctrl_input_ctx_used    (ctrl_input_ctx_used),
      .reg_input_bank_valid   (reg_ctx_bank_valid),
      .input_ctrl_sof_numbered(ctx_reg_sof_numbered),
      .input_ctrl_sof_open    (ctx_reg_bank_taken),
      .input_ctrl_sof_ctx     (input_ctrl_sof_ctx),
      .sof_grant_s1           (ctrl_input_sof_grant),
      .sof_config_error_s1    (ctx_ctrl_config_error),
      .sof_no_free_s1         (ctx_ctrl_no_free_context)
  );

  bly_frame_ctx u_frame_ctx (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .reg_ctx_bank        (reg_ctx_bank),
      .reg_ctx_bank_valid  (reg_ctx_bank_valid),
      .reg_ctx_frame_number(reg_ctx_frame_number),
      .ctx_reg_used        (ctx_reg_used),
      .input_ctrl_sof_open (ctx_reg_bank_taken),
      .input_ctrl_sof_ctx  (input_ctrl_sof_ctx),
      .time_ns             (time_ns),
      .ctrl_input_ctx_used (ctrl_input_ctx_used),
      .seq_ctrl_ctx_release(seq_ctrl_ctx_release),
      .ctrl_seq_ctx_open   (ctrl_seq_ctx_open),
      .ctrl_all_frame_ctx  (ctrl_all_frame_ctx),
      .core_ctrl_busy      (core_ctrl_busy)
  );

  // SEQUENCER
  logic                           input_seq_row_ready = 1'b0;
  logic           [CTU_ROW_W-1:0] input_seq_row = '0;
  logic                           input_seq_row_ctx = 1'b0;
  logic                           input_seq_frame_close = 1'b0;
  logic                           input_seq_frame_ctx = 1'b0;
  logic           [CTU_ROW_W-1:0] input_seq_frame_rows = '0;
  logic           [     QP_W-1:0] rc_seq_qp = '0;
  logic                           sched_seq_slot_end;
  logic                           sched_seq_slot_ctx;
  bly_slot_t                      seq_fetch_slot;
  bly_slot_t                      seq_search_slot;
  bly_slot_t                      seq_decide_slot;
  bly_slot_t                      seq_recon_slot;
  bly_slot_t                      seq_code_slot;
  logic                           seq_sched_push;
  bly_slot_desc_t                 seq_sched_slot;
  logic                           seq_ctrl_row_late;
  logic                           seq_ctrl_frame_done;

  bly_seq u_seq (
      .clk                  (clk),
      .core_rst_n           (core_rst_n),
      .ctrl_all_frame_ctx   (ctrl_all_frame_ctx),
      .ctrl_seq_ctx_open    (ctrl_seq_ctx_open),
      .input_seq_row_ready  (input_seq_row_ready),
      .input_seq_row        (input_seq_row),
      .input_seq_row_ctx    (input_seq_row_ctx),
      .input_seq_frame_close(input_seq_frame_close),
      .input_seq_frame_ctx  (input_seq_frame_ctx),
      .input_seq_frame_rows (input_seq_frame_rows),
      .sched_seq_slot_end   (sched_seq_slot_end),
      .sched_seq_slot_ctx   (sched_seq_slot_ctx),
      .rc_seq_qp            (rc_seq_qp),
      .seq_fetch_slot       (seq_fetch_slot),
      .seq_search_slot      (seq_search_slot),
      .seq_decide_slot      (seq_decide_slot),
      .seq_recon_slot       (seq_recon_slot),
      .seq_code_slot        (seq_code_slot),
      .seq_sched_push       (seq_sched_push),
      .seq_sched_slot       (seq_sched_slot),
      .seq_ctrl_ctx_release (seq_ctrl_ctx_release),
      .seq_ctrl_row_late    (seq_ctrl_row_late),
      .seq_ctrl_frame_done  (seq_ctrl_frame_done)
  );

  // SLOT SCHEDULER
  logic                                  sched_sbuf_rd_valid;
  logic            [   SLICE_ADDR_W-1:0] sched_sbuf_rd_addr;
  logic            [   SLICE_BEAT_W-1:0] sbuf_sched_rd_data = '0;
  bly_slice_info_t                       sbuf_sched_info = '0;
  logic                                  sched_sbuf_slot_done;
  logic                                  m_slice_tvalid;
  logic                                  m_slice_tready = 1'b1;
  logic            [   SLICE_BEAT_W-1:0] m_slice_tdata;
  logic                                  m_slice_tlast;
  logic            [                1:0] m_slice_tuser;
  logic                                  sched_ctrl_slice_sent;
  logic                                  sched_ctrl_slice_cut;
  logic                                  sched_ctrl_slice_dropped;
  logic                                  sched_ctrl_last_beat_stall;
  logic                                  sched_reg_slice_valid;
  logic            [PAYLOAD_BYTES_W-1:0] sched_reg_payload_bytes;
  logic            [PAYLOAD_BYTES_W-1:0] sched_reg_budget_bytes;
  logic            [      CTU_ROW_W-1:0] sched_reg_row;

  bly_slot_sched u_sched (
      .clk                       (clk),
      .core_rst_n                (core_rst_n),
      .core_rst_warn_next        (core_rst_warn_next),
      .ctrl_all_frame_ctx        (ctrl_all_frame_ctx),
      .seq_sched_push            (seq_sched_push),
      .seq_sched_slot            (seq_sched_slot),
      .sched_sbuf_rd_valid       (sched_sbuf_rd_valid),
      .sched_sbuf_rd_addr        (sched_sbuf_rd_addr),
      .sbuf_sched_rd_data        (sbuf_sched_rd_data),
      .sbuf_sched_info           (sbuf_sched_info),
      .sched_sbuf_slot_done      (sched_sbuf_slot_done),
      .m_slice_tvalid            (m_slice_tvalid),
      .m_slice_tready            (m_slice_tready),
      .m_slice_tdata             (m_slice_tdata),
      .m_slice_tlast             (m_slice_tlast),
      .m_slice_tuser             (m_slice_tuser),
      .sched_seq_slot_end        (sched_seq_slot_end),
      .sched_seq_slot_ctx        (sched_seq_slot_ctx),
      .sched_ctrl_slice_sent     (sched_ctrl_slice_sent),
      .sched_ctrl_slice_cut      (sched_ctrl_slice_cut),
      .sched_ctrl_slice_dropped  (sched_ctrl_slice_dropped),
      .sched_ctrl_last_beat_stall(sched_ctrl_last_beat_stall),
      .sched_reg_slice_valid     (sched_reg_slice_valid),
      .sched_reg_payload_bytes   (sched_reg_payload_bytes),
      .sched_reg_budget_bytes    (sched_reg_budget_bytes),
      .sched_reg_row             (sched_reg_row)
  );

  // REGISTER FILE
  logic                               preset_n_in = 1'b0;
  logic                               apb_rst_n;
  logic                               apb_rst_warn;
  logic                               apb_rst_gate;
  logic                               apb_rst_warn_next;
  logic                               apb_rst_gate_next;
  logic                               psel = 1'b0;
  logic                               penable = 1'b0;
  logic                               pwrite = 1'b0;
  logic          [    APB_ADDR_W-1:0] paddr = '0;
  logic          [    APB_DATA_W-1:0] pwdata = '0;
  logic          [    APB_STRB_W-1:0] pstrb = '0;
  logic          [    APB_DATA_W-1:0] prdata;
  logic                               pready;
  logic                               pslverr;
  logic                               reg_core_enable;
  bly_cfg_bank_t                      reg_bank;
  logic                               reg_bank_valid;
  logic          [FRAME_NUMBER_W-1:0] reg_frame_number;
  logic                               ctrl_mip_wr_prepare;
  logic                               ctrl_mip_wr_valid;
  logic          [    MIP_ADDR_W-1:0] ctrl_mip_wr_addr;
  logic          [    APB_DATA_W-1:0] ctrl_mip_wr_data;
  logic                               irq;
  bly_events_t                        unit_ctrl_events;

  bly_reset_sync u_apb_sync (
      .clk          (clk),
      .rst_n_in     (preset_n_in),
      .rst_n_out    (apb_rst_n),
      .rst_warn     (apb_rst_warn),
      .rst_gate     (apb_rst_gate),
      .rst_warn_next(apb_rst_warn_next),
      .rst_gate_next(apb_rst_gate_next)
  );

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
      .pprot                  (3'd0),
      .prdata                 (prdata),
      .pready                 (pready),
      .pslverr                (pslverr),
      .ctrl_core_enable       (reg_core_enable),
      .reg_ctx_bank           (reg_bank),
      .reg_ctx_bank_valid     (reg_bank_valid),
      .reg_ctx_frame_number   (reg_frame_number),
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

  // The register file's gate copy follows both synchronizers from the second edge on.
  a_gate_copy :
  assert property (@(posedge clk) ##1 u_regs.core_gate_q == (core_rst_gate && apb_rst_gate))
  else $error("register file gate copy differs from the synchronizers");

  always_comb begin
    unit_ctrl_events                 = '0;
    unit_ctrl_events.slice_sent      = sched_ctrl_slice_sent;
    unit_ctrl_events.slice_cut       = sched_ctrl_slice_cut;
    unit_ctrl_events.slice_dropped   = sched_ctrl_slice_dropped;
    unit_ctrl_events.last_beat_stall = sched_ctrl_last_beat_stall;
    unit_ctrl_events.frame_done      = seq_ctrl_frame_done;
  end

  // APB HOST
  // Addresses cover every register, the counters, both ends of the MIP window, holes past the
  // map and unaligned offsets.
  localparam logic [APB_ADDR_W-1:0] HOST_ADDRESSES[16] = '{
      16'h0000,
      16'h0004,
      16'h0008,
      16'h000C,
      16'h0010,
      16'h0020,
      16'h0024,
      16'h0028,
      16'h002C,
      16'h0040,
      16'h0080,
      16'h0084,
      16'h1000,
      16'h23FC,
      16'h2400,
      16'h8000
  };

  function automatic logic [APB_ADDR_W-1:0] random_address();
    logic [APB_ADDR_W-1:0] address;
    address = HOST_ADDRESSES[$urandom_range(0, 15)];
    if ($urandom_range(0, 9) == 0) address = address + APB_ADDR_W'($urandom_range(1, 3));
    return address;
  endfunction

  always @(posedge clk) begin
    if (psel && !penable) begin
      penable <= 1'b1;
    end else if (!psel || pready) begin
      penable <= 1'b0;
      psel    <= ($urandom_range(0, 3) == 0);
      pwrite  <= 1'($urandom);
      paddr   <= random_address();
      pwdata  <= {$urandom} & (($urandom_range(0, 1) == 0) ? 32'h0000_0001 : 32'hFFFF_FFFF);
      pstrb   <= ($urandom_range(0, 3) == 0) ? APB_STRB_W'($urandom) : 4'hF;
    end
  end

  // STIMULUS STATE
  // Rows and closures follow the frame contexts in use, and the queue of four ready rows is
  // never overfilled, as the input unit guarantees.
  logic [1:0] closed;
  int rows_in_flight[2];
  int reset_age;
  int hold_reset;
  int hold_preset;
  int stall_left;

  function automatic bly_cfg_bank_t random_bank();
    bly_cfg_bank_t bank;
    int columns;
    columns = 4 + int'($urandom_range(0, 6));
    bank = CFG_RESET;
    bank.width = PIXEL_W'(16 * columns - 2 * int'($urandom_range(0, 7)));
    bank.height = PIXEL_W'(16 * int'($urandom_range(1, 20)));
    bank.depth = bly_depth_e'($urandom_range(0, 2));
    bank.chroma_420 = 1'($urandom);
    bank.mip_en = 1'($urandom);
    bank.bpp16 = BPP16_W'($urandom_range(BPP16_MIN, BPP16_MAX));
    bank.base_qp = QP_W'($urandom_range(0, QP_MAX_8BIT));
    bank.slot_offset =
        OFFSET_W'((columns + 4) * SLOT_CYCLES + T_FLUSH + int'($urandom_range(0, 600)));
    return bank;
  endfunction

  // COUNTS
  int grants;
  int refusals;
  int releases;
  int row_starts;
  int handoffs;
  int slices_sent;
  int slices_cut;
  int slices_dropped;
  int last_beat_stalls;
  int resets;
  int presets;
  int accesses;
  int access_errors;
  int mip_writes;

  // DRIVE
  always @(posedge clk) begin
    int candidate;
    int stall_draw;

    time_ns               <= time_ns + TIME_W'(2);
    rc_seq_qp             <= QP_W'($urandom_range(0, 63));
    sbuf_sched_rd_data    <= {$urandom, $urandom};
    sof_beat              <= ($urandom_range(0, 2999) == 0) || (sof_beat && $urandom_range(0, 3) == 0);
    input_seq_row_ready   <= 1'b0;
    input_seq_frame_close <= 1'b0;

    if ($urandom_range(0, 199) == 0) reg_ctx_bank <= random_bank();
    if ($urandom_range(0, 99) == 0) reg_ctx_bank_valid <= ($urandom_range(0, 9) != 0);
    if ($urandom_range(0, 19999) == 0) ctrl_core_enable <= !ctrl_core_enable;
    if (ctx_reg_sof_numbered) reg_ctx_frame_number <= reg_ctx_frame_number + 1'b1;
    if ($urandom_range(0, 99) == 0) begin
      sbuf_sched_info.payload_bytes <= PAYLOAD_BYTES_W'($urandom_range(0, 200));
      sbuf_sched_info.qp <= QP_W'($urandom_range(0, 63));
    end

    // stream back-pressure, short stalls of one to four cycles and a rare long one
    if (stall_left > 0) begin
      stall_left     <= stall_left - 1;
      m_slice_tready <= 1'b0;
    end else begin
      stall_draw = int'($urandom_range(0, 2999));
      m_slice_tready <= (stall_draw >= 40);
      if (stall_draw < 40) stall_left <= int'($urandom_range(0, 3));
      if (stall_draw == 0) stall_left <= int'($urandom_range(10, 3000));
      // aim some stalls at the last beat of a slot
      if (u_sched.load_last && (stall_draw % 4 == 1)) begin
        m_slice_tready <= 1'b0;
        stall_left     <= int'($urandom_range(0, 3));
      end
    end

    // register reset, rarer than the core reset
    if (hold_preset > 0) begin
      hold_preset <= hold_preset - 1;
      preset_n_in <= 1'b0;
    end else begin
      preset_n_in <= 1'b1;
      if ($urandom_range(0, 299999) == 0) begin
        hold_preset <= int'($urandom_range(4, 12));
        presets <= presets + 1;
      end
    end

    // core reset under traffic
    if (hold_reset > 0) begin
      hold_reset <= hold_reset - 1;
      rst_n_in   <= 1'b0;
    end else begin
      rst_n_in <= 1'b1;
      if ($urandom_range(0, 149999) == 0) begin
        hold_reset <= int'($urandom_range(4, 12));
        resets <= resets + 1;
      end
    end

    // frame bookkeeping of the environment
    if (!core_rst_n) begin
      closed         <= 2'b00;
      rows_in_flight <= '{0, 0};
      reset_age      <= 0;
    end else begin
      reset_age <= reset_age + 1;
      for (int entry = 0; entry < 2; entry++) begin
        if (ctrl_seq_ctx_open[entry]) begin
          closed[entry]         <= 1'b0;
          rows_in_flight[entry] <= 0;
        end else begin
          rows_in_flight[entry] <= rows_in_flight[entry]
              + ((input_seq_row_ready && (input_seq_row_ctx == 1'(entry))) ? 1 : 0)
              - ((sched_seq_slot_end && (sched_seq_slot_ctx == 1'(entry))) ? 1 : 0);
          if (input_seq_frame_close && (input_seq_frame_ctx == 1'(entry))) begin
            closed[entry] <= 1'b1;
          end
        end
      end

      candidate = int'($urandom_range(0, 1));
      if ((reset_age > 4) && ($urandom_range(
              0, 1199
          ) == 0) && ctx_reg_used[candidate] && !ctrl_seq_ctx_open[candidate] && !closed[candidate]
              && !(input_seq_frame_close && (input_seq_frame_ctx == 1'(candidate))) &&
              (rows_in_flight[candidate] < ROWS_LIMIT - 1) && (u_seq.queued_q < 3'd3) &&
              !input_seq_row_ready) begin
        input_seq_row_ready <= 1'b1;
        input_seq_row_ctx   <= 1'(candidate);
        input_seq_row       <= CTU_ROW_W'($urandom_range(0, 20));
      end

      candidate = int'($urandom_range(0, 1));
      if (($urandom_range(
              0, 5999
          ) == 0) && ctx_reg_used[candidate] && !ctrl_seq_ctx_open[candidate] &&
              !closed[candidate] && !input_seq_frame_close) begin
        input_seq_frame_close <= 1'b1;
        input_seq_frame_ctx   <= 1'(candidate);
      end
    end
  end

  always @(posedge clk) begin
    if (core_rst_n) begin
      grants           <= grants + int'(ctrl_input_sof_grant);
      refusals         <= refusals + int'(ctx_ctrl_no_free_context || ctx_ctrl_config_error);
      releases         <= releases + int'(seq_ctrl_ctx_release != 2'b00);
      row_starts       <= row_starts + int'(seq_sched_push);
      handoffs         <= handoffs + int'(seq_code_slot.start);
      slices_sent      <= slices_sent + int'(sched_ctrl_slice_sent);
      slices_cut       <= slices_cut + int'(sched_ctrl_slice_cut);
      slices_dropped   <= slices_dropped + int'(sched_ctrl_slice_dropped);
      last_beat_stalls <= last_beat_stalls + int'(sched_ctrl_last_beat_stall);
    end
    if (apb_rst_n) begin
      accesses      <= accesses + int'(psel && penable && pready);
      access_errors <= access_errors + int'(psel && penable && pready && pslverr);
      mip_writes    <= mip_writes + int'(ctrl_mip_wr_valid);
    end
  end

  // RUN
  initial begin
    void'($value$plusargs("cycles=%d", cycles));
    reg_ctx_bank = random_bank();
    hold_reset   = 6;
    hold_preset  = 6;
    repeat (cycles) @(posedge clk);
    $display("BLY_FORMAL_SIM cycles %0d grants %0d refusals %0d releases %0d row starts %0d",
             cycles, grants, refusals, releases, row_starts);
    $display(
        "BLY_FORMAL_SIM code slots %0d sent %0d cut %0d dropped %0d last beat stalls %0d resets %0d",
        handoffs, slices_sent, slices_cut, slices_dropped, last_beat_stalls, resets);
    $display("BLY_FORMAL_SIM accesses %0d errors %0d MIP writes %0d register resets %0d", accesses,
             access_errors, mip_writes, presets);
    if ((accesses == 0) || (access_errors == 0) || (mip_writes == 0) || (presets == 0)
        || (grants == 0) || (refusals == 0) || (releases == 0) || (row_starts == 0)
        || (handoffs == 0) || (slices_sent == 0) || (slices_cut == 0) || (slices_dropped == 0)
        || (last_beat_stalls == 0) || (resets == 0)) begin
      $display("BLY_FORMAL_SIM FAIL some event never happened, so some properties ran vacuously");
    end else begin
      $display("BLY_FORMAL_SIM PASS");
    end
    $finish;
  end

endmodule
