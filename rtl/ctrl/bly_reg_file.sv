// APB4 register file with shadow, pending and active configuration banks.
module bly_reg_file
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    parameter int MAX_WIDTH = MAX_WIDTH_LIMIT
) (
    input logic clk,
    input logic apb_rst_n,
    input logic apb_rst_gate_next,
    input logic core_rst_gate_next,

    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic                               ctrl_core_enable,
    output bly_cfg_bank_t                      reg_ctx_bank,
    output logic                               reg_ctx_bank_valid,
    output logic          [FRAME_NUMBER_W-1:0] reg_ctx_frame_number,
    input  logic                               ctx_reg_sof_numbered,
    input  logic                               ctx_reg_bank_taken,
    input  logic          [               1:0] ctx_reg_used,

    input bly_events_t                       unit_ctrl_events,
    input logic                              sched_reg_slice_valid,
    input logic        [PAYLOAD_BYTES_W-1:0] sched_reg_payload_bytes,
    input logic        [PAYLOAD_BYTES_W-1:0] sched_reg_budget_bytes,
    input logic        [      CTU_ROW_W-1:0] sched_reg_row,

    output logic                  ctrl_mip_wr_prepare,
    output logic                  ctrl_mip_wr_valid,
    output logic [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    output logic [APB_DATA_W-1:0] ctrl_mip_wr_data,

    output logic irq
);

  localparam logic [APB_ADDR_W-1:0] COUNTER_END = ADDR_COUNTER_BASE + APB_ADDR_W'(4 * NUM_COUNTERS);
  localparam logic [COUNTER_W-1:0] COUNTER_FULL = '1;

  // RESET GATES
  // Local copies without reset, so no output port depends on a synchronizer output in the same
  // cycle. Each equals its domain's rst_gate from the second edge on, whatever the synchronizer
  // held at power-up, because the look-ahead is a function of the synchronizer's state.
  logic apb_gate;
  logic core_gate;

  always_ff @(posedge clk) begin
    apb_gate  <= apb_rst_gate_next;
    core_gate <= core_rst_gate_next;
  end

  // PPROT
  // Every protection type is served alike.
  logic unused_pprot;
  assign unused_pprot = ^pprot;

  // ADDRESS DECODE
  logic       aligned;
  logic       hit_counter;
  logic       hit_mip;
  logic       hit_read_only;
  logic       hit_register;
  logic       mip_refused;
  logic       mip_unprepared;
  logic       decode_error;
  logic [4:0] counter_index;

  assign aligned = (paddr[1:0] == 2'b00);
  assign hit_counter = (paddr >= ADDR_COUNTER_BASE) && (paddr < COUNTER_END);
  assign hit_mip = (paddr >= ADDR_MIP_BASE) && (paddr < ADDR_MIP_END);
  assign counter_index = 5'((paddr - ADDR_COUNTER_BASE) >> 2);
  assign hit_read_only = (paddr == ADDR_ID) || (paddr == ADDR_STATUS)
      || (paddr == ADDR_FRAME_NUMBER) || (paddr == ADDR_LAST_SLICE);
  assign hit_register = hit_read_only || hit_counter || (paddr == ADDR_CTRL)
      || (paddr == ADDR_CFG_SIZE) || (paddr == ADDR_CFG_FORMAT) || (paddr == ADDR_CFG_RATE)
      || (paddr == ADDR_CFG_OFFSET) || (paddr == ADDR_IRQ_STATUS) || (paddr == ADDR_IRQ_ENABLE);

  // APB RESPONSE
  logic                  enable_q;
  logic                  pending_q;
  logic                  ready_q;
  logic                  error_q;
  logic                  mip_access_q;
  logic                  status_read_q;
  logic [APB_DATA_W-1:0] read_data_q;
  logic [APB_DATA_W-1:0] read_data;
  logic                  access_done;
  logic                  write_done;
  logic                  mip_write_access;
  logic                  mip_second_next;
  logic                  wait_next;
  logic                  mip_start;
  logic                  mip_read_q;
  logic                  mip_first_q;
  logic                  mip_second_q;
  logic                  mip_write_q;

  // A window write whose row was not read in the cycle before is refused as well, so a refusal
  // that ends between the two decodes cannot let a write through without its merge data. A core
  // reset in the first access cycle is caught by the decode of that cycle, and one in the second
  // by the gate at completion, which also holds back the table write.
  assign mip_refused = enable_q || (ctx_reg_used != 2'b00) || (penable && !core_gate)
      || (pstrb != '1);
  assign mip_unprepared = pwrite && hit_mip && !mip_read_q;
  assign decode_error = !aligned || (!hit_register && !hit_mip) || (pwrite && hit_read_only)
      || (!pwrite && hit_mip) || (pwrite && hit_mip && mip_refused);

  // pready is a flop, decided in the cycle before. A setup phase or an access phase that waits
  // holds paddr and pwrite into the next cycle, so the wait state of a MIP window write is known
  // one cycle early. A completing access drops the wait term for the idle cycle after it. pready
  // rises one cycle after the register reset releases, so that the read data captured in the cycle
  // before an access always comes from registers out of reset.
  assign mip_second_next = mip_first_q & apb_gate;
  assign wait_next = mip_write_access & ~mip_second_next & ~(penable & ready_q);

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      ready_q       <= 1'b0;
      error_q       <= 1'b0;
      mip_access_q  <= 1'b0;
      status_read_q <= 1'b0;
      read_data_q   <= '0;
    end else begin
      ready_q <= apb_rst_gate_next & apb_gate & ~wait_next;
      if (psel) begin
        error_q       <= decode_error || mip_unprepared;
        mip_access_q  <= hit_mip;
        status_read_q <= !pwrite && (paddr == ADDR_STATUS);
        read_data_q   <= decode_error ? '0 : read_data;
      end
    end
  end

  // STATUS.CORE_RESET is the core gate of the cycle in which the read completes.
  assign pready = ready_q;
  assign pslverr = error_q | (mip_access_q & ~core_gate);
  assign prdata = read_data_q | (APB_DATA_W'(status_read_q && !core_gate) << STATUS_CORE_RESET);
  assign access_done = psel & penable & pready;
  assign write_done = access_done & pwrite & ~pslverr;

  // BYTE WRITE ENABLES
  function automatic logic [APB_DATA_W-1:0] merge(input logic [APB_DATA_W-1:0] old_value);
    logic [APB_DATA_W-1:0] merged;
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      merged[lane*8+:8] = pstrb[lane] ? pwdata[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  logic write_ctrl;
  logic write_size;
  logic write_format;
  logic write_rate;
  logic write_offset;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_counter;
  logic commit;

  assign write_ctrl = write_done && (paddr == ADDR_CTRL);
  assign write_size = write_done && (paddr == ADDR_CFG_SIZE);
  assign write_format = write_done && (paddr == ADDR_CFG_FORMAT);
  assign write_rate = write_done && (paddr == ADDR_CFG_RATE);
  assign write_offset = write_done && (paddr == ADDR_CFG_OFFSET);
  assign write_irq_status = write_done && (paddr == ADDR_IRQ_STATUS);
  assign write_irq_enable = write_done && (paddr == ADDR_IRQ_ENABLE);
  assign write_counter = write_done && hit_counter && (pstrb != '0);
  assign commit = write_ctrl && pstrb[0] && pwdata[CTRL_COMMIT];

  // SHADOW REGISTERS
  bly_cfg_bank_t                  shadow_q;
  // Only the field bits of a merged word are stored.
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [APB_DATA_W-1:0] size_merged;
  logic          [APB_DATA_W-1:0] format_merged;
  logic          [APB_DATA_W-1:0] rate_merged;
  logic          [APB_DATA_W-1:0] offset_merged;
  logic          [APB_DATA_W-1:0] strobed_data;
  logic          [APB_DATA_W-1:0] enable_merged;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          [APB_DATA_W-1:0] size_word;
  logic          [APB_DATA_W-1:0] format_word;
  logic          [APB_DATA_W-1:0] rate_word;
  logic          [APB_DATA_W-1:0] offset_word;

  always_comb begin
    size_word = '0;
    size_word[SIZE_WIDTH_LSB+:PIXEL_W] = shadow_q.width;
    size_word[SIZE_HEIGHT_LSB+:PIXEL_W] = shadow_q.height;
    format_word = '0;
    format_word[FORMAT_DEPTH_LSB+:2] = shadow_q.depth;
    format_word[FORMAT_CHROMA_420] = shadow_q.chroma_420;
    format_word[FORMAT_MIP_EN] = shadow_q.mip_en;
    format_word[FORMAT_MTS_EN] = shadow_q.mts_en;
    format_word[FORMAT_DQ_EN] = shadow_q.dq_en;
    format_word[FORMAT_INTER_ROW_EN] = shadow_q.inter_row_en;
    rate_word = '0;
    rate_word[RATE_BPP16_LSB+:BPP16_W] = shadow_q.bpp16;
    rate_word[RATE_BASE_QP_LSB+:QP_W] = shadow_q.base_qp;
    offset_word = APB_DATA_W'(shadow_q.slot_offset);
  end

  assign size_merged   = merge(size_word);
  assign format_merged = merge(format_word);
  assign rate_merged   = merge(rate_word);
  assign offset_merged = merge(offset_word);

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      shadow_q <= CFG_RESET;
    end else begin
      if (write_size) begin
        shadow_q.width  <= size_merged[SIZE_WIDTH_LSB+:PIXEL_W];
        shadow_q.height <= size_merged[SIZE_HEIGHT_LSB+:PIXEL_W];
      end
      if (write_format) begin
        shadow_q.depth        <= bly_depth_e'(format_merged[FORMAT_DEPTH_LSB+:2]);
        shadow_q.chroma_420   <= format_merged[FORMAT_CHROMA_420];
        shadow_q.mip_en       <= format_merged[FORMAT_MIP_EN];
        shadow_q.mts_en       <= format_merged[FORMAT_MTS_EN];
        shadow_q.dq_en        <= format_merged[FORMAT_DQ_EN];
        shadow_q.inter_row_en <= format_merged[FORMAT_INTER_ROW_EN];
      end
      if (write_rate) begin
        shadow_q.bpp16   <= rate_merged[RATE_BPP16_LSB+:BPP16_W];
        shadow_q.base_qp <= rate_merged[RATE_BASE_QP_LSB+:QP_W];
      end
      if (write_offset) begin
        shadow_q.slot_offset <= offset_merged[OFFSET_W-1:0];
      end
    end
  end

  // PENDING AND ACTIVE BANKS
  bly_cfg_bank_t       pending_bank_q;
  bly_cfg_bank_t       active_bank_q;
  logic                active_valid_q;
  logic          [2:0] settle_q;
  logic                pending_valid;
  logic                shadow_valid;
  logic                pending_ready;
  logic                sof_numbered;
  logic                bank_taken;

  assign pending_ready = pending_q && (settle_q == 3'd0);
  assign sof_numbered = ctx_reg_sof_numbered & core_gate;
  assign bank_taken = ctx_reg_bank_taken & core_gate;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      enable_q       <= 1'b0;
      pending_q      <= 1'b0;
      settle_q       <= '0;
      pending_bank_q <= CFG_RESET;
      active_bank_q  <= CFG_RESET;
      active_valid_q <= 1'b1;
    end else begin
      if (write_ctrl && pstrb[0]) enable_q <= pwdata[CTRL_ENABLE];
      if (settle_q != 3'd0) settle_q <= settle_q - 3'd1;
      if (bank_taken && pending_ready) begin
        active_bank_q  <= pending_bank_q;
        active_valid_q <= pending_valid;
        pending_q      <= 1'b0;
      end
      if (commit) begin
        pending_bank_q <= shadow_q;
        pending_q      <= 1'b1;
        settle_q       <= 3'(COMMIT_SETTLE - 1);
      end
    end
  end

  bly_cfg_check #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_pending_check (
      .clk       (clk),
      .rst_n     (apb_rst_n),
      .bank      (pending_bank_q),
      .bank_valid(pending_valid)
  );

  bly_cfg_check #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_shadow_check (
      .clk       (clk),
      .rst_n     (apb_rst_n),
      .bank      (shadow_q),
      .bank_valid(shadow_valid)
  );

  assign ctrl_core_enable   = enable_q & apb_gate;
  assign reg_ctx_bank       = pending_ready ? pending_bank_q : active_bank_q;
  assign reg_ctx_bank_valid = pending_ready ? pending_valid : active_valid_q;

  // FRAME NUMBER
  logic [FRAME_NUMBER_W-1:0] frame_number_q;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      frame_number_q <= '0;
    end else if (sof_numbered) begin
      frame_number_q <= frame_number_q + FRAME_NUMBER_W'(1);
    end
  end

  assign reg_ctx_frame_number = frame_number_q;

  // EVENT CAPTURE
  // Events of the core are taken only while it is out of reset and not in its warning cycle.
  logic [               NUM_EVENTS-1:0] events;
  logic [               NUM_EVENTS-1:0] events_q;
  logic                                 slice_valid_q;
  logic [          PAYLOAD_BYTES_W-1:0] payload_bytes_q;
  logic [          PAYLOAD_BYTES_W-1:0] budget_bytes_q;
  logic [CTU_ROW_W+PAYLOAD_BYTES_W-1:0] last_slice_q;

  always_comb begin
    events = '0;
    events[EV_LINE_SHORT] = unit_ctrl_events.line_short;
    events[EV_LINE_LONG] = unit_ctrl_events.line_long;
    events[EV_NO_SOF_LINE] = unit_ctrl_events.beat_without_sof;
    events[EV_FRAME_SHORT] = unit_ctrl_events.frame_short;
    events[EV_EXTRA_LINE] = unit_ctrl_events.frame_long_line;
    events[EV_ROW_LATE] = unit_ctrl_events.row_late;
    events[EV_OVERRUN] = unit_ctrl_events.overrun;
    events[EV_CONFIG_ERROR] = unit_ctrl_events.config_error;
    events[EV_FRAME_DROP] = unit_ctrl_events.no_free_context;
    events[EV_FALLBACK] = unit_ctrl_events.ctu_fallback;
    events[EV_SLICE_SENT] = unit_ctrl_events.slice_sent;
    events[EV_SLICE_CUT] = unit_ctrl_events.slice_cut;
    events[EV_SLICE_DROP] = unit_ctrl_events.slice_dropped;
    events[EV_LAST_BEAT_STALL] = unit_ctrl_events.last_beat_stall;
    events[EV_FRAME_DONE] = unit_ctrl_events.frame_done;
  end

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      events_q        <= '0;
      slice_valid_q   <= 1'b0;
      payload_bytes_q <= '0;
      budget_bytes_q  <= '0;
      last_slice_q    <= '0;
    end else begin
      events_q      <= core_gate ? events : '0;
      slice_valid_q <= core_gate & sched_reg_slice_valid;
      if (core_gate && sched_reg_slice_valid) begin
        payload_bytes_q <= sched_reg_payload_bytes;
        budget_bytes_q  <= sched_reg_budget_bytes;
        last_slice_q    <= {sched_reg_row, sched_reg_payload_bytes};
      end
    end
  end

  // COUNTERS
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] counter_q;
  logic [NUM_COUNTERS-1:0][COUNTER_W-1:0] increment;

  always_comb begin
    for (int index = 0; index < NUM_EVENTS; index++) begin
      increment[index] = COUNTER_W'(events_q[index]);
    end
    increment[CNT_PAYLOAD_BYTES] = slice_valid_q ? COUNTER_W'(payload_bytes_q) : '0;
    increment[CNT_BUDGET_BYTES]  = slice_valid_q ? COUNTER_W'(budget_bytes_q) : '0;
  end

  for (genvar index = 0; index < NUM_COUNTERS; index++) begin : g_counter
    logic [COUNTER_W:0] sum;
    logic               clear;

    assign clear = write_counter && (counter_index == 5'(index));
    assign sum   = {1'b0, clear ? '0 : counter_q[index]} + {1'b0, increment[index]};

    always_ff @(posedge clk or negedge apb_rst_n) begin
      if (!apb_rst_n) begin
        counter_q[index] <= '0;
      end else if (clear || (increment[index] != '0)) begin
        counter_q[index] <= sum[COUNTER_W] ? COUNTER_FULL : sum[COUNTER_W-1:0];
      end
    end
  end

  // INTERRUPT
  logic [NUM_EVENTS-1:0] irq_status_q;
  logic [NUM_EVENTS-1:0] irq_enable_q;
  logic [NUM_EVENTS-1:0] status_clear;

  assign strobed_data  = merge('0);
  assign enable_merged = merge(APB_DATA_W'(irq_enable_q));
  assign status_clear  = write_irq_status ? strobed_data[NUM_EVENTS-1:0] : '0;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq          <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~status_clear) | events_q;
      if (write_irq_enable) irq_enable_q <= enable_merged[NUM_EVENTS-1:0];
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // READ MUX
  logic [APB_DATA_W-1:0] status_word;

  always_comb begin
    status_word = '0;
    status_word[STATUS_BUSY] = (ctx_reg_used != 2'b00);
    status_word[STATUS_COMMIT_PENDING] = pending_q;
    status_word[STATUS_CTX0_USED] = ctx_reg_used[0];
    status_word[STATUS_CTX1_USED] = ctx_reg_used[1];
    status_word[STATUS_SHADOW_VALID] = shadow_valid;
  end

  always_comb begin
    read_data = '0;
    if (hit_counter) begin
      read_data = counter_q[counter_index];
    end else begin
      case (paddr)
        ADDR_ID: read_data = ID_VALUE;
        ADDR_CTRL: begin
          read_data[CTRL_ENABLE] = enable_q;
          read_data[CTRL_COMMIT] = pending_q;
        end
        ADDR_STATUS: read_data = status_word;
        ADDR_FRAME_NUMBER: read_data = frame_number_q;
        ADDR_CFG_SIZE: read_data = size_word;
        ADDR_CFG_FORMAT: read_data = format_word;
        ADDR_CFG_RATE: read_data = rate_word;
        ADDR_CFG_OFFSET: read_data = offset_word;
        ADDR_IRQ_STATUS: read_data = APB_DATA_W'(irq_status_q);
        ADDR_IRQ_ENABLE: read_data = APB_DATA_W'(irq_enable_q);
        ADDR_LAST_SLICE: read_data = APB_DATA_W'(last_slice_q);
        default: read_data = '0;
      endcase
    end
  end

  // MIP TABLE WRITE
  // Every window write has one wait state. The copies read the row in the first access cycle and
  // write the merged row in the second, both from flops, so a reset warning after the answer
  // cannot swallow a write that was answered without an error.
  assign mip_write_access = psel & pwrite & hit_mip;
  assign mip_start = mip_write_access & apb_gate & ~mip_first_q & ~mip_second_q;

  always_ff @(posedge clk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      mip_first_q  <= 1'b0;
      mip_second_q <= 1'b0;
      mip_read_q   <= 1'b0;
      mip_write_q  <= 1'b0;
    end else begin
      mip_first_q  <= mip_start;
      mip_second_q <= mip_second_next;
      mip_read_q   <= mip_start & ~decode_error;
      mip_write_q  <= mip_first_q & apb_gate & ~decode_error & ~mip_unprepared;
    end
  end

  always_ff @(posedge clk) begin
    if (mip_start) begin
      ctrl_mip_wr_addr <= MIP_ADDR_W'((paddr - ADDR_MIP_BASE) >> 2);
      ctrl_mip_wr_data <= pwdata;
    end
  end

  // Both strobes are held back in a warning cycle of either domain, and the write strobe also
  // whenever pready is low, so an access held by the register reset never writes the table.
  assign ctrl_mip_wr_prepare = mip_read_q & apb_gate & core_gate;
  assign ctrl_mip_wr_valid   = mip_write_q & ready_q & core_gate;

endmodule
