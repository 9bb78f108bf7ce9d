// Assertions of the input unit: ports in reset, row buffer halves, fetch schedule and entries.
module bly_input_checker
  import bly_pkg::*;
#(
    parameter  int CHROMA_LEAD = 4,
    localparam int LEAD_W      = $clog2(CHROMA_LEAD + 1)
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             rst_warn,
    input logic                             s_luma_tready,
    input logic                             s_chroma_tready,
    // Only the busy flag, count and entry index of each slot are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t                        seq_fetch_slot,
    input bly_slot_t                        seq_search_slot,
    input bly_slot_t                        seq_decide_slot,
    input bly_slot_t                        seq_recon_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                             luma_write_valid,
    input logic                             luma_write_half,
    input logic                             chroma_write_valid,
    input logic                             chroma_write_half,
    input logic                             fetch_luma_read,
    input logic                             fetch_chroma_read,
    input logic                             fetch_read_half,
    input logic      [            1:0]      half_ready,
    input logic                             stage_row_valid,
    input logic      [PLANE_ROW_W-1:0]      stage_row,
    input logic                             frame_close,
    input logic                             frame_close_ctx,
    input logic                             sof_open,
    input logic                             sof_ctx,
    input logic                             sof_grant,
    input logic      [            1:0]      ctx_used,
    input logic      [            1:0]      close_valid,
    input logic      [            1:0]      close_count,
    input logic                             held_enter,
    input logic      [    PIXEL_W-1:0]      held_beats,
    input logic                             held_release,
    input logic                             held_word_write,
    input logic                             held_line_end,
    input logic      [     LEAD_W-1:0]      held_lines,
    input logic      [     LEAD_W-1:0]      paired_lines,
    input logic      [CHROMA_LEAD-1:0][3:0] held_tags,           // half, then line index
    input logic      [            3:0]      no_sof_total
);

  localparam logic [SLOT_COUNT_W-1:0] LUMA_WRITE_FIRST = SLOT_COUNT_W'(3);
  localparam logic [SLOT_COUNT_W-1:0] LUMA_WRITE_LAST = SLOT_COUNT_W'(18);
  localparam logic [SLOT_COUNT_W-1:0] CHROMA_WRITE_FIRST = SLOT_COUNT_W'(19);
  localparam logic [SLOT_COUNT_W-1:0] CHROMA_WRITE_LAST = SLOT_COUNT_W'(26);

  // PORTS IN RESET
  a_luma_ready_blocked :
  assert property (@(posedge clk) rst_warn |-> !s_luma_tready);

  a_chroma_ready_blocked :
  assert property (@(posedge clk) rst_warn |-> !s_chroma_tready);

  // ROW BUFFER HALVES
  a_fetch_reads_ready_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_luma_read || fetch_chroma_read |-> half_ready[fetch_read_half]);

  a_luma_write_not_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      luma_write_valid && fetch_luma_read |-> luma_write_half != fetch_read_half);

  a_chroma_write_not_fetched :
  assert property (@(posedge clk) disable iff (!rst_n)
      chroma_write_valid && fetch_chroma_read |-> chroma_write_half != fetch_read_half);

  // FETCH SCHEDULE
  a_luma_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_row_valid && stage_row < PLANE_ROW_W'(PLANE_CHROMA_ROW) |-> seq_fetch_slot.busy &&
      seq_fetch_slot.count >= LUMA_WRITE_FIRST && seq_fetch_slot.count <= LUMA_WRITE_LAST);

  a_chroma_write_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_row_valid && stage_row >= PLANE_ROW_W'(PLANE_CHROMA_ROW) |-> seq_fetch_slot.busy &&
      seq_fetch_slot.count >= CHROMA_WRITE_FIRST && seq_fetch_slot.count <= CHROMA_WRITE_LAST);

  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_row_valid |-> int'(stage_row) == int'(seq_fetch_slot.count) - int'(LUMA_WRITE_FIRST));

  // CTU BUFFER ENTRIES
  a_entry_not_searched :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_slot.busy && seq_search_slot.busy |->
      seq_fetch_slot.token.ctu_buf != seq_search_slot.token.ctu_buf);

  a_entry_not_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_slot.busy && seq_decide_slot.busy |->
      seq_fetch_slot.token.ctu_buf != seq_decide_slot.token.ctu_buf);

  a_entry_not_reconstructed :
  assert property (@(posedge clk) disable iff (!rst_n)
      seq_fetch_slot.busy && seq_recon_slot.busy |->
      seq_fetch_slot.token.ctu_buf != seq_recon_slot.token.ctu_buf);

  // FRAME CLOSE QUEUE
  a_close_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_count != 2'd0 |-> int'(close_count) + int'(close_valid[1]) <= 2);

  a_close_shown :
  assert property (@(posedge clk) disable iff (!rst_n) frame_close |-> close_valid[0]);

  // START OF FRAME
  a_sof_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) sof_open |-> !ctx_used[sof_ctx]);

  a_close_after_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      sof_grant |=> !(frame_close && frame_close_ctx == $past(sof_ctx)));

  // HELD CHROMA LINES
  logic [1:0] half_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) half_ready_q <= '0;
    else half_ready_q <= half_ready;
  end

  a_held_line_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_enter |-> held_beats <= PIXEL_W'(CHROMA_LEAD));

  a_held_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) held_lines <= LEAD_W'(CHROMA_LEAD));

  a_held_pairs_at_head :
  assert property (@(posedge clk) disable iff (!rst_n) paired_lines <= held_lines);

  a_release_port_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      held_release |-> !held_word_write && !held_line_end);

  a_no_sof_room :
  assert property (@(posedge clk) disable iff (!rst_n) no_sof_total <= 4'd8);

  for (genvar entry = 0; entry < CHROMA_LEAD; entry++) begin : g_held_entry
    a_row_ready_after_its_lines :
    assert property (@(posedge clk) disable iff (!rst_n)
        half_ready[held_tags[entry][3]] && !half_ready_q[held_tags[entry][3]] |->
        paired_lines <= LEAD_W'(entry));
  end

endmodule

bind bly_input bly_input_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .rst_warn(rst_warn),
    .s_luma_tready(s_luma_tready),
    .s_chroma_tready(s_chroma_tready),
    .seq_fetch_slot(seq_fetch_slot),
    .seq_search_slot(seq_search_slot),
    .seq_decide_slot(seq_decide_slot),
    .seq_recon_slot(seq_recon_slot),
    .luma_write_valid(luma_rowbuf_write_valid),
    .luma_write_half(luma_rowbuf_write_half),
    .chroma_write_valid(chroma_rowbuf_write_valid),
    .chroma_write_half(chroma_rowbuf_write_half),
    .fetch_luma_read(fetch_rowbuf_luma_read),
    .fetch_chroma_read(fetch_rowbuf_chroma_read),
    .fetch_read_half(fetch_rowbuf_read_half),
    .half_ready(input_half_ready),
    .stage_row_valid(fetch_stage_row_valid),
    .stage_row(fetch_stage_row.row),
    .frame_close(input_seq_frame_close),
    .frame_close_ctx(input_seq_frame_ctx),
    .sof_open(input_ctrl_sof_open),
    .sof_ctx(input_ctrl_sof_ctx),
    .sof_grant(sof_grant_s1),
    .ctx_used(ctrl_input_ctx_used),
    .close_valid(u_frame.close_valid_q),
    .close_count(u_frame.close_count),
    .held_enter(u_chroma_sink.held_enter),
    .held_beats(u_chroma_sink.index_stored_beats),
    .held_release(chroma_release_s2),
    .held_word_write(u_chroma_sink.word_write),
    .held_line_end(u_chroma_sink.beat_in_line && u_chroma_sink.beat_last_s2 && !chroma_hold_s2),
    .held_lines(u_frame.held_lines_q),
    .held_tags(u_frame.held_tag_q),
    .paired_lines(u_frame.paired_lines_q),
    .no_sof_total(u_frame.no_sof_total)
);
