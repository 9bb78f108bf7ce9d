module bly_slot_sched_sva
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic                              clk,
    input logic                              core_rst_n,
    input logic                              core_rst_warn_next,
    input logic                              seq_sched_push,
    input bly_slot_desc_t                    seq_sched_slot,
    input logic                              m_slice_tvalid,
    input logic                              m_slice_tready,
    input logic           [SLICE_BEAT_W-1:0] m_slice_tdata,
    input logic                              m_slice_tlast,
    input logic           [             1:0] m_slice_tuser,
    input logic                              sched_seq_slot_end,
    input logic                              sched_sbuf_slot_done,
    input logic                              sched_sbuf_rd_valid,
    input logic                              sched_ctrl_slice_sent,
    input logic                              sched_ctrl_slice_dropped
);

  // The checks start with the first core reset, because the state before it is random.
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) reset_seen_q <= 1'b1;
  end

  // The warning cycle withdraws the beat on the bus and is always followed by the reset.
  logic core_rst_warn;

  always_ff @(posedge clk) core_rst_warn <= core_rst_warn_next;

  assign checking = core_rst_n && reset_seen_q && !core_rst_warn;

  localparam int TIME_W = 32;
  localparam int DEPTH = 8;
  localparam int PTR_W = $clog2(DEPTH);

  // EXPECTED SLOTS
  // Every push is due at the port OFFSET - 1 cycles later and ends SLOT_BEATS cycles after that.
  logic [TIME_W-1:0] cycle_q;
  logic [DEPTH-1:0][TIME_W-1:0] start_time_q;
  logic [DEPTH-1:0][TIME_W-1:0] end_time_q;
  logic [DEPTH-1:0][SLOT_BEATS_W-1:0] beats_fifo_q;
  logic [PTR_W-1:0] push_ptr_q;
  logic [PTR_W-1:0] start_ptr_q;
  logic [PTR_W-1:0] end_ptr_q;
  logic [PTR_W:0] start_count_q;
  logic [PTR_W:0] end_count_q;
  logic slot_due;
  logic end_due;

  assign slot_due = (start_count_q != '0) && (start_time_q[start_ptr_q] == cycle_q);
  assign end_due  = (end_count_q != '0) && (end_time_q[end_ptr_q] == cycle_q);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      cycle_q       <= '0;
      start_time_q  <= '0;
      end_time_q    <= '0;
      beats_fifo_q  <= '0;
      push_ptr_q    <= '0;
      start_ptr_q   <= '0;
      end_ptr_q     <= '0;
      start_count_q <= '0;
      end_count_q   <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (seq_sched_push) begin
        start_time_q[push_ptr_q] <= cycle_q + TIME_W'(seq_sched_slot.offset) - 1'b1;
        end_time_q[push_ptr_q] <= cycle_q + TIME_W'(seq_sched_slot.offset) - TIME_W'(2)
            + TIME_W'(seq_sched_slot.slot_beats);
        beats_fifo_q[push_ptr_q] <= seq_sched_slot.slot_beats;
        push_ptr_q <= push_ptr_q + 1'b1;
      end
      if (slot_due) start_ptr_q <= start_ptr_q + 1'b1;
      if (end_due) end_ptr_q <= end_ptr_q + 1'b1;
      start_count_q <= start_count_q + (PTR_W + 1)'(seq_sched_push) - (PTR_W + 1)'(slot_due);
      end_count_q   <= end_count_q + (PTR_W + 1)'(seq_sched_push) - (PTR_W + 1)'(end_due);
    end
  end

  // OPEN SLICE
  logic                    accepted;
  logic                    header_q;
  logic                    header_new;
  logic                    between_q;
  logic [SLOT_BEATS_W-1:0] beats_q;
  logic [SLOT_BEATS_W-1:0] slice_beats_q;
  logic [SLOT_BEATS_W-1:0] slice_beats;

  assign accepted = m_slice_tvalid && m_slice_tready;
  assign header_new = m_slice_tvalid && m_slice_tuser[0] && !header_q;
  assign slice_beats = sched_ctrl_slice_sent ? beats_fifo_q[start_ptr_q] : slice_beats_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      header_q      <= 1'b0;
      between_q     <= 1'b1;
      beats_q       <= '0;
      slice_beats_q <= '0;
    end else begin
      header_q <= m_slice_tvalid && m_slice_tuser[0] && !m_slice_tready;
      slice_beats_q <= slice_beats;
      if (accepted) begin
        between_q <= m_slice_tlast;
        beats_q   <= m_slice_tlast ? '0 : beats_q + 1'b1;
      end
    end
  end

  // STREAM
  a_beat_held :
  assert property (@(posedge clk) disable iff (!checking)
      m_slice_tvalid && !m_slice_tready |=> core_rst_warn || (m_slice_tvalid && $stable(
      m_slice_tdata
  ) && $stable(
      m_slice_tlast
  ) && $stable(
      m_slice_tuser
  )))
  else $error("stalled slice beat changed before it was taken");

  a_user_values :
  assert property (@(posedge clk) disable iff (!checking) m_slice_tvalid |-> m_slice_tuser != 2'b11)
  else $error("header and cut flag on one beat");

  a_closing_beat :
  assert property (@(posedge clk) disable iff (!checking)
      m_slice_tvalid && m_slice_tuser[1] |-> m_slice_tlast && (m_slice_tdata == '0))
  else $error("cut flag on a beat that is not an empty closing beat");

  // SLICE FRAMING
  a_idle_between :
  assert property (@(posedge clk) disable iff (!checking) !m_slice_tvalid |-> between_q)
  else $error("bus idle with a slice open");

  a_header_first :
  assert property (@(posedge clk) disable iff (!checking)
      accepted |-> m_slice_tuser[0] == between_q)
  else $error("tuser[0] not exactly on the first beat of a slice");

  a_beats_in_slot :
  assert property (@(posedge clk) disable iff (!checking) accepted |-> beats_q < slice_beats)
  else $error("slice longer than its slot");

  a_full_slot :
  assert property (@(posedge clk) disable iff (!checking)
      accepted && m_slice_tlast && !m_slice_tuser[1] |-> beats_q + 1'b1 == slice_beats)
  else $error("tlast not on the last beat of the slot");

  a_cut_slice :
  assert property (@(posedge clk) disable iff (!checking)
      accepted && m_slice_tuser[1] |-> beats_q + 1'b1 <= slice_beats)
  else $error("closing beat beyond the slot length");

  // SLOT ACCOUNTING
  a_slot_on_time :
  assert property (@(posedge clk) disable iff (!checking)
      (sched_ctrl_slice_sent || sched_ctrl_slice_dropped) == slot_due)
  else $error("slot sent or dropped off its cycle, twice or not at all");

  a_sent_or_dropped :
  assert property (@(posedge clk) disable iff (!checking)
      sched_ctrl_slice_sent |-> !sched_ctrl_slice_dropped)
  else $error("slot both sent and dropped");

  a_header_when_sent :
  assert property (@(posedge clk) disable iff (!checking) sched_ctrl_slice_sent == header_new)
  else $error("header beat without a sent slot or a sent slot without a header");

  a_slot_end_on_time :
  assert property (@(posedge clk) disable iff (!checking) sched_seq_slot_end == end_due)
  else $error("slot end not SLOT_BEATS cycles after the slot start");

  // READ HALF SWITCH
  a_switch_before_end :
  assert property (@(posedge clk) disable iff (!checking)
      sched_sbuf_slot_done |=> sched_seq_slot_end)
  else $error("read half switched without a slot end in the next cycle");

  a_end_after_switch :
  assert property (@(posedge clk) disable iff (!checking) sched_seq_slot_end |-> $past(
      sched_sbuf_slot_done
  ))
  else $error("slot end without a read half switch in the cycle before");

  a_no_read_at_switch :
  assert property (@(posedge clk) disable iff (!checking)
      sched_sbuf_slot_done |-> !sched_sbuf_rd_valid)
  else $error("payload read in the cycle the read half switches");

endmodule

bind bly_slot_sched bly_slot_sched_sva u_slot_sched_sva (
    .clk                     (clk),
    .core_rst_n              (core_rst_n),
    .core_rst_warn_next      (core_rst_warn_next),
    .seq_sched_push          (seq_sched_push),
    .seq_sched_slot          (seq_sched_slot),
    .m_slice_tvalid          (m_slice_tvalid),
    .m_slice_tready          (m_slice_tready),
    .m_slice_tdata           (m_slice_tdata),
    .m_slice_tlast           (m_slice_tlast),
    .m_slice_tuser           (m_slice_tuser),
    .sched_seq_slot_end      (sched_seq_slot_end),
    .sched_sbuf_slot_done    (sched_sbuf_slot_done),
    .sched_sbuf_rd_valid     (sched_sbuf_rd_valid),
    .sched_ctrl_slice_sent   (sched_ctrl_slice_sent),
    .sched_ctrl_slice_dropped(sched_ctrl_slice_dropped)
);
