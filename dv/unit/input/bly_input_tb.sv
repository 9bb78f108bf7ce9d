// Unit testbench of the input unit against the Python reference.
module bly_input_tb;
  import bly_pkg::*;
  import bly_ctrl_pkg::*;

  parameter int MAX_WIDTH = 3840;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int CTU_VALUES = 416;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  logic   rst_warn = 1'b0;
  logic   rst_warn_next = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("BLY_UNIT FAIL watchdog at cycle %0d", cycle);
      $fatal(1);
    end
  end

  // DUT
  logic                  s_luma_tvalid = 1'b0;
  logic                  s_luma_tready;
  logic           [31:0] s_luma_tdata = '0;
  logic                  s_luma_tlast = 1'b0;
  logic           [ 0:0] s_luma_tuser = '0;
  logic                  s_chroma_tvalid = 1'b0;
  logic                  s_chroma_tready;
  logic           [31:0] s_chroma_tdata = '0;
  logic                  s_chroma_tlast = 1'b0;
  logic           [ 0:0] s_chroma_tuser = '0;
  bly_frame_ctx_t [ 1:0] ctrl_all_frame_ctx;
  logic           [ 1:0] ctrl_input_ctx_used;
  bly_cfg_bank_t         reg_bank = CFG_RESET;
  logic                  grant_next = 1'b0;
  // The bank of the next frame is offered from the edge of its start-of-frame beat on, so the
  // beat's own cycle still offers the bank of the frame before.
  bly_cfg_bank_t         bank_next = CFG_RESET;
  logic                  bank_next_valid = 1'b0;
  logic                  input_ctrl_sof_numbered;
  logic                  input_ctrl_sof_open;
  logic                  input_ctrl_sof_ctx;
  bly_events_t           input_ctrl_events;
  logic                  input_seq_row_ready;
  logic           [ 7:0] input_seq_row;
  logic                  input_seq_row_ctx;
  logic                  input_seq_frame_close;
  logic                  input_seq_frame_ctx;
  logic           [ 7:0] input_seq_frame_rows;
  bly_slot_t             seq_fetch_slot = '0;
  bly_slot_t             seq_search_slot = '0;
  bly_slot_t             seq_idle_slot = '0;
  logic                  fetch_stage_row_valid;
  bly_ctu_row_t          fetch_stage_row;

  bly_input #(
      .MAX_WIDTH(MAX_WIDTH)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rst_warn             (rst_warn),
      .rst_warn_next        (rst_warn_next),
      .s_luma_tvalid        (s_luma_tvalid),
      .s_luma_tready        (s_luma_tready),
      .s_luma_tdata         (s_luma_tdata),
      .s_luma_tlast         (s_luma_tlast),
      .s_luma_tuser         (s_luma_tuser),
      .s_chroma_tvalid      (s_chroma_tvalid),
      .s_chroma_tready      (s_chroma_tready),
      .s_chroma_tdata       (s_chroma_tdata),
      .s_chroma_tlast       (s_chroma_tlast),
      .s_chroma_tuser       (s_chroma_tuser),
      .ctrl_core_enable     (1'b1),
      .ctrl_all_frame_ctx   (ctrl_all_frame_ctx),
      .ctrl_input_ctx_used  (ctrl_input_ctx_used),
      .reg_input_bank       (reg_bank),
      .reg_input_bank_valid (grant_next),
      .input_ctrl_sof_numbered(input_ctrl_sof_numbered),
      .input_ctrl_sof_open  (input_ctrl_sof_open),
      .input_ctrl_sof_ctx   (input_ctrl_sof_ctx),
      .input_ctrl_events    (input_ctrl_events),
      .input_seq_row_ready  (input_seq_row_ready),
      .input_seq_row        (input_seq_row),
      .input_seq_row_ctx    (input_seq_row_ctx),
      .input_seq_frame_close(input_seq_frame_close),
      .input_seq_frame_ctx  (input_seq_frame_ctx),
      .input_seq_frame_rows (input_seq_frame_rows),
      .seq_fetch_slot       (seq_fetch_slot),
      .seq_search_slot      (seq_search_slot),
      .seq_decide_slot      (seq_idle_slot),
      .seq_recon_slot       (seq_idle_slot),
      .fetch_stage_row_valid(fetch_stage_row_valid),
      .fetch_stage_row      (fetch_stage_row)
  );

  // ROW STREAM
  // Every entry is rebuilt from the rows that fetch sends to the stage copies.
  bly_ctu_samples_t stream_entry[CTU_BUF_ENTRIES];

  always @(posedge clk) begin
    if (fetch_stage_row_valid) begin
      int entry;
      int row;
      entry = int'(fetch_stage_row.entry);
      row   = int'(fetch_stage_row.row);
      if (row < PLANE_CHROMA_ROW) begin
        stream_entry[entry].luma[row*CTU_SIZE+:CTU_SIZE] = fetch_stage_row.samples;
        stream_entry[entry].left_luma[row] = fetch_stage_row.left[0];
      end else begin
        row = row - PLANE_CHROMA_ROW;
        stream_entry[entry].cb[row*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] =
            fetch_stage_row.samples[CTU_CHROMA_SIZE-1:0];
        stream_entry[entry].cr[row*CTU_CHROMA_SIZE+:CTU_CHROMA_SIZE] =
            fetch_stage_row.samples[CTU_SIZE-1:CTU_CHROMA_SIZE];
        stream_entry[entry].left_cb[row] = fetch_stage_row.left[0];
        stream_entry[entry].left_cr[row] = fetch_stage_row.left[1];
      end
    end
  end

  // FRAME CONTEXTS
  // The real frame contexts take the registered request. The bank on offer is the frame's own,
  // and its range check is the frame's grant. An entry is released once its frame is closed, its
  // rows are fetched and the other entry has been opened since, so granted frames alternate
  // between the entries as the reference expects.
  logic [1:0] ctx_open;
  logic [1:0] ctx_release = '0;
  logic [1:0] ctx_closed = '0;
  logic [FRAME_NUMBER_W-1:0] frame_number = '0;

  bly_frame_ctx u_frame_ctx (
      .clk                 (clk),
      .core_rst_n          (rst_n),
      .reg_ctx_bank        (reg_bank),
      .reg_ctx_bank_valid  (grant_next),
      .reg_ctx_frame_number(frame_number),
      .ctx_reg_used        (),
      .input_ctrl_sof_open (input_ctrl_sof_open),
      .input_ctrl_sof_ctx  (input_ctrl_sof_ctx),
      .time_ns             (64'(cycle)),
      .ctrl_input_ctx_used (ctrl_input_ctx_used),
      .seq_ctrl_ctx_release(ctx_release),
      .ctrl_seq_ctx_open   (ctx_open),
      .ctrl_all_frame_ctx  (ctrl_all_frame_ctx),
      .core_ctrl_busy      ()
  );

  int   rows_pending [2] = '{0, 0};
  logic last_open = 1'b1;

  always @(posedge clk) begin
    if (input_ctrl_sof_numbered) frame_number <= frame_number + 1'b1;
    if ($test$plusargs("debug") && (ctx_open != 0 || ctx_release != 0 || input_ctrl_sof_numbered))
      $display("DBG ctx sof %0d open %b release %b used %b at %0d", input_ctrl_sof_numbered,
               ctx_open, ctx_release, ctrl_input_ctx_used, cycle);
    if (!rst_n) begin
      ctx_closed  <= '0;
      ctx_release <= '0;
      last_open   <= 1'b1;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        if (ctx_open[entry]) begin
          ctx_closed[entry] <= 1'b0;
          last_open <= 1'(entry);
        end else if (input_seq_frame_close && input_seq_frame_ctx == 1'(entry)) begin
          ctx_closed[entry] <= 1'b1;
        end
        ctx_release[entry] <= ctx_closed[entry] && rows_pending[entry] == 0 &&
            ctrl_input_ctx_used[entry] && ctrl_input_ctx_used[1-entry] && !ctx_open[entry] &&
            last_open == 1'(1 - entry) && !ctx_release[entry];
      end
    end
  end

  // EXPECTED RESULTS
  string expected_ready   [$];
  string expected_close   [$];
  string expected_ctu     [$];
  int    expected_events  [6];
  int    errors = 0;
  int    ctus_checked = 0;

  task automatic load_expected(input string path);
    int    handle;
    string kind;
    string text;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("BLY_UNIT FAIL cannot open %s", path);
      $fatal(1);
    end
    while (!$feof(
        handle
    )) begin
      if ($fgets(text, handle) == 0) break;
      void'($sscanf(text, "%s", kind));
      if (kind == "ready") expected_ready.push_back(text);
      else if (kind == "close") expected_close.push_back(text);
      else if (kind == "ctu") expected_ctu.push_back(text);
      else if (kind == "events") begin
        void'($sscanf(
            text,
            "events %d %d %d %d %d %d",
            expected_events[0],
            expected_events[1],
            expected_events[2],
            expected_events[3],
            expected_events[4],
            expected_events[5]
        ));
      end
    end
    $fclose(handle);
  endtask

  // MONITORS
  int event_count[6] = '{default: 0};
  typedef struct {
    int row;
    int ctx;
    longint at;
  } ready_t;
  ready_t ready_queue[$];

  int config_errors = 0;
  int expected_config_errors = 0;
  int frame_drops = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      config_errors += int'(input_ctrl_events.config_error);
      frame_drops += int'(input_ctrl_events.no_free_context);
      event_count[0] += int'(input_ctrl_events.line_short);
      event_count[1] += int'(input_ctrl_events.line_long);
      event_count[2] += int'(input_ctrl_events.beat_without_sof);
      if (input_ctrl_events.beat_without_sof && $test$plusargs("debug"))
        $display("DBG bws %0d", cycle);
      event_count[3] += int'(input_ctrl_events.frame_short);
      event_count[4] += int'(input_ctrl_events.frame_long_line);
      event_count[5] += int'(input_ctrl_events.overrun);
    end
    if (rst_n && input_seq_row_ready) begin
      string text;
      text = $sformatf("ready %0d %0d", input_seq_row, input_seq_row_ctx);
      if (expected_ready.size() == 0 || expected_ready[0].substr(
              0, text.len() - 1
          ) != text || expected_ready[0].len() > text.len() + 1) begin
        $display("ERROR unexpected %s (expected %s)", text,
                 expected_ready.size() ? expected_ready[0] : "nothing");
        errors++;
      end
      if (expected_ready.size()) void'(expected_ready.pop_front());
      ready_queue.push_back('{row: input_seq_row, ctx: input_seq_row_ctx, at: cycle});
      rows_pending[input_seq_row_ctx]++;
    end
    if (rst_n && input_seq_frame_close) begin
      string text;
      text = $sformatf("close %0d %0d", input_seq_frame_ctx, input_seq_frame_rows);
      if (expected_close.size() == 0 || expected_close[0].substr(
              0, text.len() - 1
          ) != text || expected_close[0].len() > text.len() + 1) begin
        $display("ERROR unexpected %s (expected %s)", text,
                 expected_close.size() ? expected_close[0] : "nothing");
        errors++;
      end
      if (expected_close.size()) void'(expected_close.pop_front());
    end
  end

  // SEQUENCER
  logic   fetch_busy = 1'b0;
  longint next_row_start = 0;
  int     entry_next = 0;

  task automatic check_ctu(input int ctx, input int row, input int col);
    bly_ctu_samples_t entry;
    int               values [CTU_VALUES];
    int               index;
    string            head;
    string            text;
    int               offset;
    entry = stream_entry[entry_next];
    index = 0;
    for (int i = 0; i < CTU_LUMA_SAMPLES; i++) values[index++] = int'(entry.luma[i]);
    for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) values[index++] = int'(entry.cb[i]);
    for (int i = 0; i < CTU_CHROMA_SAMPLES; i++) values[index++] = int'(entry.cr[i]);
    for (int i = 0; i < CTU_SIZE; i++) values[index++] = int'(entry.left_luma[i]);
    for (int i = 0; i < CTU_CHROMA_SIZE; i++) values[index++] = int'(entry.left_cb[i]);
    for (int i = 0; i < CTU_CHROMA_SIZE; i++) values[index++] = int'(entry.left_cr[i]);
    head = $sformatf("ctu %0d %0d %0d ", ctx, row, col);
    if (expected_ctu.size() == 0) begin
      $display("ERROR unexpected %s", head);
      errors++;
      return;
    end
    text = expected_ctu.pop_front();
    if (text.substr(0, head.len() - 1) != head) begin
      $display("ERROR fetched %s but expected %s", head, text.substr(0, 20));
      errors++;
      return;
    end
    offset = head.len();
    for (int i = 0; i < CTU_VALUES; i++) begin
      int value;
      int stop;
      stop = offset;
      while (stop < text.len() && text[stop] != " " && text[stop] != "\n") stop++;
      value = text.substr(offset, stop - 1).atohex();
      if (text.substr(offset, stop - 1) == "x") value = values[i];
      offset = stop + 1;
      if (value != values[i]) begin
        $display("ERROR %s value %0d is %0h, expected %0h", head, i, values[i], value);
        errors++;
        return;
      end
    end
    ctus_checked++;
  endtask

  initial begin
    forever begin
      ready_t ready;
      bly_frame_ctx_t cfg;
      int slots;
      @(negedge clk);
      if (ready_queue.size() == 0) continue;
      fetch_busy = 1'b1;
      ready = ready_queue.pop_front();
      cfg = ctrl_all_frame_ctx[ready.ctx];
      slots = (int'(cfg.ctu_cols) > R_MIN) ? int'(cfg.ctu_cols) : R_MIN;
      if (next_row_start < ready.at + D_READY) next_row_start = ready.at + D_READY;
      while (cycle < next_row_start) @(negedge clk);
      next_row_start = cycle + longint'(slots) * SLOT_CYCLES;
      for (int col = 0; col < int'(cfg.ctu_cols); col++) begin
        for (int count = 0; count < SLOT_CYCLES; count++) begin
          seq_fetch_slot.start                = (count == 0);
          seq_fetch_slot.busy                 = 1'b1;
          seq_fetch_slot.count                = SLOT_COUNT_W'(count);
          seq_fetch_slot.token                = '0;
          seq_fetch_slot.token.ctx            = 1'(ready.ctx);
          seq_fetch_slot.token.row            = 8'(ready.row);
          seq_fetch_slot.token.col            = 8'(col);
          seq_fetch_slot.token.ctu_buf        = 2'(entry_next);
          seq_fetch_slot.token.first_col      = (col == 0);
          seq_fetch_slot.token.last_col       = (col == int'(cfg.ctu_cols) - 1);
          seq_fetch_slot.token.first_row      = (ready.row == 0);
          seq_fetch_slot.token.last_row       = (ready.row == int'(cfg.ctu_rows) - 1);
          seq_fetch_slot.token.left_available = (col > 0);
          seq_search_slot.token.ctu_buf       = 2'(entry_next);
          if (count == SLOT_CYCLES - 1) check_ctu(ready.ctx, ready.row, col);
          @(negedge clk);
        end
        entry_next = (entry_next + 1) % CTU_BUF_ENTRIES;
      end
      rows_pending[ready.ctx]--;
      seq_fetch_slot = '0;
      fetch_busy = 1'b0;
    end
  end

  // ISP
  int stimulus;
  bit fast_frame = 1'b0;

  int reset_beat = -1;

  task automatic core_reset();
    rst_warn_next = 1'b1;
    @(negedge clk);
    rst_warn_next = 1'b0;
    rst_warn = 1'b1;
    @(negedge clk);
    rst_warn = 1'b0;
    rst_n    = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // A reset inside a line is raised by the luma driver after the given beat, and the rest of the
  // line waits for tready.
  task automatic drive_luma(input logic [31:0] beats[$], input bit first);
    for (int i = 0; i < beats.size(); i++) begin
      if (i == reset_beat) begin
        s_luma_tvalid = 1'b0;
        core_reset();
        reset_beat = -1;
      end
      if (i > 0 && !fast_frame && $urandom_range(3) == 0) begin
        s_luma_tvalid = 1'b0;
        @(negedge clk);
      end
      s_luma_tvalid = 1'b1;
      s_luma_tdata  = beats[i];
      s_luma_tuser  = first && i == 0;
      s_luma_tlast  = (i == beats.size() - 1);
      do @(negedge clk); while (!s_luma_tready);
      if (first && i == 0) begin
        reg_bank   = bank_next;
        grant_next = bank_next_valid;
      end
    end
    s_luma_tvalid = 1'b0;
    s_luma_tlast  = 1'b0;
    s_luma_tuser  = 1'b0;
  endtask

  task automatic drive_chroma(input logic [31:0] beats[$], input bit first);
    for (int i = 0; i < beats.size(); i++) begin
      if (i > 0 && !fast_frame && $urandom_range(3) == 0) begin
        s_chroma_tvalid = 1'b0;
        @(negedge clk);
      end
      s_chroma_tvalid = 1'b1;
      s_chroma_tdata  = beats[i];
      s_chroma_tuser  = first && i == 0;
      s_chroma_tlast  = (i == beats.size() - 1);
      do @(negedge clk); while (!s_chroma_tready);
    end
    s_chroma_tvalid = 1'b0;
    s_chroma_tlast  = 1'b0;
    s_chroma_tuser  = 1'b0;
  endtask

  task automatic read_beats(input int count, output logic [31:0] beats[$]);
    beats = {};
    for (int i = 0; i < count; i++) begin
      logic [31:0] value;
      void'($fscanf(stimulus, "%h", value));
      beats.push_back(value);
    end
  endtask

  task automatic wait_fetch_idle();
    repeat (8) @(negedge clk);
    while (fetch_busy || ready_queue.size() != 0) @(negedge clk);
  endtask

  task automatic run_stimulus();
    string kind;
    forever begin
      if ($fscanf(stimulus, "%s", kind) != 1) break;
      if (kind == "end") break;
      if (kind == "reset") begin
        wait_fetch_idle();
        core_reset();
      end
      if (kind == "resetbeat") begin
        void'($fscanf(stimulus, "%d", reset_beat));
        wait_fetch_idle();
      end
      if (kind == "frame") begin
        int grant, width, height, depth, chroma_420, cols, rows, fast;
        void'($fscanf(
            stimulus,
            "%d %d %d %d %d %d %d %d",
            grant,
            width,
            height,
            depth,
            chroma_420,
            cols,
            rows,
            fast
        ));
        wait_fetch_idle();
        if ($test$plusargs("debug")) $display("DBG frame %0d %0d at %0d", width, height, cycle);
        bank_next_valid      = 1'(grant);
        bank_next            = CFG_RESET;
        bank_next.width      = 12'(width);
        bank_next.height     = 12'(height);
        bank_next.depth      = bly_depth_e'(depth);
        bank_next.chroma_420 = 1'(chroma_420);
        fast_frame           = 1'(fast);
        expected_config_errors += int'(grant == 0);
        if (int'(ctu_count(bank_next.width)) != cols || int'(ctu_count(bank_next.height)) != rows) begin
          $display("ERROR reference gives %0d x %0d CTUs for %0d x %0d", cols, rows, width, height);
          errors++;
        end
      end else if (kind == "pair") begin
        int luma_first, chroma_first, lead, luma_count, chroma_count, gap;
        logic [31:0] luma_beats  [$];
        logic [31:0] chroma_beats[$];
        void'($fscanf(
            stimulus,
            "%d %d %d %d %d %d",
            luma_first,
            chroma_first,
            lead,
            luma_count,
            chroma_count,
            gap
        ));
        read_beats(luma_count, luma_beats);
        read_beats(chroma_count, chroma_beats);
        fork
          begin
            repeat (lead) @(negedge clk);
            drive_luma(luma_beats, 1'(luma_first));
          end
          begin
            if (chroma_count > 0) drive_chroma(chroma_beats, 1'(chroma_first));
          end
        join
        repeat (gap) @(negedge clk);
      end
    end
  endtask

  // MAIN
  initial begin
    string stimulus_path;
    string expected_path;
    if (!$value$plusargs(
            "stimulus=%s", stimulus_path
        ) || !$value$plusargs(
            "expected=%s", expected_path
        )) begin
      $display("BLY_UNIT FAIL missing +stimulus or +expected");
      $fatal(1);
    end
    load_expected(expected_path);
    stimulus = $fopen(stimulus_path, "r");
    if (stimulus == 0) begin
      $display("BLY_UNIT FAIL cannot open %s", stimulus_path);
      $fatal(1);
    end

    // RESET
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    run_stimulus();
    wait_fetch_idle();
    repeat (20) @(negedge clk);

    // SUMMARY
    if (config_errors != expected_config_errors || frame_drops != 0) begin
      $display("ERROR %0d CONFIG_ERROR and %0d FRAME_DROP events, expected %0d and 0", config_errors,
               frame_drops, expected_config_errors);
      errors++;
    end
    for (int i = 0; i < 6; i++) begin
      if (event_count[i] != expected_events[i]) begin
        $display("ERROR event %0d counted %0d, expected %0d", i, event_count[i],
                 expected_events[i]);
        errors++;
      end
    end
    if (expected_ready.size() || expected_close.size() || expected_ctu.size()) begin
      $display("ERROR missing results: %0d ready, %0d close, %0d CTUs", expected_ready.size(),
               expected_close.size(), expected_ctu.size());
      errors++;
    end
    if (errors == 0 && ctus_checked > 0) begin
      $display("BLY_UNIT PASS %0d CTUs checked", ctus_checked);
      $finish;
    end else begin
      $display("BLY_UNIT FAIL %0d errors, %0d CTUs checked", errors, ctus_checked);
      $fatal(1);
    end
  end

endmodule
