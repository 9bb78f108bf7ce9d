// Assertions on the slot scheduler and its output stream.
module bly_slot_sched_checker
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic                               clk,
    input logic                               core_rst_n,
    input logic                               core_rst_warn_next,
    input logic                               m_slice_tvalid,
    input logic                               m_slice_tready,
    input logic            [SLICE_BEAT_W-1:0] m_slice_tdata,
    input logic                               m_slice_tlast,
    input logic            [             1:0] m_slice_tuser,
    input logic                               slot_start,
    input logic                               active_q,
    input logic            [             2:0] queued_q,
    input logic                               seq_sched_push,
    input logic                               sched_sbuf_rd_valid,
    input logic                               sched_sbuf_slot_done,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slice_info_t                    sbuf_sched_info,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_desc_t                     head_slot
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic core_rst_warn;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) core_rst_warn <= 1'b0;
    else core_rst_warn <= core_rst_warn_next;
  end

  // STREAM
  a_beat_held :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      m_slice_tvalid && !m_slice_tready |=> core_rst_warn || (m_slice_tvalid && $stable(
      m_slice_tdata
  ) && $stable(
      m_slice_tlast
  ) && $stable(
      m_slice_tuser
  )))
  else $error("stalled slice beat changed before it was taken");

  a_quiet_in_warning :
  assert property (@(posedge clk) disable iff (!core_rst_n) core_rst_warn |-> !m_slice_tvalid)
  else $error("slice beat offered in the warning cycle of the core reset");

  a_user_values :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      m_slice_tvalid |-> (m_slice_tuser != 2'b11) && (!m_slice_tuser[1] || m_slice_tlast))
  else $error("tuser marks a header and a cut on one beat, or a cut without tlast");

  // SLOTS
  a_slots_apart :
  assert property (@(posedge clk) disable iff (!core_rst_n) slot_start |-> !active_q)
  else $error("slot started before the previous slot ended");

  a_slot_length :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      slot_start |-> head_slot.slot_beats >= SLOT_BEATS_W'(2))
  else $error("slot shorter than two beats");

  a_no_read_at_switch :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sched_sbuf_slot_done |-> !sched_sbuf_rd_valid)
  else $error("payload read in the cycle the read half switches");

  a_queue_room :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      seq_sched_push |-> (queued_q < 3'd4) || slot_start)
  else $error("slot queue overflow");

  a_slice_matches_slot :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      slot_start |-> (sbuf_sched_info.row == head_slot.row)
      && (sbuf_sched_info.ctx == head_slot.ctx))
  else $error("slice buffer half holds another row than the slot");

  a_payload_fits :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      slot_start |-> (SLOT_BEATS_W'((sbuf_sched_info.payload_bytes + 16'd7) >> 3)
      <= head_slot.slot_beats - SLOT_BEATS_W'(HEADER_BEATS)))
  else $error("payload longer than the slot budget");

endmodule

bind bly_slot_sched bly_slot_sched_checker u_slot_sched_checker (
    .clk                 (clk),
    .core_rst_n          (core_rst_n),
    .core_rst_warn_next  (core_rst_warn_next),
    .m_slice_tvalid      (m_slice_tvalid),
    .m_slice_tready      (m_slice_tready),
    .m_slice_tdata       (m_slice_tdata),
    .m_slice_tlast       (m_slice_tlast),
    .m_slice_tuser       (m_slice_tuser),
    .slot_start          (slot_start),
    .active_q            (active_q),
    .queued_q            (queued_q),
    .seq_sched_push      (seq_sched_push),
    .sched_sbuf_rd_valid (sched_sbuf_rd_valid),
    .sched_sbuf_slot_done(sched_sbuf_slot_done),
    .sbuf_sched_info     (sbuf_sched_info),
    .head_slot           (queue_q[head_q].slot)
);
