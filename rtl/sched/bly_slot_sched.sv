// Slot scheduler: sends each slice in its slot with header, payload and padding.
module bly_slot_sched
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic core_rst_warn_next,

    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input logic                 seq_sched_push,
    input bly_slot_desc_t       seq_sched_slot,

    output logic                               sched_sbuf_rd_valid,
    output logic            [SLICE_ADDR_W-1:0] sched_sbuf_rd_addr,
    input  logic            [SLICE_BEAT_W-1:0] sbuf_sched_rd_data,
    // Only some fields of the shared records are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_slice_info_t                    sbuf_sched_info,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                               sched_sbuf_slot_done,

    output logic                    m_slice_tvalid,
    input  logic                    m_slice_tready,
    output logic [SLICE_BEAT_W-1:0] m_slice_tdata,
    output logic                    m_slice_tlast,
    output logic [             1:0] m_slice_tuser,

    output logic sched_seq_slot_end,
    output logic sched_seq_slot_ctx,

    output logic                       sched_ctrl_slice_sent,
    output logic                       sched_ctrl_slice_cut,
    output logic                       sched_ctrl_slice_dropped,
    output logic                       sched_ctrl_last_beat_stall,
    output logic                       sched_reg_slice_valid,
    output logic [PAYLOAD_BYTES_W-1:0] sched_reg_payload_bytes,
    output logic [PAYLOAD_BYTES_W-1:0] sched_reg_budget_bytes,
    output logic [      CTU_ROW_W-1:0] sched_reg_row
);

  // The first beat is loaded two cycles before it is due at the port, counted from the cycle of
  // the push, which is the cycle after the row start.
  localparam int LOAD_LEAD = 2;
  localparam int NOW_W = 24;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam logic [1:0] USER_HEADER = 2'b01;
  localparam logic [1:0] USER_CUT = 2'b10;

  typedef enum logic [2:0] {
    BUS_IDLE,
    BUS_SEND,
    BUS_HOLD_CUT,
    BUS_CLOSE,
    BUS_HOLD_LAST
  } bus_state_e;

  // TIME AND SLOT QUEUE
  typedef struct packed {
    logic [NOW_W-1:0] due;
    bly_slot_desc_t   slot;
  } queue_entry_t;

  logic [NOW_W-1:0] now_q;
  queue_entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] head_q;
  logic [QUEUE_PTR_W-1:0] tail_q;
  logic [QUEUE_PTR_W:0] queued_q;
  logic slot_start;

  assign slot_start = (queued_q != '0) && (queue_q[head_q].due == now_q);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      now_q    <= '0;
      queue_q  <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      queued_q <= '0;
    end else begin
      now_q <= now_q + NOW_W'(1);
      if (seq_sched_push) begin
        queue_q[tail_q] <= '{
            due: now_q + NOW_W'(seq_sched_slot.offset) - NOW_W'(LOAD_LEAD),
            slot: seq_sched_slot
        };
        tail_q <= tail_q + QUEUE_PTR_W'(1);
      end
      if (slot_start) head_q <= head_q + QUEUE_PTR_W'(1);
      queued_q <= queued_q + (QUEUE_PTR_W + 1)'(seq_sched_push) - (QUEUE_PTR_W + 1)'(slot_start);
    end
  end

  // NOMINAL SLOT
  // The slot runs its full length whether the slice is sent, cut or dropped, so the buffer
  // halves and frame contexts are released on the schedule the sequencer assumed.
  bly_slot_desc_t slot_q;
  logic active_q;
  logic send_q;
  logic [SLOT_BEATS_W-1:0] beat_q;
  logic [SLOT_BEATS_W-1:0] payload_beats_q;
  logic [2:0] tail_bytes_q;
  logic [SLOT_BEATS_W-1:0] next_beat;
  logic [SLOT_BEATS_W-1:0] load_beat;
  logic [SLOT_BEATS_W-1:0] load_beats;
  logic load_last;
  logic last_load_q;  // this cycle loads the last beat of the slot
  logic bus_free;
  logic start_send;
  logic stall;
  logic accepted;
  bus_state_e bus_q;
  bus_state_e bus_next;

  assign accepted = m_slice_tvalid & m_slice_tready;
  assign stall = m_slice_tvalid & ~m_slice_tready;
  assign bus_free = !m_slice_tvalid || (accepted && m_slice_tlast && (bus_q != BUS_HOLD_CUT));
  assign start_send = slot_start && bus_free;
  assign load_beat = slot_start ? '0 : beat_q;
  assign next_beat = load_beat + SLOT_BEATS_W'(1);
  assign load_beats = slot_start ? queue_q[head_q].slot.slot_beats : slot_q.slot_beats;
  assign load_last = last_load_q;

  logic [SLOT_BEATS_W-1:0] start_payload_beats;
  logic [SLOT_BEATS_W-1:0] start_payload_room;

  assign start_payload_room = queue_q[head_q].slot.slot_beats - SLOT_BEATS_W'(HEADER_BEATS);
  assign start_payload_beats = (SLOT_BEATS_W'(sbuf_sched_info.payload_bytes + 16'd7 >> 3)
      > start_payload_room) ? start_payload_room :
      SLOT_BEATS_W'(sbuf_sched_info.payload_bytes + 16'd7 >> 3);

  // The last beat is found one cycle ahead, which needs at least two beats in a slot.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      last_load_q <= 1'b0;
    end else begin
      last_load_q <= (slot_start || active_q) && !load_last
          && (next_beat == load_beats - SLOT_BEATS_W'(1));
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_q          <= '0;
      active_q        <= 1'b0;
      send_q          <= 1'b0;
      beat_q          <= '0;
      payload_beats_q <= '0;
      tail_bytes_q    <= '0;
    end else if (slot_start) begin
      slot_q          <= queue_q[head_q].slot;
      active_q        <= !load_last;
      send_q          <= start_send;
      beat_q          <= next_beat;
      payload_beats_q <= start_payload_beats;
      tail_bytes_q    <= sbuf_sched_info.payload_bytes[2:0];
    end else if (active_q) begin
      active_q <= !load_last;
      beat_q   <= next_beat;
      if (stall) send_q <= 1'b0;
    end
  end

  // SLOT END
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sched_seq_slot_end <= 1'b0;
      sched_seq_slot_ctx <= 1'b0;
    end else begin
      sched_seq_slot_end <= load_last;
      sched_seq_slot_ctx <= slot_start ? queue_q[head_q].slot.ctx : slot_q.ctx;
    end
  end

  assign sched_sbuf_slot_done = last_load_q;

  // PAYLOAD READ
  // The request for beat beat_q + 2 is registered here, because a read returns its word one
  // cycle later. It does not wait for the tready of the cycle it is issued in, because a stall
  // cuts the slice. The words read in the stall cycle and the cycle before it go unused.
  logic                    read_next;
  logic [SLICE_ADDR_W-1:0] read_addr_next;

  assign read_next = active_q && !load_last && send_q && !stall
      && (beat_q >= SLOT_BEATS_W'(HEADER_BEATS - 2))
      && (beat_q < payload_beats_q + SLOT_BEATS_W'(HEADER_BEATS - 2));
  assign read_addr_next = SLICE_ADDR_W'(beat_q - SLOT_BEATS_W'(HEADER_BEATS - 2));

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sched_sbuf_rd_valid <= 1'b0;
      sched_sbuf_rd_addr  <= '0;
    end else begin
      sched_sbuf_rd_valid <= read_next;
      sched_sbuf_rd_addr  <= read_addr_next;
    end
  end

  // BEAT CONTENTS
  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t frame;
  bly_slot_desc_t beat_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLICE_BEAT_W-1:0] beat_data;
  logic [SLICE_BEAT_W-1:0] payload_mask;
  logic [7:0] tool_flags;

  assign beat_slot = slot_start ? queue_q[head_q].slot : slot_q;
  assign frame = ctrl_all_frame_ctx[beat_slot.ctx];

  always_comb begin
    tool_flags = '0;
    tool_flags[0] = frame.mip_en;
    tool_flags[1] = frame.mts_en;
    tool_flags[2] = frame.dq_en;
    tool_flags[3] = frame.inter_row_en;
    tool_flags[4] = frame.chroma_420;

    payload_mask = '1;
    if ((load_beat == SLOT_BEATS_W'(HEADER_BEATS) + payload_beats_q - SLOT_BEATS_W'(1))
        && (tail_bytes_q != 3'd0)) begin
      payload_mask = ~({SLICE_BEAT_W{1'b1}} << {tail_bytes_q, 3'b000});
    end

    beat_data = '0;
    case (load_beat)
      SLOT_BEATS_W'(0): beat_data = {frame.frame_number, SYNC_WORD};
      SLOT_BEATS_W'(1): beat_data = frame.capture_time;
      SLOT_BEATS_W'(2): begin
        beat_data = {
          7'd0,
          beat_slot.late,
          6'd0,
          frame.depth,
          tool_flags,
          1'b0,
          sbuf_sched_info.qp,
          sbuf_sched_info.payload_bytes,
          8'd0,
          beat_slot.row
        };
      end
      SLOT_BEATS_W'(3): begin
        beat_data = {
          8'd0,
          HEADER_VERSION,
          1'b0,
          frame.base_qp,
          2'd0,
          frame.bpp16,
          4'd0,
          frame.height,
          4'd0,
          frame.width
        };
      end
      default: begin
        if (load_beat < SLOT_BEATS_W'(HEADER_BEATS) + payload_beats_q) begin
          beat_data = sbuf_sched_rd_data & payload_mask;
        end
      end
    endcase
  end

  // STREAM OUTPUT
  logic load_send;

  assign load_send = start_send || (active_q && send_q && !stall);

  always_comb begin
    bus_next = bus_q;
    if (load_send) begin
      bus_next = BUS_SEND;
    end else begin
      case (bus_q)
        BUS_SEND: begin
          if (!stall) bus_next = BUS_IDLE;
          else bus_next = m_slice_tlast ? BUS_HOLD_LAST : BUS_HOLD_CUT;
        end
        BUS_HOLD_CUT: if (accepted) bus_next = BUS_CLOSE;
        BUS_CLOSE, BUS_HOLD_LAST: if (accepted) bus_next = BUS_IDLE;
        default: bus_next = BUS_IDLE;
      endcase
    end
  end

  // The beat on the bus is withdrawn in the warning cycle, as the input streams drop tready, so
  // no transfer completes in the cycle before the core reset takes it. tvalid is a flop of its own
  // that takes the look-ahead warning, because the synchronizer's warning of the same cycle would
  // reach the port unregistered.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      bus_q          <= BUS_IDLE;
      m_slice_tvalid <= 1'b0;
    end else begin
      bus_q          <= bus_next;
      m_slice_tvalid <= (bus_next != BUS_IDLE) && !core_rst_warn_next;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      m_slice_tdata <= '0;
      m_slice_tlast <= 1'b0;
      m_slice_tuser <= '0;
    end else if (load_send) begin
      m_slice_tdata <= beat_data;
      m_slice_tlast <= load_last;
      m_slice_tuser <= (load_beat == '0) ? USER_HEADER : 2'b00;
    end else if ((bus_q == BUS_HOLD_CUT) && accepted) begin
      m_slice_tdata <= '0;
      m_slice_tlast <= 1'b1;
      m_slice_tuser <= USER_CUT;
    end
  end

  // EVENTS
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      sched_ctrl_slice_sent      <= 1'b0;
      sched_ctrl_slice_cut       <= 1'b0;
      sched_ctrl_slice_dropped   <= 1'b0;
      sched_ctrl_last_beat_stall <= 1'b0;
      sched_reg_slice_valid      <= 1'b0;
      sched_reg_payload_bytes    <= '0;
      sched_reg_budget_bytes     <= '0;
      sched_reg_row              <= '0;
    end else begin
      sched_ctrl_slice_sent      <= start_send;
      sched_ctrl_slice_dropped   <= slot_start && !bus_free;
      sched_ctrl_slice_cut       <= (bus_q == BUS_SEND) && !load_send && stall && !m_slice_tlast;
      sched_ctrl_last_beat_stall <= (bus_q == BUS_SEND) && !load_send && stall && m_slice_tlast;
      sched_reg_slice_valid      <= start_send;
      if (start_send) begin
        sched_reg_payload_bytes <= sbuf_sched_info.payload_bytes;
        sched_reg_budget_bytes  <= queue_q[head_q].slot.budget_bytes;
        sched_reg_row           <= queue_q[head_q].slot.row;
      end
    end
  end

endmodule
