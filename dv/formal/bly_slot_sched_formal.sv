module bly_slot_sched_formal
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    parameter bit SLOTS = 1'b0  // slot framing and accounting instead of beat stability
) (
    input logic clk,
    input logic rst_n_in,

    input bly_frame_ctx_t  [             1:0] ctrl_all_frame_ctx,
    input logic                               seq_sched_push,
    input bly_slot_desc_t                     seq_sched_slot,
    input logic            [SLICE_BEAT_W-1:0] sbuf_sched_rd_data,
    input bly_slice_info_t                    sbuf_sched_info,
    input logic                               m_slice_tready,

    input logic [    OFFSET_W-1:0] fixed_offset,  // offset of every slot in the run
    input logic [SLOT_BEATS_W-1:0] fixed_beats    // SLOT_BEATS of every slot in the run
);

  // Sizes are reduced so that a few slots fit in the proof depth.
  localparam int MIN_OFFSET = 3;
  localparam int MAX_OFFSET = 12;
  localparam int MIN_BEATS = HEADER_BEATS + 1;
  localparam int MAX_BEATS = 8;
  localparam int HISTORY = 24;
  localparam int AGE_W = 5;

  // RESET
  logic core_rst_n;
  logic core_rst_warn;
  logic core_rst_gate;
  logic core_rst_warn_next;
  logic core_rst_gate_next;
  logic init_q = 1'b1;

  bly_reset_sync u_core_sync (
      .clk          (clk),
      .rst_n_in     (rst_n_in),
      .rst_n_out    (core_rst_n),
      .rst_warn     (core_rst_warn),
      .rst_gate     (core_rst_gate),
      .rst_warn_next(core_rst_warn_next),
      .rst_gate_next(core_rst_gate_next)
  );

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !core_rst_n);

  // SCHEDULER
  logic                       sched_sbuf_rd_valid;
  logic [   SLICE_ADDR_W-1:0] sched_sbuf_rd_addr;
  logic                       sched_sbuf_slot_done;
  logic                       m_slice_tvalid;
  logic [   SLICE_BEAT_W-1:0] m_slice_tdata;
  logic                       m_slice_tlast;
  logic [                1:0] m_slice_tuser;
  logic                       sched_seq_slot_end;
  logic                       sched_seq_slot_ctx;
  logic                       sched_ctrl_slice_sent;
  logic                       sched_ctrl_slice_cut;
  logic                       sched_ctrl_slice_dropped;
  logic                       sched_ctrl_last_beat_stall;
  logic                       sched_reg_slice_valid;
  logic [PAYLOAD_BYTES_W-1:0] sched_reg_payload_bytes;
  logic [PAYLOAD_BYTES_W-1:0] sched_reg_budget_bytes;
  logic [      CTU_ROW_W-1:0] sched_reg_row;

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

  // SLOT PUSHES
  // Every slot of the run has the same offset and length, and pushes are at least one slot
  // apart, so slots never overlap as the row start rule guarantees.
  logic [    OFFSET_W-1:0] fixed_offset_q;
  logic [SLOT_BEATS_W-1:0] fixed_beats_q;
  logic [       AGE_W-1:0] push_age_q;  // cycles since the last push, saturating
  logic [     HISTORY-1:0] push_history_q;  // a push i + 1 cycles ago in bit i

  always_ff @(posedge clk) begin
    fixed_offset_q <= fixed_offset;
    fixed_beats_q  <= fixed_beats;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      push_age_q     <= '1;
      push_history_q <= '0;
    end else begin
      push_age_q     <= seq_sched_push ? AGE_W'(1) : ((push_age_q != '1) ? push_age_q + 1'b1 : '1);
      push_history_q <= {push_history_q[HISTORY-2:0], seq_sched_push};
    end
  end

  always_comb begin
    assume (init_q || ((fixed_offset == fixed_offset_q) && (fixed_beats == fixed_beats_q)));
    assume ((fixed_offset >= OFFSET_W'(MIN_OFFSET)) && (fixed_offset <= OFFSET_W'(MAX_OFFSET)));
    assume ((fixed_beats >= SLOT_BEATS_W'(MIN_BEATS)) && (fixed_beats <= SLOT_BEATS_W'(MAX_BEATS)));
    assume (!seq_sched_push || ((seq_sched_slot.offset == fixed_offset)
        && (seq_sched_slot.slot_beats == fixed_beats)
        && (SLOT_BEATS_W'(push_age_q) >= fixed_beats)));
  end

  // STREAM HISTORY
  logic                    core_rst_n_q;
  logic                    stall_q;
  logic [SLICE_BEAT_W-1:0] tdata_q;
  logic                    tlast_q;
  logic [             1:0] tuser_q;
  logic                    header_q;
  logic                    between_q;  // no slice open on the bus
  logic [SLOT_BEATS_W-1:0] beats_q;  // beats of the open slice transferred so far
  logic                    accepted;
  logic                    header_new;

  assign accepted   = m_slice_tvalid && m_slice_tready;
  assign header_new = m_slice_tvalid && m_slice_tuser[0] && !header_q;

  always_ff @(posedge clk) begin
    core_rst_n_q <= core_rst_n && !init_q;
    stall_q      <= m_slice_tvalid && !m_slice_tready;
    tdata_q      <= m_slice_tdata;
    tlast_q      <= m_slice_tlast;
    tuser_q      <= m_slice_tuser;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      header_q  <= 1'b0;
      between_q <= 1'b1;
      beats_q   <= '0;
    end else begin
      header_q <= m_slice_tvalid && m_slice_tuser[0] && !m_slice_tready;
      if (accepted) begin
        between_q <= m_slice_tlast;
        beats_q   <= m_slice_tlast ? '0 : beats_q + 1'b1;
      end
    end
  end

  // PROPERTIES
  logic [HISTORY-1:0] start_mask;
  logic [HISTORY-1:0] end_mask;
  logic [HISTORY-1:0] last_mask;

  assign start_mask = HISTORY'(1) << (fixed_offset - OFFSET_W'(2));
  assign end_mask   = HISTORY'(1) << (fixed_offset - OFFSET_W'(3) + OFFSET_W'(fixed_beats));
  assign last_mask  = HISTORY'(1) << (fixed_offset - OFFSET_W'(4) + OFFSET_W'(fixed_beats));

  if (!SLOTS) begin : g_stream
    // The bus state register is idle exactly when no beat is on the bus, a lemma for
    // k-induction.
    always_comb begin
      if (core_rst_n) begin
        assert (m_slice_tvalid == ((u_sched.bus_q != 3'd0) && !core_rst_warn));
        assert (!m_slice_tvalid || (m_slice_tuser != 2'b11));
        assert (!m_slice_tvalid || !m_slice_tuser[1] || (m_slice_tlast && (m_slice_tdata == '0)));
      end
      if (core_rst_n && core_rst_n_q && stall_q && !core_rst_warn) begin
        assert (m_slice_tvalid);
        assert (m_slice_tdata == tdata_q);
        assert (m_slice_tlast == tlast_q);
        assert (m_slice_tuser == tuser_q);
      end
    end
  end else begin : g_slots
    // The warning cycle withdraws the beat on the bus and is always followed by the reset.
    always_comb begin
      if (core_rst_n && !core_rst_warn) begin
        assert (m_slice_tvalid || between_q);
        assert (!accepted || (m_slice_tuser[0] == between_q));
        assert (!accepted || (beats_q < fixed_beats));
        assert (!(accepted && m_slice_tlast && !m_slice_tuser[1])
            || (beats_q + 1'b1 == fixed_beats));
        assert (!(accepted && m_slice_tuser[1]) || (beats_q + 1'b1 <= fixed_beats));
        assert ((sched_ctrl_slice_sent || sched_ctrl_slice_dropped)
            == ((push_history_q & start_mask) != '0));
        assert (!(sched_ctrl_slice_sent && sched_ctrl_slice_dropped));
        assert (sched_ctrl_slice_sent == header_new);
        assert (sched_seq_slot_end == ((push_history_q & end_mask) != '0));
        assert (sched_sbuf_slot_done == ((push_history_q & last_mask) != '0));
        assert (!(sched_sbuf_slot_done && sched_sbuf_rd_valid));
      end
    end
  end

endmodule
