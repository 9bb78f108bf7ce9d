module bly_seq_formal
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    parameter bit FETCH_SPACING = 1'b0  // prove the fetch start spacing as well
) (
    input logic clk,
    input logic rst_n_in,

    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input logic           [1:0] ctrl_seq_ctx_open,

    input logic                 input_seq_row_ready,
    input logic [CTU_ROW_W-1:0] input_seq_row,
    input logic                 input_seq_row_ctx,
    input logic                 input_seq_frame_close,
    input logic                 input_seq_frame_ctx,
    input logic [CTU_ROW_W-1:0] input_seq_frame_rows,
    input logic                 sched_seq_slot_end,
    input logic                 sched_seq_slot_ctx,
    input logic [     QP_W-1:0] rc_seq_qp
);

  localparam int AGE_W = 10;
  localparam logic [AGE_W-1:0] AGE_LIMIT = AGE_W'(SLOT_CYCLES);
  localparam logic [SLOT_COUNT_W-1:0] LAST_COUNT = SLOT_COUNT_W'(SLOT_CYCLES - 1);
  localparam int MIN_COLS = 4;  // 64 pixels
  localparam int MAX_COLS = 240;  // 3840 pixels

  // RESET
  logic core_rst_n;
  logic core_rst_warn;
  logic core_rst_gate;
  logic init_q = 1'b1;

  bly_reset_sync u_core_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(core_rst_n),
      .rst_warn (core_rst_warn),
      .rst_gate (core_rst_gate)
  );

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !core_rst_n);

  // SEQUENCER
  bly_slot_t            seq_fetch_slot;
  bly_slot_t            seq_search_slot;
  bly_slot_t            seq_decide_slot;
  bly_slot_t            seq_recon_slot;
  bly_slot_t            seq_code_slot;
  logic                 seq_sched_push;
  bly_slot_desc_t       seq_sched_slot;
  logic           [1:0] seq_ctrl_ctx_release;
  logic                 seq_ctrl_row_late;
  logic                 seq_ctrl_frame_done;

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

  // FRAME CONTEXTS
  // The row period holds only while an entry keeps its configuration with rows in flight, so
  // that proof fixes both entries for the whole run.
  bly_frame_ctx_t [1:0] frame_ctx_q;
  logic [1:0] reset_age_q;  // cycles since the core reset, saturating

  always_ff @(posedge clk) frame_ctx_q <= ctrl_all_frame_ctx;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) reset_age_q <= '0;
    else if (reset_age_q != '1) reset_age_q <= reset_age_q + 2'd1;
  end

  if (FETCH_SPACING) begin : g_row_period
    localparam int SPAN_W = 20;

    logic [1:0][PERIOD_W-1:0] period;
    logic [CTU_COL_W-1:0] fetch_cols;
    logic [SPAN_W-1:0] fetch_left;

    // A frame's first row is ready at least one line after its entry is written.
    always_comb begin
      assume (init_q || (ctrl_all_frame_ctx == frame_ctx_q));
      assume (!input_seq_row_ready || (reset_age_q == '1));
      assume (!input_seq_row_ready || (u_seq.queued_q < 3'd4));  // four-entry row queue
      for (int entry = 0; entry < 2; entry++) begin
        assume (ctrl_all_frame_ctx[entry].ctu_cols >= CTU_COL_W'(MIN_COLS));
        assume (ctrl_all_frame_ctx[entry].ctu_cols <= CTU_COL_W'(MAX_COLS));
      end
    end

    for (genvar entry = 0; entry < 2; entry++) begin : g_period
      assign period[entry] = PERIOD_W'(SLOT_CYCLES) * PERIOD_W'(
          (ctrl_all_frame_ctx[entry].ctu_cols > CTU_COL_W'(R_MIN)) ?
          ctrl_all_frame_ctx[entry].ctu_cols : CTU_COL_W'(R_MIN));
    end

    assign fetch_cols = ctrl_all_frame_ctx[seq_fetch_slot.token.ctx].ctu_cols;
    assign fetch_left = SPAN_W'(SLOT_CYCLES) * SPAN_W'(fetch_cols - 1'b1 - seq_fetch_slot.token.col)
        + SPAN_W'(LAST_COUNT - seq_fetch_slot.count);

    // LEMMAS ON SEQUENCER STATE
    // These name internal registers of the sequencer so that k-induction closes. They restate
    // the row start rule (Beauly-VENC microarchitecture, Sequencer) and add no behaviour.
    always_comb begin
      if (core_rst_n) begin
        for (int entry = 0; entry < 2; entry++) begin
          assert ((reset_age_q != '1) || (u_seq.figures_q[entry].period == period[entry]));
          assert ((reset_age_q < 2'd2) || (u_seq.period_s1[entry] == period[entry]));
        end
        assert ((u_seq.queued_q == '0) || (reset_age_q == '1));
        assert ((u_seq.queued_q <= 3'd4));
        assert (!seq_fetch_slot.busy || (seq_fetch_slot.token.col < fetch_cols));
        assert (!seq_fetch_slot.busy || (SPAN_W'(u_seq.period_left_q) >= fetch_left));
      end
    end
  end

  // STAGE HISTORY
  bly_slot_t [NUM_STAGES-1:0] slot;
  bly_slot_t [NUM_STAGES-1:0] slot_q;
  logic [NUM_STAGES-1:0][AGE_W-1:0] age_q;  // cycles since the last start, saturating
  logic [NUM_STAGES-1:0] started_q;
  logic core_rst_n_q;
  logic [QP_W-1:0] qp_q;
  logic push_q;
  bly_slot_desc_t push_slot_q;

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

  always_ff @(posedge clk) begin
    core_rst_n_q <= core_rst_n && !init_q;
    slot_q       <= slot;
    qp_q         <= rc_seq_qp;
    push_q       <= seq_sched_push;
    push_slot_q  <= seq_sched_slot;
  end

  // PROPERTIES
  bly_token_t handed_token;

  always_comb begin
    if (core_rst_n) begin
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        assert (!slot[stage].busy || (slot[stage].count <= LAST_COUNT));
        assert (!slot[stage].start || (slot[stage].busy && (slot[stage].count == '0)));
        assert (slot[stage].busy || (slot[stage].count == '0));
        assert (!started_q[stage] || slot[stage].start || !slot[stage].busy
            || (AGE_W'(slot[stage].count) == age_q[stage]));
        assert (!started_q[stage] || slot[stage].busy || (age_q[stage] >= AGE_LIMIT));
        if (stage != STAGE_FETCH || FETCH_SPACING) begin
          assert (!slot[stage].start || !started_q[stage] || (age_q[stage] >= AGE_LIMIT));
        end
      end
      // The row engine registers repeat the fetch token, a lemma for k-induction.
      assert (!seq_fetch_slot.busy || ((u_seq.col_q == seq_fetch_slot.token.col)
          && (u_seq.row_q == seq_fetch_slot.token.row)
          && (u_seq.row_ctx_q == seq_fetch_slot.token.ctx)));
      for (int stage = 1; stage < NUM_STAGES; stage++) begin
        assert (!(slot[stage-1].busy && slot[stage].busy)
            || (slot[stage-1].count <= slot[stage].count));
      end
    end
    if (core_rst_n && core_rst_n_q) begin
      for (int stage = 0; stage < NUM_STAGES; stage++) begin
        if (!slot[stage].start) begin
          assert (!slot_q[stage].busy || (slot[stage].busy == (slot_q[stage].count != LAST_COUNT)));
          assert (slot_q[stage].busy || !slot[stage].busy);
          assert (!slot[stage].busy || (slot[stage].count == slot_q[stage].count + 1'b1));
          assert (!slot[stage].busy || (slot[stage].token == slot_q[stage].token));
        end
      end
      for (int stage = 1; stage < NUM_STAGES; stage++) begin
        handed_token = slot_q[stage-1].token;
        if (stage == STAGE_DECIDE) handed_token.qp = qp_q;
        assert (slot[stage].start
            == (slot_q[stage-1].busy && (slot_q[stage-1].count == LAST_COUNT)));
        assert (!slot[stage].start || (slot[stage].token == handed_token));
      end
      assert (!seq_sched_push || (seq_fetch_slot.start && (seq_fetch_slot.token.col == '0)
          && (seq_fetch_slot.token.row == seq_sched_slot.row)
          && (seq_fetch_slot.token.ctx == seq_sched_slot.ctx)));
      assert (!seq_fetch_slot.start || seq_sched_push || (slot_q[STAGE_FETCH].busy
          && (slot_q[STAGE_FETCH].count == LAST_COUNT)
          && (seq_fetch_slot.token.col == slot_q[STAGE_FETCH].token.col + 1'b1)
          && (seq_fetch_slot.token.row == slot_q[STAGE_FETCH].token.row)
          && (seq_fetch_slot.token.ctx == slot_q[STAGE_FETCH].token.ctx)));
    end
  end

endmodule
