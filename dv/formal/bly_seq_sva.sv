module bly_seq_sva
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic                      clk,
    input logic                      core_rst_n,
    input logic           [     1:0] ctrl_seq_ctx_open,
    input logic                      input_seq_row_ready,
    input logic                      input_seq_row_ctx,
    input logic                      input_seq_frame_close,
    input logic                      input_seq_frame_ctx,
    input logic                      sched_seq_slot_end,
    input logic                      sched_seq_slot_ctx,
    input logic           [QP_W-1:0] rc_seq_qp,
    input bly_slot_t                 seq_fetch_slot,
    input bly_slot_t                 seq_search_slot,
    input bly_slot_t                 seq_decide_slot,
    input bly_slot_t                 seq_recon_slot,
    input bly_slot_t                 seq_code_slot,
    input logic                      seq_sched_push,
    input bly_slot_desc_t            seq_sched_slot,
    input logic           [     1:0] seq_ctrl_ctx_release,
    input logic                      seq_ctrl_frame_done
);

  // The checks start with the first core reset, because the state before it is random.
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) reset_seen_q <= 1'b1;
  end

  assign checking = core_rst_n && reset_seen_q;

  localparam int ROWS_W = 4;
  localparam int AGE_W = 10;
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(SLOT_CYCLES);
  localparam logic [SLOT_COUNT_W-1:0] LAST_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 1);

  // REFERENCE OF ENTRY RELEASE
  logic [1:0] model_open_q;
  logic [1:0] model_closed_q;
  logic [1:0][ROWS_W-1:0] model_rows_q;
  logic [1:0] expect_release;

  for (genvar entry = 0; entry < 2; entry++) begin : g_model
    logic row_in;
    logic slot_out;

    assign row_in = input_seq_row_ready && (input_seq_row_ctx == 1'(entry));
    assign slot_out = sched_seq_slot_end && (sched_seq_slot_ctx == 1'(entry));
    assign expect_release[entry] = model_open_q[entry] && model_closed_q[entry]
        && (model_rows_q[entry] == '0);

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        model_open_q[entry]   <= 1'b0;
        model_closed_q[entry] <= 1'b0;
        model_rows_q[entry]   <= '0;
      end else if (ctrl_seq_ctx_open[entry]) begin
        model_open_q[entry]   <= 1'b1;
        model_closed_q[entry] <= 1'b0;
        model_rows_q[entry]   <= '0;
      end else begin
        if (expect_release[entry]) model_open_q[entry] <= 1'b0;
        if (input_seq_frame_close && (input_seq_frame_ctx == 1'(entry))) begin
          model_closed_q[entry] <= 1'b1;
        end
        model_rows_q[entry] <= model_rows_q[entry] + ROWS_W'(row_in) - ROWS_W'(slot_out);
      end
    end
  end

  a_release :
  assert property (@(posedge clk) disable iff (!checking) seq_ctrl_ctx_release == expect_release)
  else $error("entry released before its frame closed and its slots ended, or not released");

  // Every release is counted once, at its own edge or, for the second of two, one edge later.
  logic [1:0] done_owed_q;
  logic [1:0] done_owed;

  assign done_owed = done_owed_q + 2'(seq_ctrl_ctx_release[0]) + 2'(seq_ctrl_ctx_release[1]);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) done_owed_q <= '0;
    else done_owed_q <= done_owed - 2'(seq_ctrl_frame_done);
  end

  a_frame_done :
  assert property (@(posedge clk) disable iff (!checking)
      seq_ctrl_frame_done == (done_owed != 2'd0))
  else $error("frame done differs from the releases");

  a_frame_done_owed :
  assert property (@(posedge clk) disable iff (!checking) done_owed_q <= 2'd1)
  else $error("more than one release waits for its frame done");

  // STAGE SLOTS
  bly_slot_t [NUM_STAGES-1:0] slot;
  logic [NUM_STAGES-1:0][AGE_W-1:0] age_q;
  logic [NUM_STAGES-1:0] started_q;

  assign slot[STAGE_FETCH]  = seq_fetch_slot;
  assign slot[STAGE_SEARCH] = seq_search_slot;
  assign slot[STAGE_DECIDE] = seq_decide_slot;
  assign slot[STAGE_RECON]  = seq_recon_slot;
  assign slot[STAGE_CODE]   = seq_code_slot;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      age_q     <= '0;
      started_q <= '0;
    end else begin
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        if (slot[stage].start) begin
          age_q[stage]     <= AGE_W'(1);
          started_q[stage] <= 1'b1;
        end else if (age_q[stage] != '1) begin
          age_q[stage] <= age_q[stage] + AGE_W'(1);
        end
      end
    end
  end

  for (genvar stage = 0; stage < NUM_STAGES; stage++) begin : g_stage
    a_count_range :
    assert property (@(posedge clk) disable iff (!checking)
        slot[stage].busy |-> slot[stage].count <= LAST_COUNT)
    else $error("slot count past 447");

    a_start_at_zero :
    assert property (@(posedge clk) disable iff (!checking)
        slot[stage].start |-> slot[stage].busy && (slot[stage].count == '0))
    else $error("start pulse not at count 0");

    a_idle_zero :
    assert property (@(posedge clk) disable iff (!checking)
        !slot[stage].busy |-> slot[stage].count == '0)
    else $error("count runs outside a slot");

    a_count_step :
    assert property (@(posedge clk) disable iff (!checking)
        slot[stage].busy && (slot[stage].count != LAST_COUNT) |=> slot[stage].start
        || (slot[stage].busy && (slot[stage].count == $past(
        slot[stage].count
    ) + 1'b1) && (slot[stage].token == $past(
        slot[stage].token
    ))))
    else $error("slot count skipped, busy dropped early or token changed in the slot");

    a_slot_end :
    assert property (@(posedge clk) disable iff (!checking)
        slot[stage].busy && (slot[stage].count == LAST_COUNT) |=> slot[stage].start
        || !slot[stage].busy)
    else $error("slot longer than 448 cycles");

    a_busy_with_start :
    assert property (@(posedge clk) disable iff (!checking)
        !slot[stage].busy |=> slot[stage].start || !slot[stage].busy)
    else $error("busy rose without a start pulse");

    a_start_spacing :
    assert property (@(posedge clk) disable iff (!checking)
        slot[stage].start && started_q[stage] |-> age_q[stage] >= AGE_LIMIT)
    else $error("start pulses less than 448 cycles apart");
  end

  // TOKEN HANDOFF
  // Decide takes the QP of rate control in place of the token's QP.
  bly_token_t [NUM_STAGES-1:0] handed_token;

  always_comb begin
    for (int stage = 1; stage < NUM_STAGES; stage++) begin
      handed_token[stage] = slot[stage-1].token;
      if (stage == STAGE_DECIDE) handed_token[stage].qp = rc_seq_qp;
    end
    handed_token[0] = '0;
  end

  for (genvar stage = 1; stage < NUM_STAGES; stage++) begin : g_handoff
    a_handoff :
    assert property (@(posedge clk) disable iff (!checking)
        slot[stage-1].busy && (slot[stage-1].count == LAST_COUNT) |=> slot[stage].start
        && (slot[stage].token == $past(
        handed_token[stage]
    )))
    else $error("token not handed on at count 447");

    a_start_from_handoff :
    assert property (@(posedge clk) disable iff (!checking) slot[stage].start |-> $past(
        slot[stage-1].busy && (slot[stage-1].count == LAST_COUNT)
    ))
    else $error("stage started without a handoff");
  end

  // FETCH TOKENS
  a_row_start_token :
  assert property (@(posedge clk) disable iff (!checking)
      seq_sched_push |-> seq_fetch_slot.start && (seq_fetch_slot.token.col == '0)
      && (seq_fetch_slot.token.row == seq_sched_slot.row)
      && (seq_fetch_slot.token.ctx == seq_sched_slot.ctx))
  else $error("row start without a fetch token for column 0 of the row");

  a_next_column :
  assert property (@(posedge clk) disable iff (!checking)
      seq_fetch_slot.start && !seq_sched_push |-> $past(
      seq_fetch_slot.busy && (seq_fetch_slot.count == LAST_COUNT)
  ) && (seq_fetch_slot.token.col == $past(
      seq_fetch_slot.token.col
  ) + 1'b1) && (seq_fetch_slot.token.row == $past(
      seq_fetch_slot.token.row
  )) && (seq_fetch_slot.token.ctx == $past(
      seq_fetch_slot.token.ctx
  )))
  else $error("fetch token is not the next column of the row");

endmodule

bind bly_seq bly_seq_sva u_seq_sva (
    .clk                  (clk),
    .core_rst_n           (core_rst_n),
    .ctrl_seq_ctx_open    (ctrl_seq_ctx_open),
    .input_seq_row_ready  (input_seq_row_ready),
    .input_seq_row_ctx    (input_seq_row_ctx),
    .input_seq_frame_close(input_seq_frame_close),
    .input_seq_frame_ctx  (input_seq_frame_ctx),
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
    .seq_ctrl_frame_done  (seq_ctrl_frame_done)
);
