// Assertions on the token sequencer.
module bly_seq_checker
  import bly_pkg::*;
(
    input logic                 clk,
    input logic                 core_rst_n,
    input logic                 input_seq_row_ready,
    input logic                 input_seq_row_ctx,
    input logic                 row_start,
    input logic      [2:0]      queued_q,
    input logic                 fetch_load,
    input logic                 fetch_handoff,
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t            seq_fetch_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [1:0]      open_q,
    input logic      [1:0]      closed_q,
    input logic                 input_seq_frame_close,
    input logic                 input_seq_frame_ctx,
    input logic                 sched_seq_slot_end,
    input logic                 sched_seq_slot_ctx,
    input logic      [1:0][3:0] outstanding_q,
    input logic      [1:0]      seq_ctrl_ctx_release,
    input logic                 done_held_q
);

  // ROW QUEUE
  a_queue_room :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      input_seq_row_ready |-> (queued_q < 3'd4) || row_start)
  else $error("row queue overflow");

  a_row_of_open_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      input_seq_row_ready |-> open_q[input_seq_row_ctx] && !closed_q[input_seq_row_ctx])
  else $error("row ready for a frame context that is not open");

  a_close_open_frame :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      input_seq_frame_close |-> open_q[input_seq_frame_ctx] && !closed_q[input_seq_frame_ctx])
  else $error("frame close for a context that is not open");

  // FETCH SLOTS
  // A row start may coincide with the handoff of the last CTU of the previous row.
  a_fetch_not_busy :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      fetch_load |-> !seq_fetch_slot.busy || fetch_handoff)
  else $error("fetch token issued while fetch holds one");

  // OUTSTANDING ROWS
  a_slot_end_owed :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      sched_seq_slot_end |-> outstanding_q[sched_seq_slot_ctx] != 4'd0)
  else $error("slot end of a frame context with no outstanding row");

  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      outstanding_q[0] <= 4'd7 && outstanding_q[1] <= 4'd7)
  else $error("more rows outstanding than the queue and slots can hold");

  // FRAME DONE
  a_done_held_once :
  assert property (@(posedge clk) disable iff (!core_rst_n)
      done_held_q |-> seq_ctrl_ctx_release != 2'b11)
  else $error("frame done held while both entries are released again");

endmodule

bind bly_seq bly_seq_checker u_seq_checker (
    .clk                  (clk),
    .core_rst_n           (core_rst_n),
    .input_seq_row_ready  (input_seq_row_ready),
    .input_seq_row_ctx    (input_seq_row_ctx),
    .row_start            (row_start),
    .queued_q             (queued_q),
    .fetch_load           (fetch_load),
    .fetch_handoff        (fetch_handoff),
    .seq_fetch_slot       (seq_fetch_slot),
    .open_q               (open_q),
    .closed_q             (closed_q),
    .input_seq_frame_close(input_seq_frame_close),
    .input_seq_frame_ctx  (input_seq_frame_ctx),
    .sched_seq_slot_end   (sched_seq_slot_end),
    .sched_seq_slot_ctx   (sched_seq_slot_ctx),
    .outstanding_q        (outstanding_q),
    .seq_ctrl_ctx_release (seq_ctrl_ctx_release),
    .done_held_q          (done_held_q)
);
