// Token sequencer: row start rule, stage slot counters and frame context release.
module bly_seq
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic core_rst_n,

    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input logic           [1:0] ctrl_seq_ctx_open,

    input logic                 input_seq_row_ready,
    input logic [CTU_ROW_W-1:0] input_seq_row,
    input logic                 input_seq_row_ctx,
    input logic                 input_seq_frame_close,
    input logic                 input_seq_frame_ctx,
    input logic [CTU_ROW_W-1:0] input_seq_frame_rows,

    input logic            sched_seq_slot_end,
    input logic            sched_seq_slot_ctx,
    input logic [QP_W-1:0] rc_seq_qp,

    output bly_slot_t seq_fetch_slot,
    output bly_slot_t seq_search_slot,
    output bly_slot_t seq_decide_slot,
    output bly_slot_t seq_recon_slot,
    output bly_slot_t seq_code_slot,

    output logic           seq_sched_push,
    output bly_slot_desc_t seq_sched_slot,

    output logic [1:0] seq_ctrl_ctx_release,
    output logic       seq_ctrl_row_late,
    output logic       seq_ctrl_frame_done
);

  // The row-ready pulse is sampled READY_LATENCY edges after the beat that completes the row,
  // and a start decision takes effect one edge later, so a queued row waits READY_WAIT cycles.
  localparam int READY_LATENCY = 2;
  localparam int READY_WAIT = D_READY - READY_LATENCY - 1;
  localparam int QUEUE_DEPTH = 4;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int WAIT_W = $clog2(READY_WAIT + 1);
  localparam int OUTSTANDING_W = 4;
  localparam int COLS_W = CTU_COL_W + 1;
  localparam int PRODUCT_W = BPP16_W + CTU_COL_W;
  localparam logic [SLOT_TIME_W-1:0] CODE_LEAD = SLOT_TIME_W'(FLUSH_CODE_CYCLES);

  // SLOT FIGURES PER ENTRY
  bly_slot_figures_t [1:0] figures_q;
  logic [1:0][PERIOD_W-1:0] period_s1;
  logic [1:0][PRODUCT_W-1:0] product_s1;

  for (genvar entry = 0; entry < 2; entry++) begin : g_figures
    logic [COLS_W-1:0] slots;

    assign slots = (ctrl_all_frame_ctx[entry].ctu_cols > CTU_COL_W'(R_MIN)) ?
        COLS_W'(ctrl_all_frame_ctx[entry].ctu_cols) : COLS_W'(R_MIN);

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        period_s1[entry]  <= '0;
        product_s1[entry] <= '0;
        figures_q[entry]  <= '0;
      end else begin
        period_s1[entry] <= PERIOD_W'(slot_cycles(slots));
        product_s1[entry] <= PRODUCT_W'(ctrl_all_frame_ctx[entry].bpp16)
            * PRODUCT_W'(ctrl_all_frame_ctx[entry].ctu_cols);
        figures_q[entry].period <= period_s1[entry];
        figures_q[entry].slot_beats <= slot_beat_count((PRODUCT_W + 1)'(product_s1[entry]));
        figures_q[entry].budget_bytes <= PAYLOAD_BYTES_W'(product_s1[entry]) << 1;
      end
    end
  end

  // ROW QUEUE
  typedef struct packed {
    logic                 ctx;
    logic [CTU_ROW_W-1:0] row;
    logic                 late;
    logic [WAIT_W-1:0]    wait_left;
  } queue_entry_t;

  queue_entry_t [QUEUE_DEPTH-1:0] queue_q;
  logic [QUEUE_PTR_W-1:0] head_q;
  logic [QUEUE_PTR_W-1:0] tail_q;
  logic [QUEUE_PTR_W:0] queued_q;
  queue_entry_t head;
  logic head_valid;
  logic row_start;

  assign head = queue_q[head_q];
  assign head_valid = (queued_q != '0);

  // ROW START RULE
  logic [PERIOD_W-1:0] period_left_q;
  logic [SLOT_TIME_W-1:0] slot_left_q;  // cycles to slot_end of the last row started
  logic [SLOT_TIME_W-1:0] slot_left_prev_q;  // the same for the row before it
  logic [SLOT_TIME_W-1:0] slot_left_next;
  logic [SLOT_TIME_W-1:0] slot_left_prev_next;
  logic [OFFSET_W-1:0] head_offset;
  bly_slot_figures_t head_figures;

  assign head_offset = ctrl_all_frame_ctx[head.ctx].slot_offset;
  assign head_figures = figures_q[head.ctx];
  assign slot_left_next = (slot_left_q != '0) ? slot_left_q - SLOT_TIME_W'(1) : '0;
  assign slot_left_prev_next = (slot_left_prev_q != '0) ? slot_left_prev_q - SLOT_TIME_W'(1) : '0;

  assign row_start = head_valid && (head.wait_left == '0) && (period_left_q == '0)
      && (slot_left_q <= SLOT_TIME_W'(head_offset)) && (slot_left_prev_q <= CODE_LEAD);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      period_left_q    <= '0;
      slot_left_q      <= '0;
      slot_left_prev_q <= '0;
    end else if (row_start) begin
      period_left_q <= head_figures.period - PERIOD_W'(1);
      slot_left_q      <= SLOT_TIME_W'(head_offset) + SLOT_TIME_W'(head_figures.slot_beats)
          - SLOT_TIME_W'(1);
      slot_left_prev_q <= slot_left_next;
    end else begin
      if (period_left_q != '0) period_left_q <= period_left_q - PERIOD_W'(1);
      slot_left_q      <= slot_left_next;
      slot_left_prev_q <= slot_left_prev_next;
    end
  end

  // QUEUE UPDATE
  // A row counts as late from the first cycle in which it has waited its D_READY and still
  // cannot start.
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      queue_q  <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      queued_q <= '0;
    end else begin
      for (int index = 0; index < QUEUE_DEPTH; index++) begin
        if (queue_q[index].wait_left != '0) begin
          queue_q[index].wait_left <= queue_q[index].wait_left - WAIT_W'(1);
        end else if (!(row_start && (QUEUE_PTR_W'(index) == head_q))) begin
          queue_q[index].late <= 1'b1;
        end
      end
      if (input_seq_row_ready) begin
        queue_q[tail_q] <= '{
            ctx: input_seq_row_ctx,
            row: input_seq_row,
            late: 1'b0,
            wait_left: WAIT_W'(READY_WAIT)
        };
        tail_q <= tail_q + QUEUE_PTR_W'(1);
      end
      if (row_start) head_q <= head_q + QUEUE_PTR_W'(1);
      queued_q <= queued_q + (QUEUE_PTR_W + 1)'(input_seq_row_ready)
          - (QUEUE_PTR_W + 1)'(row_start);
    end
  end

  // ROW ENGINE
  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t                 head_frame;
  bly_frame_ctx_t                 row_frame;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           row_ctx_q;
  logic           [CTU_ROW_W-1:0] row_q;
  logic           [CTU_COL_W-1:0] col_q;
  logic           [          1:0] ctu_buf_q;
  logic                           fetch_load;
  logic                           fetch_handoff;
  logic                           more_cols;
  bly_token_t                     start_token;
  bly_token_t                     next_token;
  bly_token_t                     fetch_token;
  logic           [CTU_COL_W-1:0] next_col;

  // Both tokens are built from their own frame context and row_start only picks one, which keeps
  // it off the context selection.
  assign head_frame = ctrl_all_frame_ctx[head.ctx];
  assign row_frame  = ctrl_all_frame_ctx[row_ctx_q];
  assign next_col   = col_q + CTU_COL_W'(1);
  assign more_cols  = seq_fetch_slot.busy && (col_q != row_frame.ctu_cols - CTU_COL_W'(1));
  assign fetch_load = row_start || (fetch_handoff && more_cols);

  always_comb begin
    start_token = '0;
    start_token.ctx = head.ctx;
    start_token.row = head.row;
    start_token.col = '0;
    start_token.qp = head_frame.base_qp;
    start_token.ctu_buf = ctu_buf_q;
    start_token.first_col = 1'b1;
    start_token.last_col = (head_frame.ctu_cols == CTU_COL_W'(1));
    start_token.first_row = (head.row == '0);
    start_token.last_row = (head.row == head_frame.ctu_rows - CTU_ROW_W'(1));
    start_token.above_available = (head.row != '0) && head_frame.inter_row_en;
    start_token.left_available = 1'b0;

    next_token = '0;
    next_token.ctx = row_ctx_q;
    next_token.row = row_q;
    next_token.col = next_col;
    next_token.qp = row_frame.base_qp;
    next_token.ctu_buf = ctu_buf_q;
    next_token.first_col = (next_col == '0);
    next_token.last_col = (next_col == row_frame.ctu_cols - CTU_COL_W'(1));
    next_token.first_row = (row_q == '0);
    next_token.last_row = (row_q == row_frame.ctu_rows - CTU_ROW_W'(1));
    next_token.above_available = (row_q != '0) && row_frame.inter_row_en;
    next_token.left_available = (next_col != '0);

    fetch_token = row_start ? start_token : next_token;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      row_ctx_q <= 1'b0;
      row_q     <= '0;
      col_q     <= '0;
      ctu_buf_q <= '0;
    end else if (fetch_load) begin
      row_ctx_q <= fetch_token.ctx;
      row_q     <= fetch_token.row;
      col_q     <= fetch_token.col;
      ctu_buf_q <= ctu_buf_q + 2'd1;
    end
  end

  // STAGE SLOTS
  logic       search_handoff;
  logic       decide_handoff;
  logic       recon_handoff;
  logic       code_handoff;
  bly_token_t decide_token;

  always_comb begin
    decide_token    = seq_search_slot.token;
    decide_token.qp = rc_seq_qp;
  end

  bly_seq_slot u_fetch (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .load      (fetch_load),
      .load_token(fetch_token),
      .slot      (seq_fetch_slot),
      .handoff   (fetch_handoff)
  );

  bly_seq_slot u_search (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .load      (fetch_handoff),
      .load_token(seq_fetch_slot.token),
      .slot      (seq_search_slot),
      .handoff   (search_handoff)
  );

  bly_seq_slot u_decide (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .load      (search_handoff),
      .load_token(decide_token),
      .slot      (seq_decide_slot),
      .handoff   (decide_handoff)
  );

  bly_seq_slot u_recon (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .load      (decide_handoff),
      .load_token(seq_decide_slot.token),
      .slot      (seq_recon_slot),
      .handoff   (recon_handoff)
  );

  bly_seq_slot u_code (
      .clk       (clk),
      .rst_n     (core_rst_n),
      .load      (recon_handoff),
      .load_token(seq_recon_slot.token),
      .slot      (seq_code_slot),
      .handoff   (code_handoff)
  );

  // SLOT DESCRIPTOR
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      seq_sched_push    <= 1'b0;
      seq_sched_slot    <= '0;
      seq_ctrl_row_late <= 1'b0;
    end else begin
      seq_sched_push    <= row_start;
      seq_ctrl_row_late <= row_start && head.late;
      if (row_start) begin
        seq_sched_slot <= '{
            ctx: head.ctx,
            row: head.row,
            late: head.late,
            offset: head_offset,
            slot_beats: head_figures.slot_beats,
            budget_bytes: head_figures.budget_bytes
        };
      end
    end
  end

  // FRAME CONTEXT RELEASE
  logic [1:0]                    open_q;
  logic [1:0]                    closed_q;
  logic [1:0][OUTSTANDING_W-1:0] outstanding_q;

  for (genvar entry = 0; entry < 2; entry++) begin : g_release
    logic row_in;
    logic slot_out;

    assign row_in = input_seq_row_ready && (input_seq_row_ctx == 1'(entry));
    assign slot_out = sched_seq_slot_end && (sched_seq_slot_ctx == 1'(entry));
    assign seq_ctrl_ctx_release[entry] = open_q[entry] && closed_q[entry]
        && (outstanding_q[entry] == '0);

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        open_q[entry]        <= 1'b0;
        closed_q[entry]      <= 1'b0;
        outstanding_q[entry] <= '0;
      end else if (ctrl_seq_ctx_open[entry]) begin
        open_q[entry]        <= 1'b1;
        closed_q[entry]      <= 1'b0;
        outstanding_q[entry] <= '0;
      end else begin
        if (seq_ctrl_ctx_release[entry]) open_q[entry] <= 1'b0;
        if (input_seq_frame_close && (input_seq_frame_ctx == 1'(entry))) closed_q[entry] <= 1'b1;
        outstanding_q[entry] <= outstanding_q[entry] + OUTSTANDING_W'(row_in)
            - OUTSTANDING_W'(slot_out);
      end
    end
  end

  // FRAME DONE
  // Both entries can be released at one edge, while the counter takes one pulse per edge, so the
  // second release is held and counted one edge later.
  logic done_held_q;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      done_held_q <= 1'b0;
    end else begin
      done_held_q <= (&seq_ctrl_ctx_release) | (done_held_q & (|seq_ctrl_ctx_release));
    end
  end

  assign seq_ctrl_frame_done = (|seq_ctrl_ctx_release) | done_held_q;

  // The frame's row count and the last code handoff are for the checker.
  logic unused;
  assign unused = ^{input_seq_frame_rows, code_handoff};

endmodule
