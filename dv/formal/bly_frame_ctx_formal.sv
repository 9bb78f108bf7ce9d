module bly_frame_ctx_formal
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
  import bly_formal_pkg::*;
(
    input logic clk,
    input logic rst_n_in,

    input logic                               sof_beat,
    input logic                               ctrl_core_enable,
    input bly_cfg_bank_t                      reg_ctx_bank,
    input logic                               reg_ctx_bank_valid,
    input logic          [FRAME_NUMBER_W-1:0] reg_ctx_frame_number,
    input logic          [        TIME_W-1:0] time_ns,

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

  localparam int ROWS_W = 4;
  localparam logic [ROWS_W-1:0] ROWS_LIMIT = 4'd7;  // rows a frame can have in flight

  // RESET
  logic core_rst_n;
  logic core_rst_warn;
  logic core_rst_gate;
  logic core_rst_warn_next;
  logic init_q = 1'b1;

  bly_reset_sync u_core_sync (
      .clk          (clk),
      .rst_n_in     (rst_n_in),
      .rst_n_out    (core_rst_n),
      .rst_warn     (core_rst_warn),
      .rst_gate     (core_rst_gate),
      .rst_warn_next(core_rst_warn_next),
      .rst_gate_next()
  );

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb assume (!init_q || !core_rst_n);

  // UNITS
  logic                 sof_numbered;
  logic                 sof_open;
  logic                 sof_ctx;
  logic                 sof_grant;
  logic                 sof_config_error;
  logic                 sof_no_free;
  logic           [1:0] ctx_reg_used;
  logic           [1:0] ctrl_input_ctx_used;
  logic           [1:0] seq_ctrl_ctx_release;
  logic           [1:0] ctrl_seq_ctx_open;
  bly_frame_ctx_t [1:0] ctrl_all_frame_ctx;
  logic                 core_ctrl_busy;
  bly_slot_t            seq_fetch_slot;
  bly_slot_t            seq_search_slot;
  bly_slot_t            seq_decide_slot;
  bly_slot_t            seq_recon_slot;
  bly_slot_t            seq_code_slot;
  logic                 seq_sched_push;
  bly_slot_desc_t       seq_sched_slot;
  logic                 seq_ctrl_row_late;
  logic                 seq_ctrl_frame_done;

  // The input's start of frame is accepted only while tready is high, which is never in the
  // warning cycle.
  always_comb assume (!sof_beat || (core_rst_n && !core_rst_warn));

  bly_input_sof u_sof (
      .clk                    (clk),
      .rst_n                  (core_rst_n),
      .rst_warn_next          (core_rst_warn_next),
      .ctrl_core_enable       (ctrl_core_enable),
      .luma_port_first_accept (sof_beat),
      .ctrl_input_ctx_used    (ctrl_input_ctx_used),
      .reg_input_bank_valid   (reg_ctx_bank_valid),
      .input_ctrl_sof_numbered(sof_numbered),
      .input_ctrl_sof_open    (sof_open),
      .input_ctrl_sof_ctx     (sof_ctx),
      .sof_grant_s1           (sof_grant),
      .sof_config_error_s1    (sof_config_error),
      .sof_no_free_s1         (sof_no_free)
  );

  bly_frame_ctx u_frame_ctx (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .reg_ctx_bank        (reg_ctx_bank),
      .reg_ctx_bank_valid  (reg_ctx_bank_valid),
      .reg_ctx_frame_number(reg_ctx_frame_number),
      .ctx_reg_used        (ctx_reg_used),
      .input_ctrl_sof_open (sof_open),
      .input_ctrl_sof_ctx  (sof_ctx),
      .time_ns             (time_ns),
      .ctrl_input_ctx_used (ctrl_input_ctx_used),
      .seq_ctrl_ctx_release(seq_ctrl_ctx_release),
      .ctrl_seq_ctx_open   (ctrl_seq_ctx_open),
      .ctrl_all_frame_ctx  (ctrl_all_frame_ctx),
      .core_ctrl_busy      (core_ctrl_busy)
  );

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

  // REFERENCE OF THE START OF FRAME
  // As the Interface specification states under Frame contexts: a start of frame is numbered when
  // ENABLE is set in its beat's cycle and the next cycle is no warning; it finds a free entry by
  // the entries in use in its beat's cycle, counting one granted in that cycle; and it opens the
  // entry in the next cycle when the bank then on offer is in range. An entry is in use from then
  // until its frame is closed and every row made ready has reached its slot end.
  logic [1:0] model_used_q;
  logic [1:0] model_closed_q;
  logic [1:0][ROWS_W-1:0] model_rows_q;
  logic model_numbered_q;
  logic model_free_q;
  logic model_index_q;
  logic [1:0] model_taken;
  logic expect_grant;
  logic [1:0] expect_open;
  logic [1:0] expect_open_q;
  logic [1:0] expect_release;

  assign expect_grant = model_numbered_q && model_free_q && reg_ctx_bank_valid;
  assign expect_open = expect_grant ? (model_index_q ? 2'b10 : 2'b01) : 2'b00;
  assign model_taken = model_used_q | expect_open;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      model_numbered_q <= 1'b0;
      model_free_q     <= 1'b0;
      model_index_q    <= 1'b0;
      expect_open_q    <= 2'b00;
    end else begin
      model_numbered_q <= sof_beat && ctrl_core_enable && !core_rst_warn_next;
      model_free_q     <= (model_taken != 2'b11);
      model_index_q    <= model_taken[0];
      expect_open_q    <= expect_open;
    end
  end

  for (genvar entry = 0; entry < 2; entry++) begin : g_model
    logic row_in;
    logic slot_out;

    assign row_in = input_seq_row_ready && (input_seq_row_ctx == 1'(entry));
    assign slot_out = sched_seq_slot_end && (sched_seq_slot_ctx == 1'(entry));
    assign expect_release[entry] = model_used_q[entry] && model_closed_q[entry]
        && (model_rows_q[entry] == '0);

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        model_used_q[entry]   <= 1'b0;
        model_closed_q[entry] <= 1'b0;
        model_rows_q[entry]   <= '0;
      end else if (expect_open[entry]) begin
        model_used_q[entry]   <= 1'b1;
        model_closed_q[entry] <= 1'b0;
        model_rows_q[entry]   <= '0;
      end else begin
        if (expect_release[entry]) model_used_q[entry] <= 1'b0;
        if (input_seq_frame_close && (input_seq_frame_ctx == 1'(entry))) begin
          model_closed_q[entry] <= 1'b1;
        end
        model_rows_q[entry] <= model_rows_q[entry] + ROWS_W'(row_in) - ROWS_W'(slot_out);
      end
    end
  end

  // INPUT RULES
  // Rows and closures come only for an open frame that the sequencer has seen opened, which the
  // input guarantees by holding the close of a frame that its own first beat overruns. A slot ends
  // only for a row made ready.
  always_comb begin
    assume (!input_seq_row_ready || (model_used_q[input_seq_row_ctx]
        && !model_closed_q[input_seq_row_ctx] && !ctrl_seq_ctx_open[input_seq_row_ctx]
        && (model_rows_q[input_seq_row_ctx] < ROWS_LIMIT)));
    assume (!input_seq_frame_close || (model_used_q[input_seq_frame_ctx]
        && !model_closed_q[input_seq_frame_ctx] && !ctrl_seq_ctx_open[input_seq_frame_ctx]));
    assume (!sched_seq_slot_end || (model_rows_q[sched_seq_slot_ctx] != '0));
  end

  // CONTENTS LATCHED AT AN OPENING
  bly_frame_ctx_t latched;
  logic [TIME_W-1:0] time_q;

  always_ff @(posedge clk) time_q <= time_ns;

  assign latched = expected_entry(reg_ctx_bank, reg_ctx_frame_number, time_q);

  // FRAME DONE COUNT
  // Every release is counted once, at its own edge or, for the second of two, one edge later.
  logic [1:0] done_owed_q;
  logic [1:0] done_owed;

  assign done_owed = done_owed_q + 2'(seq_ctrl_ctx_release[0]) + 2'(seq_ctrl_ctx_release[1]);

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) done_owed_q <= '0;
    else done_owed_q <= done_owed - 2'(seq_ctrl_frame_done);
  end

  // HISTORY
  logic                 core_rst_n_q;
  logic           [1:0] used_q;
  logic           [1:0] release_q;
  logic           [1:0] open_q;
  bly_frame_ctx_t [1:0] entry_q;
  bly_frame_ctx_t       latched_q;

  always_ff @(posedge clk) begin
    core_rst_n_q <= core_rst_n && !init_q;
    used_q       <= ctx_reg_used;
    release_q    <= seq_ctrl_ctx_release;
    open_q       <= expect_open;
    entry_q      <= ctrl_all_frame_ctx;
    latched_q    <= latched;
  end

  // PROPERTIES
  always_comb begin
    if (core_rst_n) begin
      assert (ctx_reg_used == model_used_q);
      assert (ctrl_input_ctx_used == model_used_q);
      assert (seq_ctrl_ctx_release == expect_release);
      assert (sof_numbered == model_numbered_q);
      assert (sof_grant == expect_grant);
      assert (!sof_open || (sof_ctx == model_index_q));
      assert (!sof_open || !ctx_reg_used[sof_ctx]);
      assert (ctrl_seq_ctx_open == expect_open_q);
      assert ((expect_open & ctx_reg_used) == 2'b00);
      assert (ctrl_seq_ctx_open != 2'b11);
      assert (!sof_numbered || (2'(sof_grant) + 2'(sof_config_error) + 2'(sof_no_free) == 2'd1));
      assert (sof_numbered || !(sof_grant || sof_config_error || sof_no_free));
      assert (core_ctrl_busy == (ctx_reg_used != 2'b00));
      assert (seq_ctrl_frame_done == (done_owed != 2'd0));
      assert (done_owed_q <= 2'd1);
    end
    if (core_rst_n && core_rst_n_q) begin
      for (int entry = 0; entry < 2; entry++) begin
        assert (!(used_q[entry] && !ctx_reg_used[entry]) || release_q[entry]);
        assert (!used_q[entry] || (ctrl_all_frame_ctx[entry] == entry_q[entry]));
        assert (!open_q[entry] || (ctrl_all_frame_ctx[entry] == latched_q));
      end
    end
  end

endmodule
