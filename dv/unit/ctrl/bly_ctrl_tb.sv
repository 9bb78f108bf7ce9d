// Unit testbench of the reset synchronizers, register file and frame contexts.
`timescale 1ns / 100ps

module bly_ctrl_tb;

  import bly_pkg::*;
  import bly_ctrl_pkg::*;

  // Values below are typed in from the Interface specification, not taken from the RTL packages.
  localparam logic [15:0] A_ID = 16'h000;
  localparam logic [15:0] A_CTRL = 16'h004;
  localparam logic [15:0] A_STATUS = 16'h008;
  localparam logic [15:0] A_FRAME_NUMBER = 16'h00C;
  localparam logic [15:0] A_SIZE = 16'h010;
  localparam logic [15:0] A_FORMAT = 16'h014;
  localparam logic [15:0] A_RATE = 16'h018;
  localparam logic [15:0] A_OFFSET = 16'h01C;
  localparam logic [15:0] A_IRQ_STATUS = 16'h020;
  localparam logic [15:0] A_IRQ_ENABLE = 16'h024;
  localparam logic [15:0] A_LAST_SLICE = 16'h028;
  localparam logic [15:0] A_COUNTERS = 16'h040;
  localparam logic [15:0] A_PAYLOAD = 16'h07C;
  localparam logic [15:0] A_BUDGET = 16'h080;
  localparam logic [15:0] A_MIP = 16'h1000;
  localparam int EVENTS = 15;
  localparam int BIT_CONFIG_ERROR = 7;
  localparam int BIT_FRAME_DROP = 8;

  // CLOCK AND EDGE COUNT
  logic   clk = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT
  logic rst_n_raw;
  logic preset_n_raw;
  logic core_rst_n;
  logic core_rst_warn;
  logic core_rst_gate;
  logic core_rst_gate_next;
  logic apb_rst_n;
  logic apb_rst_warn;
  logic apb_rst_gate;
  logic apb_rst_gate_next;

  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic core_enable;
  bly_cfg_bank_t bank;
  logic bank_valid;
  logic [FRAME_NUMBER_W-1:0] frame_number;
  logic numbered;
  logic taken;
  logic [1:0] used;
  bly_events_t tb_events;
  bly_events_t events;
  logic fill_valid;
  logic [15:0] fill_payload;
  logic [15:0] fill_budget;
  logic [7:0] fill_row;
  logic mip_prepare;
  logic mip_valid;
  logic [MIP_ADDR_W-1:0] mip_addr;
  logic [31:0] mip_data;
  logic irq;

  logic sof;
  logic [63:0] time_ns;
  logic core_rst_warn_next;
  logic sof_open;
  logic grant;
  logic grant_ctx;
  logic [1:0] ctx_used;
  logic config_error_s1;
  logic no_free_s1;
  logic [1:0] release_entry;
  logic [1:0] ctx_open;
  bly_frame_ctx_t [1:0] all_ctx;
  logic busy;
  logic config_error;
  logic no_free_context;

  bly_reset_sync u_core_reset (
      .clk          (clk),
      .rst_n_in     (rst_n_raw),
      .rst_n_out    (core_rst_n),
      .rst_warn     (core_rst_warn),
      .rst_gate     (core_rst_gate),
      .rst_warn_next(core_rst_warn_next),
      .rst_gate_next(core_rst_gate_next)
  );

  bly_reset_sync u_apb_reset (
      .clk          (clk),
      .rst_n_in     (preset_n_raw),
      .rst_n_out    (apb_rst_n),
      .rst_warn     (apb_rst_warn),
      .rst_gate     (apb_rst_gate),
      .rst_warn_next(),
      .rst_gate_next(apb_rst_gate_next)
  );

  // The input registers the outcome of s1 before it leaves as an event, as here.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      config_error    <= 1'b0;
      no_free_context <= 1'b0;
    end else begin
      config_error    <= config_error_s1;
      no_free_context <= no_free_s1;
    end
  end

  always_comb begin
    events = tb_events;
    events.config_error = tb_events.config_error | config_error;
    events.no_free_context = tb_events.no_free_context | no_free_context;
  end

  bly_reg_file u_reg_file (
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
      .ctrl_core_enable       (core_enable),
      .reg_ctx_bank           (bank),
      .reg_ctx_bank_valid     (bank_valid),
      .reg_ctx_frame_number   (frame_number),
      .ctx_reg_sof_numbered   (numbered),
      .ctx_reg_bank_taken     (taken),
      .ctx_reg_used           (used),
      .unit_ctrl_events       (events),
      .sched_reg_slice_valid  (fill_valid),
      .sched_reg_payload_bytes(fill_payload),
      .sched_reg_budget_bytes (fill_budget),
      .sched_reg_row          (fill_row),
      .ctrl_mip_wr_prepare    (mip_prepare),
      .ctrl_mip_wr_valid      (mip_valid),
      .ctrl_mip_wr_addr       (mip_addr),
      .ctrl_mip_wr_data       (mip_data),
      .irq                    (irq)
  );

  // The start-of-frame decision of the input unit stands in for the input.
  bly_input_sof u_sof (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .rst_warn_next          (core_rst_warn_next),
      .ctrl_core_enable       (core_enable),
      .luma_port_first_accept (sof),
      .ctrl_input_ctx_used    (ctx_used),
      .reg_input_bank_valid   (bank_valid),
      .input_ctrl_sof_numbered(numbered),
      .input_ctrl_sof_open    (sof_open),
      .input_ctrl_sof_ctx     (grant_ctx),
      .sof_grant_s1           (grant),
      .sof_config_error_s1    (config_error_s1),
      .sof_no_free_s1         (no_free_s1)
  );

  assign taken = sof_open;

  bly_frame_ctx u_frame_ctx (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .reg_ctx_bank        (bank),
      .reg_ctx_bank_valid  (bank_valid),
      .reg_ctx_frame_number(frame_number),
      .ctx_reg_used        (used),
      .input_ctrl_sof_open (sof_open),
      .input_ctrl_sof_ctx  (grant_ctx),
      .time_ns             (time_ns),
      .ctrl_input_ctx_used (ctx_used),
      .seq_ctrl_ctx_release(release_entry),
      .ctrl_seq_ctx_open   (ctx_open),
      .ctrl_all_frame_ctx  (all_ctx),
      .core_ctrl_busy      (busy)
  );

  // CHECKS
  int errors = 0;
  int checks = 0;

  function automatic void expect_equal(string what, longint unsigned got, longint unsigned want);
    checks++;
    if (got !== want) begin
      errors++;
      $display("BLY_TB ERROR at edge %0d: %s is 0x%0h, expected 0x%0h", cycle, what, got, want);
    end
  endfunction

  // APB HOST
  // Signals change at the falling edge, so every access has a known completion edge.
  logic   sof_in_access;
  longint done_edge;
  int     last_waits;

  task automatic apb(input bit write, input logic [15:0] address, input logic [31:0] data,
                     input logic [3:0] strobe, output logic [31:0] read_data, output bit error);
    int waited;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = write ? data : '0;
    pstrb = write ? strobe : '0;
    @(negedge clk);
    penable = 1'b1;
    waited  = 0;
    forever begin
      #0.5;
      if (pready) break;
      waited++;
      if (waited > 1000) $fatal(1, "BLY_TB FAIL: pready stuck low");
      @(negedge clk);
    end
    if (sof_in_access) pulse_sof_now();
    last_waits = waited;
    read_data = prdata;
    error = pslverr;
    done_edge = cycle + 1;
    @(posedge clk);
    #0.2;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write_reg(input logic [15:0] address, input logic [31:0] data,
                           input logic [3:0] strobe = 4'hF, input bit want_error = 1'b0);
    logic [31:0] unused_data;
    bit error;
    apb(1'b1, address, data, strobe, unused_data, error);
    expect_equal($sformatf("pslverr of write 0x%03h", address), error, want_error);
  endtask

  task automatic read_reg(input logic [15:0] address, output logic [31:0] data,
                          input bit want_error = 1'b0);
    bit error;
    apb(1'b0, address, '0, '0, data, error);
    expect_equal($sformatf("pslverr of read 0x%03h", address), error, want_error);
  endtask

  task automatic check_reg(input logic [15:0] address, input logic [31:0] want);
    logic [31:0] data;
    read_reg(address, data);
    expect_equal($sformatf("register 0x%03h", address), data, want);
  endtask

  // START OF FRAME AND STAGE EVENTS
  bit last_grant;
  bit last_ctx;

  // Raises the start of frame for the coming edge t and samples the grant that the input gives in
  // the cycle after it. The registers and the frame contexts take it at t + 1.
  task automatic pulse_sof_now();
    sof = 1'b1;
    fork
      begin
        @(posedge clk);
        #0.2;
        sof = 1'b0;
        last_grant = grant;
        last_ctx   = grant_ctx;
      end
    join_none
  endtask

  task automatic start_of_frame(output bit granted, output bit entry);
    @(negedge clk);
    time_ns = 64'h0123_4567_89AB_0000 + 64'(cycle);
    pulse_sof_now();
    @(posedge clk);
    #0.5;
    granted = last_grant;
    entry   = last_ctx;
    @(posedge clk);
    #0.5;
  endtask

  task automatic release_ctx(input int entry);
    @(negedge clk);
    release_entry[entry] = 1'b1;
    @(negedge clk);
    release_entry = '0;
  endtask

  task automatic pulse_events(input bly_events_t value);
    @(negedge clk);
    tb_events = value;
    @(negedge clk);
    tb_events = '0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  // CONFIGURATIONS
  // OFFSET_MIN = (W + 4) x 448 + 64 for the widths used here.
  localparam int OFFSET_MIN_640 = 44 * 448 + 64;
  localparam int OFFSET_MIN_320 = 24 * 448 + 64;

  task automatic write_config(input int width, input int height, input int depth, input int bpp16,
                              input int base_qp, input int offset);
    write_reg(A_SIZE, 32'(width) | (32'(height) << 16));
    write_reg(A_FORMAT, 32'(depth) | 32'h0000_0810);
    write_reg(A_RATE, 32'(bpp16) | (32'(base_qp) << 8));
    write_reg(A_OFFSET, 32'(offset));
  endtask

  task automatic commit(input bit enable = 1'b1);
    write_reg(A_CTRL, {30'd0, 1'b1, enable});
  endtask

  task automatic expect_ctx(input int entry, input int width, input int height, input int bpp16,
                            input int base_qp, input int offset, input int number);
    expect_equal($sformatf("ctx %0d width", entry), all_ctx[entry].width, width);
    expect_equal($sformatf("ctx %0d height", entry), all_ctx[entry].height, height);
    expect_equal($sformatf("ctx %0d columns", entry), all_ctx[entry].ctu_cols, (width + 15) / 16);
    expect_equal($sformatf("ctx %0d rows", entry), all_ctx[entry].ctu_rows, (height + 15) / 16);
    expect_equal($sformatf("ctx %0d bpp16", entry), all_ctx[entry].bpp16, bpp16);
    expect_equal($sformatf("ctx %0d base QP", entry), all_ctx[entry].base_qp, base_qp);
    expect_equal($sformatf("ctx %0d offset", entry), all_ctx[entry].slot_offset, offset);
    expect_equal($sformatf("ctx %0d frame number", entry), all_ctx[entry].frame_number, number);
  endtask

  // TESTS
  task automatic test_reset_values();
    check_reg(A_ID, 32'h424C_5901);
    check_reg(A_CTRL, 32'h0);
    check_reg(A_STATUS, 32'h20);
    check_reg(A_FRAME_NUMBER, 32'h0);
    check_reg(A_SIZE, 32'h02D0_0500);
    check_reg(A_FORMAT, 32'h0000_0810);
    check_reg(A_RATE, 32'h0000_2020);
    check_reg(A_OFFSET, 32'h0000_9340);
    check_reg(A_IRQ_STATUS, 32'h0);
    check_reg(A_IRQ_ENABLE, 32'h0);
    check_reg(A_LAST_SLICE, 32'h0);
    for (int index = 0; index < EVENTS + 2; index++) check_reg(A_COUNTERS + 16'(4 * index), 32'h0);
  endtask

  task automatic test_access_errors();
    logic [31:0] data;
    read_reg(16'h002, data, 1'b1);
    expect_equal("read data with pslverr", data, 0);
    read_reg(16'h030, data, 1'b1);
    read_reg(16'h084, data, 1'b1);
    read_reg(A_MIP, data, 1'b1);
    write_reg(A_ID, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(A_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b1);
    write_reg(A_FRAME_NUMBER, 32'h1, 4'hF, 1'b1);
    write_reg(A_LAST_SLICE, 32'h1, 4'hF, 1'b1);
    write_reg(16'h3000, 32'h1, 4'hF, 1'b1);
    check_reg(A_ID, 32'h424C_5901);
  endtask

  task automatic test_strobes();
    write_reg(A_SIZE, 32'h0AAA_0BBB, 4'b0011);
    check_reg(A_SIZE, 32'h02D0_0BBB);
    write_reg(A_SIZE, 32'h0AAA_0CCC, 4'b1100);
    check_reg(A_SIZE, 32'h0AAA_0BBB);
    write_reg(A_SIZE, 32'h02D0_0500);
    pprot = 3'b111;
    check_reg(A_SIZE, 32'h02D0_0500);
    pprot = 3'b000;
  endtask

  // A commit copies the whole shadow set, and later shadow writes reach no frame.
  task automatic test_commit_whole();
    bit granted, entry;
    write_config(640, 480, 0, 24, 30, OFFSET_MIN_640);
    commit();
    idle(4);
    check_reg(A_STATUS, 32'h22);
    write_reg(A_SIZE, 32'h0100_0140);
    write_reg(A_OFFSET, 32'(OFFSET_MIN_320));
    start_of_frame(granted, entry);
    expect_equal("grant after commit", granted, 1);
    expect_equal("entry of first frame", entry, 0);
    expect_ctx(0, 640, 480, 24, 30, OFFSET_MIN_640, 0);
    expect_equal("capture time", all_ctx[0].capture_time, time_ns);
    // SHADOW_VALID follows the shadow writes above four edges late.
    idle(2);
    check_reg(A_STATUS, 32'h25);
    check_reg(A_FRAME_NUMBER, 32'h1);
    start_of_frame(granted, entry);
    expect_equal("entry of second frame", entry, 1);
    expect_ctx(1, 640, 480, 24, 30, OFFSET_MIN_640, 1);
    release_ctx(0);
    release_ctx(1);
    check_reg(A_STATUS, 32'h20);
  endtask

  // Every FORMAT field reaches the frame context, each flag in both states.
  task automatic test_format_fields();
    bit granted, entry;
    logic [31:0] format[2] = '{32'h0000_0512, 32'h0000_0A00};
    foreach (format[index]) begin
      write_config(640, 480, 0, 24, 30, OFFSET_MIN_640);
      write_reg(A_FORMAT, format[index]);
      commit();
      idle(8);
      start_of_frame(granted, entry);
      expect_equal("grant of format frame", granted, 1);
      expect_equal("ctx depth", all_ctx[entry].depth, format[index][1:0]);
      expect_equal("ctx chroma_420", all_ctx[entry].chroma_420, format[index][4]);
      expect_equal("ctx mip_en", all_ctx[entry].mip_en, format[index][8]);
      expect_equal("ctx mts_en", all_ctx[entry].mts_en, format[index][9]);
      expect_equal("ctx dq_en", all_ctx[entry].dq_en, format[index][10]);
      expect_equal("ctx inter_row_en", all_ctx[entry].inter_row_en, format[index][11]);
      release_ctx(entry);
    end
  endtask

  // Commit and start of frame in one cycle, and inside the settle window.
  task automatic test_commit_timing();
    bit granted, entry;
    write_config(320, 256, 1, 40, 60, OFFSET_MIN_320);
    sof_in_access = 1'b1;
    commit();
    sof_in_access = 1'b0;
    expect_equal("grant with commit in the same cycle", last_grant, 1);
    @(posedge clk);
    #0.5;
    expect_ctx(0, 640, 480, 24, 30, OFFSET_MIN_640, 2);
    check_reg(A_CTRL, 32'h3);
    release_ctx(0);

    write_config(320, 128, 1, 40, 61, OFFSET_MIN_320);
    commit();
    idle(2);
    start_of_frame(granted, entry);
    expect_equal("settling frame entry", entry, 0);
    expect_ctx(0, 640, 480, 24, 30, OFFSET_MIN_640, 3);
    check_reg(A_CTRL, 32'h3);
    release_ctx(0);
    idle(5);
    start_of_frame(granted, entry);
    expect_ctx(0, 320, 128, 40, 61, OFFSET_MIN_320, 4);
    check_reg(A_CTRL, 32'h1);
    release_ctx(0);
  endtask

  task automatic test_config_error();
    bit granted, entry;
    logic [31:0] data;
    write_config(320, 128, 0, 40, 30, OFFSET_MIN_320 - 1);
    idle(5);
    check_reg(A_STATUS, 32'h00);
    commit();
    idle(5);
    start_of_frame(granted, entry);
    expect_equal("grant of an illegal offset", granted, 0);
    idle(3);
    check_reg(A_COUNTERS + 16'(4 * BIT_CONFIG_ERROR), 32'h1);
    read_reg(A_IRQ_STATUS, data);
    expect_equal("config error status", data[BIT_CONFIG_ERROR], 1);
    check_reg(A_CTRL, 32'h1);
    start_of_frame(granted, entry);
    expect_equal("grant with the illegal active bank", granted, 0);
    idle(3);
    check_reg(A_COUNTERS + 16'(4 * BIT_CONFIG_ERROR), 32'h2);
    check_reg(A_FRAME_NUMBER, 32'h7);

    write_config(4000, 128, 0, 40, 30, OFFSET_MIN_320);
    idle(5);
    check_reg(A_STATUS, 32'h00);
    write_config(320, 128, 0, 40, 51, OFFSET_MIN_320);
    idle(5);
    check_reg(A_STATUS, 32'h20);
    write_config(320, 128, 0, 40, 52, OFFSET_MIN_320);
    idle(5);
    check_reg(A_STATUS, 32'h00);
    write_config(320, 128, 2, 40, 75, OFFSET_MIN_320);
    idle(5);
    check_reg(A_STATUS, 32'h20);
    write_config(320, 128, 3, 40, 30, OFFSET_MIN_320);
    idle(5);
    check_reg(A_STATUS, 32'h00);
    // OFFSET_MAX = 2 x 20 x 448 - (4 + 40 x 20 / 4) - 16
    write_config(320, 128, 0, 40, 30, 2 * 20 * 448 - 204 - 16);
    idle(5);
    check_reg(A_STATUS, 32'h20);
    write_config(320, 128, 0, 40, 30, 2 * 20 * 448 - 204 - 15);
    idle(5);
    check_reg(A_STATUS, 32'h00);
    write_config(320, 128, 0, 40, 30, OFFSET_MIN_320);
    commit();
    idle(5);
  endtask

  task automatic test_no_free_context();
    bit granted, entry;
    start_of_frame(granted, entry);
    start_of_frame(granted, entry);
    write_config(640, 480, 0, 24, 30, OFFSET_MIN_640);
    commit();
    idle(5);
    start_of_frame(granted, entry);
    expect_equal("grant with both entries used", granted, 0);
    check_reg(A_CTRL, 32'h3);
    idle(2);
    check_reg(A_COUNTERS + 16'(4 * BIT_FRAME_DROP), 32'h1);

    // a release in the cycle of the start of frame does not free the entry for it
    @(negedge clk);
    release_entry[0] = 1'b1;
    pulse_sof_now();
    @(negedge clk);
    release_entry = '0;
    expect_equal("grant in the release cycle", last_grant, 0);
    start_of_frame(granted, entry);
    expect_equal("grant after release", granted, 1);
    expect_equal("entry after release", entry, 0);
    expect_ctx(0, 640, 480, 24, 30, OFFSET_MIN_640, 11);
    release_ctx(0);
    release_ctx(1);
  endtask

  task automatic test_counters_and_irq();
    bly_events_t one;
    logic [31:0] data;
    write_reg(A_IRQ_STATUS, 32'hFFFF_FFFF);
    for (int index = 0; index < EVENTS + 2; index++) write_reg(A_COUNTERS + 16'(4 * index), 0);
    for (int index = 0; index < EVENTS; index++) begin
      one = bly_events_t'(1 << (EVENTS - 1 - index));
      pulse_events(one);
    end
    idle(2);
    for (int index = 0; index < EVENTS; index++) check_reg(A_COUNTERS + 16'(4 * index), 1);
    check_reg(A_IRQ_STATUS, 32'h7FFF);
    expect_equal("irq while masked", irq, 0);
    write_reg(A_IRQ_ENABLE, 32'h0000_0400);
    idle(2);
    expect_equal("irq when enabled", irq, 1);
    write_reg(A_IRQ_STATUS, 32'h0000_0400);
    idle(2);
    expect_equal("irq after W1C", irq, 0);
    check_reg(A_IRQ_STATUS, 32'h7BFF);

    // an event one cycle ahead of a W1C clear of its bit reaches the bit with the clear
    one = '0;
    one.slice_sent = 1'b1;
    fork
      write_reg(A_IRQ_STATUS, 32'h0000_0400);
      begin
        wait (psel && !penable);
        #0.6;
        tb_events = one;
        @(negedge clk);
        tb_events = '0;
      end
    join
    idle(1);
    read_reg(A_IRQ_STATUS, data);
    expect_equal("status bit after event and clear together", data[10], 1);
    expect_equal("irq after event and clear together", irq, 1);

    fork
      write_reg(A_COUNTERS + 16'(4 * 10), 32'h0);
      begin
        wait (psel && !penable);
        #0.6;
        tb_events = one;
        @(negedge clk);
        tb_events = '0;
      end
    join
    check_reg(A_COUNTERS + 16'(4 * 10), 1);
    write_reg(A_COUNTERS + 16'(4 * 10), 32'h0, 4'b0000);
    check_reg(A_COUNTERS + 16'(4 * 10), 1);

    // saturation
    force u_reg_file.counter_q[3] = 32'hFFFF_FFFE;
    idle(1);
    release u_reg_file.counter_q[3];
    one = '0;
    one.frame_short = 1'b1;
    pulse_events(one);
    pulse_events(one);
    pulse_events(one);
    idle(2);
    check_reg(A_COUNTERS + 16'(4 * 3), 32'hFFFF_FFFF);

    // fill counters and last slice
    @(negedge clk);
    fill_valid = 1'b1;
    fill_payload = 16'd1000;
    fill_budget = 16'd1280;
    fill_row = 8'd7;
    @(negedge clk);
    fill_payload = 16'd200;
    fill_row = 8'd8;
    @(negedge clk);
    fill_valid = 1'b0;
    idle(2);
    check_reg(A_PAYLOAD, 32'd1200);
    check_reg(A_BUDGET, 32'd2560);
    check_reg(A_LAST_SLICE, (32'd8 << 16) | 32'd200);
    write_reg(A_IRQ_ENABLE, 32'h0);
  endtask

  task automatic fill_slices(input logic [15:0] payload[], input logic [15:0] budget[],
                             input logic [7:0] row);
    foreach (payload[index]) begin
      @(negedge clk);
      fill_valid = 1'b1;
      fill_payload = payload[index];
      fill_budget = budget[index];
      fill_row = row + 8'(index);
    end
    @(negedge clk);
    fill_valid = 1'b0;
    idle(2);
  endtask

  // The fill counters stop at 0xFFFF_FFFF like the event counters, on the limit and past it.
  task automatic test_fill_saturation();
    write_reg(A_PAYLOAD, 32'h0);
    write_reg(A_BUDGET, 32'h0);
    force u_reg_file.counter_q[15] = 32'hFFFF_FC17;
    force u_reg_file.counter_q[16] = 32'hFFFF_FB00;
    idle(1);
    release u_reg_file.counter_q[15];
    release u_reg_file.counter_q[16];
    check_reg(A_PAYLOAD, 32'hFFFF_FC17);
    check_reg(A_BUDGET, 32'hFFFF_FB00);

    // payload reaches the limit exactly, budget would pass it by one
    fill_slices('{16'd1000}, '{16'd1280}, 8'd20);
    check_reg(A_PAYLOAD, 32'hFFFF_FFFF);
    check_reg(A_BUDGET, 32'hFFFF_FFFF);

    fill_slices('{16'd200, 16'd23040}, '{16'd1280, 16'd23040}, 8'd21);
    check_reg(A_PAYLOAD, 32'hFFFF_FFFF);
    check_reg(A_BUDGET, 32'hFFFF_FFFF);
    check_reg(A_LAST_SLICE, (32'd22 << 16) | 32'd23040);

    write_reg(A_PAYLOAD, 32'h0);
    write_reg(A_BUDGET, 32'h0, 4'b1000);
    fill_slices('{16'd300}, '{16'd640}, 8'd23);
    check_reg(A_PAYLOAD, 32'd300);
    check_reg(A_BUDGET, 32'd640);

    // one step before the limit
    force u_reg_file.counter_q[15] = 32'hFFFF_FFFE;
    force u_reg_file.counter_q[16] = 32'hFFFF_FFFE;
    idle(1);
    release u_reg_file.counter_q[15];
    release u_reg_file.counter_q[16];
    fill_slices('{16'd23040}, '{16'd1}, 8'd24);
    check_reg(A_PAYLOAD, 32'hFFFF_FFFF);
    check_reg(A_BUDGET, 32'hFFFF_FFFF);
    write_reg(A_PAYLOAD, 32'h0);
    write_reg(A_BUDGET, 32'h0);
  endtask

  // FRAME_NUMBER wraps from 0xFFFF_FFFF to 0, and a refused frame is numbered too.
  task automatic test_frame_number_wrap();
    bit granted, entry;
    force u_reg_file.frame_number_q = 32'hFFFF_FFFE;
    idle(1);
    release u_reg_file.frame_number_q;
    check_reg(A_FRAME_NUMBER, 32'hFFFF_FFFE);

    start_of_frame(granted, entry);
    expect_equal("grant before the wrap", granted, 1);
    expect_equal("entry before the wrap", entry, 0);
    expect_equal("frame number before the wrap", all_ctx[0].frame_number, 32'hFFFF_FFFE);
    check_reg(A_FRAME_NUMBER, 32'hFFFF_FFFF);
    start_of_frame(granted, entry);
    expect_equal("grant at the wrap", granted, 1);
    expect_equal("entry at the wrap", entry, 1);
    expect_equal("frame number at the wrap", all_ctx[1].frame_number, 32'hFFFF_FFFF);
    check_reg(A_FRAME_NUMBER, 32'h0);

    start_of_frame(granted, entry);
    expect_equal("grant with both entries used", granted, 0);
    check_reg(A_FRAME_NUMBER, 32'h1);
    release_ctx(0);
    release_ctx(1);
    start_of_frame(granted, entry);
    expect_equal("grant after the wrap", granted, 1);
    expect_equal("entry after the wrap", entry, 0);
    expect_equal("frame number after the wrap", all_ctx[0].frame_number, 32'h1);
    check_reg(A_FRAME_NUMBER, 32'h2);
    release_ctx(0);
  endtask

  task automatic test_mip_window();
    bit error;
    logic [31:0] unused_data;
    bit granted, entry;
    write_reg(A_MIP, 32'h1122_3344, 4'hF, 1'b1);
    write_reg(A_CTRL, 32'h0);
    start_of_frame(granted, entry);
    expect_equal("start of frame while disabled", granted, 0);
    force used = 2'b01;
    write_reg(A_MIP, 32'h1122_3344, 4'hF, 1'b1);
    release used;
    write_reg(A_MIP + 16'h4, 32'h1122_3344, 4'h7, 1'b1);
    expect_equal("wait states of a refused MIP write", last_waits, 1);
    fork
      apb(1'b1, A_MIP + 16'h13FC, 32'hA5A5_5A5A, 4'hF, unused_data, error);
      begin
        wait (psel && penable);
        #0.1;
        expect_equal("MIP prepare in the first access cycle", mip_prepare, 1);
        expect_equal("MIP write valid in the first access cycle", mip_valid, 0);
        expect_equal("pready in the first access cycle of a MIP write", pready, 0);
        expect_equal("MIP prepare address", mip_addr, 1279);
        @(negedge clk);
        #0.1;
        expect_equal("pready in the second access cycle", pready, 1);
        expect_equal("MIP write valid", mip_valid, 1);
        expect_equal("MIP prepare in the second access cycle", mip_prepare, 0);
        expect_equal("MIP write address", mip_addr, 1279);
        expect_equal("MIP write data", mip_data, 32'hA5A5_5A5A);
      end
    join
    expect_equal("pslverr of an idle MIP write", error, 0);
    expect_equal("wait states of an accepted MIP write", last_waits, 1);

    // A refusal in either decode cycle refuses the write, and no row is written.
    for (int refused_cycle = 0; refused_cycle < 2; refused_cycle++) begin
      int valid_seen = 0;
      fork
        apb(1'b1, A_MIP + 16'h8, 32'h5555_AAAA, 4'hF, unused_data, error);
        begin
          wait (psel);
          if (refused_cycle == 1) begin
            @(negedge clk);
          end
          force used = 2'b10;
          @(negedge clk);
          release used;
        end
        begin
          wait (psel);
          while (psel) begin
            @(posedge clk);
            valid_seen += int'(mip_valid);
          end
        end
      join
      expect_equal($sformatf("pslverr of a MIP write busy in decode %0d", refused_cycle), error, 1);
      expect_equal($sformatf("MIP write busy in decode %0d", refused_cycle), valid_seen, 0);
    end
    write_reg(16'h2400, 32'h0, 4'hF, 1'b1);
    rst_n_raw = 1'b0;
    idle(4);
    write_reg(A_MIP, 32'h1, 4'hF, 1'b1);
    check_reg(A_STATUS, 32'h30);
    rst_n_raw = 1'b1;
    idle(5);
    write_reg(A_MIP, 32'h1, 4'hF, 1'b0);
    expect_equal("wait states of a MIP write after the core reset", last_waits, 1);
  endtask

  // Reset assertion and release land on fixed edges, with a warning cycle before assertion.
  task automatic test_reset_sync();
    longint rise;
    @(negedge clk);
    rst_n_raw = 1'b0;
    repeat (2) @(posedge clk);
    #0.2;
    expect_equal("core reset at the second edge", core_rst_n, 1);
    expect_equal("core warning before the third edge", core_rst_warn, 0);
    @(posedge clk);
    #0.2;
    expect_equal("core warning at the third edge", core_rst_warn, 1);
    expect_equal("core reset at the third edge", core_rst_n, 1);
    @(posedge clk);
    #0.2;
    expect_equal("core reset at the fourth edge", core_rst_n, 0);
    expect_equal("core warning in reset", core_rst_warn, 0);
    idle(3);
    @(negedge clk);
    rst_n_raw = 1'b1;
    rise = cycle;
    repeat (3) @(posedge clk);
    #0.2;
    expect_equal("core reset held at the third edge after release", core_rst_n, 0);
    @(posedge clk);
    #0.2;
    expect_equal("core reset released at the fourth edge", core_rst_n, 1);
    expect_equal("edges", cycle - rise, 4);
  endtask

  task automatic test_preset_alone();
    bit granted, entry;
    logic [31:0] data;
    bit error;
    longint rise;
    logic [31:0] number;
    write_config(640, 480, 0, 24, 30, OFFSET_MIN_640);
    commit();
    idle(5);
    read_reg(A_FRAME_NUMBER, number);
    start_of_frame(granted, entry);
    expect_equal("frame before register reset", granted, 1);
    write_reg(A_IRQ_ENABLE, 32'h7FFF);
    pulse_events('1);
    idle(2);
    expect_equal("irq before register reset", irq, 1);

    // a start of frame in the warning cycle is refused
    @(negedge clk);
    preset_n_raw = 1'b0;
    idle(3);
    expect_equal("register warning", apb_rst_warn, 1);
    pulse_sof_now();
    @(negedge clk);
    expect_equal("grant in the register warning cycle", last_grant, 0);
    expect_equal("pready in reset", pready, 0);
    expect_equal("irq in reset", irq, 0);
    expect_equal("frame context kept", used, 2'b01);
    idle(4);

    // an access during reset waits, then completes at the sixth edge after release
    fork
      apb(1'b0, A_SIZE, '0, '0, data, error);
      begin
        idle(3);
        @(negedge clk);
        preset_n_raw = 1'b1;
        rise = cycle;
      end
    join
    expect_equal("completion edge after register reset", done_edge - rise, 6);
    expect_equal("size after register reset", data, 32'h02D0_0500);
    expect_equal("pslverr after register reset", error, 0);
    check_reg(A_CTRL, 32'h0);
    check_reg(A_IRQ_STATUS, 32'h0);
    check_reg(A_STATUS, 32'h25);
    expect_ctx(0, 640, 480, 24, 30, OFFSET_MIN_640, int'(number));
    release_ctx(0);
  endtask

  // A register warning in either access cycle of a MIP write holds the access with no strobe in
  // that cycle. The access is decoded again after release, and a core reset that starts after the
  // register warning and covers the restarted access refuses it.
  task automatic test_mip_register_warning();
    logic [31:0] unused_data;
    bit error;
    for (int warn_cycle = 1; warn_cycle <= 2; warn_cycle++) begin
      for (int core_reset = 0; core_reset < 2; core_reset++) begin
        int valid_seen = 0;
        int strobe_in_warning = 0;
        int valid_without_ready = 0;
        bit done = 1'b0;
        expect_equal("frame contexts before the MIP write", used, 2'b00);
        @(negedge clk);
        preset_n_raw = 1'b0;
        if (warn_cycle == 1) @(negedge clk);
        fork
          begin
            apb(1'b1, A_MIP + 16'h10, 32'h0F0F_F0F0, 4'hF, unused_data, error);
            done = 1'b1;
          end
          begin
            idle(3);
            @(negedge clk);
            if (core_reset == 1) rst_n_raw = 1'b0;
            idle(3);
            @(negedge clk);
            preset_n_raw = 1'b1;
            idle(10);
            @(negedge clk);
            rst_n_raw = 1'b1;
          end
          begin
            while (!done) begin
              @(posedge clk);
              valid_seen += int'(mip_valid);
              strobe_in_warning += int'(apb_rst_warn && (mip_valid || mip_prepare));
              valid_without_ready += int'(mip_valid && !(psel && penable && pready));
            end
          end
        join
        expect_equal($sformatf("MIP strobes in the register warning, access cycle %0d", warn_cycle),
                     strobe_in_warning, 0);
        expect_equal("MIP write valid without pready", valid_without_ready, 0);
        expect_equal($sformatf("MIP writes through a register reset, core reset %0d", core_reset),
                     valid_seen, 1 - core_reset);
        expect_equal($sformatf("pslverr of a MIP write through a register reset, core reset %0d",
                               core_reset), error, core_reset);
        idle(16);
      end
    end
  endtask

  task automatic test_core_alone();
    bit granted, entry;
    logic [31:0] data;
    write_config(320, 128, 0, 40, 30, OFFSET_MIN_320);
    commit();
    idle(5);
    start_of_frame(granted, entry);
    pulse_events('1);
    idle(2);
    read_reg(A_COUNTERS, data);
    expect_equal("frame number before core reset", frame_number, 1);

    @(negedge clk);
    rst_n_raw = 1'b0;
    idle(3);
    expect_equal("core warning", core_rst_warn, 1);
    pulse_sof_now();
    tb_events = '1;
    @(negedge clk);
    tb_events = '0;
    expect_equal("grant in the core warning cycle", last_grant, 0);
    expect_equal("frame contexts cleared", used, 2'b00);
    pulse_events('1);
    idle(2);
    check_reg(A_COUNTERS, data);
    check_reg(A_FRAME_NUMBER, 32'h1);
    check_reg(A_SIZE, 32'h0080_0140);
    check_reg(A_CTRL, 32'h1);
    check_reg(A_STATUS, 32'h30);
    rst_n_raw = 1'b1;
    idle(5);
    check_reg(A_STATUS, 32'h20);
    start_of_frame(granted, entry);
    expect_equal("frame after core reset", granted, 1);
    expect_equal("entry after core reset", entry, 0);
    expect_ctx(0, 320, 128, 40, 30, OFFSET_MIN_320, 1);
  endtask

  // RUN
  initial begin
    rst_n_raw = 1'b0;
    preset_n_raw = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    sof = 1'b0;
    sof_in_access = 1'b0;
    time_ns = '0;
    release_entry = '0;
    tb_events = '0;
    fill_valid = 1'b0;
    fill_payload = '0;
    fill_budget = '0;
    fill_row = '0;

    idle(8);
    rst_n_raw = 1'b1;
    preset_n_raw = 1'b1;
    idle(8);

    test_reset_values();
    test_access_errors();
    test_strobes();
    test_commit_whole();
    test_commit_timing();
    test_config_error();
    test_no_free_context();
    test_counters_and_irq();
    test_fill_saturation();
    test_frame_number_wrap();
    test_mip_window();
    test_reset_sync();
    idle(8);
    test_preset_alone();
    test_mip_register_warning();
    preset_n_raw = 1'b0;
    rst_n_raw = 1'b0;
    idle(6);
    preset_n_raw = 1'b1;
    rst_n_raw = 1'b1;
    idle(8);
    test_core_alone();
    test_format_fields();

    if (errors == 0) begin
      $display("BLY_TB PASS: %0d checks", checks);
    end else begin
      $display("BLY_TB FAIL: %0d of %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
