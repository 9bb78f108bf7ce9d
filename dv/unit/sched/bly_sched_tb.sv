// Unit testbench of the sequencer, rate control, slot scheduler and slice buffer.
`timescale 1ns / 100ps

module bly_sched_tb;

  import bly_pkg::*;
  import bly_ctrl_pkg::*;

  localparam int FLUSH_DELAY = 20;  // code's slice termination after its last slot
  localparam int RELEASE_SLACK = 4;
  localparam int MISMATCH_LIMIT = 10;

  // CLOCK AND EDGE COUNT
  // cycle equals n between rising edge n and rising edge n + 1.
  logic   clk = 1'b0;
  logic   core_rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  bly_cfg_bank_t bank;
  logic [FRAME_NUMBER_W-1:0] frame_number;
  logic [TIME_W-1:0] time_ns;
  logic input_ctrl_sof;  // registered start-of-frame request, as the input sends it
  logic sof_ctx;
  logic [1:0] used;
  logic [1:0] release_entry;
  logic [1:0] ctx_open;
  bly_frame_ctx_t [1:0] all_ctx;
  logic busy;

  logic row_ready;
  logic [CTU_ROW_W-1:0] ready_row;
  logic ready_ctx;
  logic frame_close;
  logic close_ctx;
  logic [CTU_ROW_W-1:0] close_rows;

  logic slot_end;
  logic slot_end_ctx;
  logic [QP_W-1:0] qp;
  bly_slot_t fetch_slot;
  bly_slot_t search_slot;
  bly_slot_t decide_slot;
  bly_slot_t recon_slot;
  bly_slot_t code_slot;
  logic sched_push;
  bly_slot_desc_t sched_slot;
  logic row_late;
  logic frame_done;

  logic complexity_valid;
  logic [COMPLEXITY_W-1:0] complexity_value;
  logic commit_valid;
  bly_commit_t commit;
  logic bits_valid;
  logic [BITS_W-1:0] bits_value;
  logic write_valid;
  logic write_half;
  logic [SLICE_ADDR_W-1:0] write_addr;
  logic [SLICE_BEAT_W-1:0] write_data;
  logic slice_done;
  logic [PAYLOAD_BYTES_W-1:0] slice_bytes;

  logic read_valid;
  logic [SLICE_ADDR_W-1:0] read_addr;
  logic [SLICE_BEAT_W-1:0] read_data;
  bly_slice_info_t slice_info;
  logic read_done;

  logic tvalid;
  logic tready;
  logic [SLICE_BEAT_W-1:0] tdata;
  logic tlast;
  logic [1:0] tuser;

  logic slice_sent;
  logic slice_cut;
  logic slice_dropped;
  logic last_beat_stall;
  logic fill_valid;
  logic [PAYLOAD_BYTES_W-1:0] fill_payload;
  logic [PAYLOAD_BYTES_W-1:0] fill_budget;
  logic [CTU_ROW_W-1:0] fill_row;

  // DUT
  bly_frame_ctx u_frame_ctx (
      .clk                 (clk),
      .core_rst_n          (core_rst_n),
      .reg_ctx_bank        (bank),
      .reg_ctx_bank_valid  (1'b1),
      .reg_ctx_frame_number(frame_number),
      .ctx_reg_used        (used),
      .input_ctrl_sof_open (input_ctrl_sof),
      .input_ctrl_sof_ctx  (sof_ctx),
      .time_ns             (time_ns),
      .ctrl_input_ctx_used (),
      .seq_ctrl_ctx_release(release_entry),
      .ctrl_seq_ctx_open   (ctx_open),
      .ctrl_all_frame_ctx  (all_ctx),
      .core_ctrl_busy      (busy)
  );

  bly_seq u_seq (
      .clk                  (clk),
      .core_rst_n           (core_rst_n),
      .ctrl_all_frame_ctx   (all_ctx),
      .ctrl_seq_ctx_open    (ctx_open),
      .input_seq_row_ready  (row_ready),
      .input_seq_row        (ready_row),
      .input_seq_row_ctx    (ready_ctx),
      .input_seq_frame_close(frame_close),
      .input_seq_frame_ctx  (close_ctx),
      .input_seq_frame_rows (close_rows),
      .sched_seq_slot_end   (slot_end),
      .sched_seq_slot_ctx   (slot_end_ctx),
      .rc_seq_qp            (qp),
      .seq_fetch_slot       (fetch_slot),
      .seq_search_slot      (search_slot),
      .seq_decide_slot      (decide_slot),
      .seq_recon_slot       (recon_slot),
      .seq_code_slot        (code_slot),
      .seq_sched_push       (sched_push),
      .seq_sched_slot       (sched_slot),
      .seq_ctrl_ctx_release (release_entry),
      .seq_ctrl_row_late    (row_late),
      .seq_ctrl_frame_done  (frame_done)
  );

  bly_rate_ctrl u_rate_ctrl (
      .clk                       (clk),
      .core_rst_n                (core_rst_n),
      .ctrl_all_frame_ctx        (all_ctx),
      .seq_search_slot           (search_slot),
      .seq_recon_slot            (recon_slot),
      .seq_code_slot             (code_slot),
      .search_rc_complexity_valid(complexity_valid),
      .search_rc_complexity      (complexity_value),
      .ec_recon_commit_valid     (commit_valid),
      .ec_recon_commit           (commit),
      .code_rc_bits_valid        (bits_valid),
      .code_rc_bits              (bits_value),
      .rc_search_qp              (),
      .rc_seq_qp                 (qp)
  );

  bly_slice_buffer u_slice_buffer (
      .clk                    (clk),
      .core_rst_n             (core_rst_n),
      .core_rst_warn          (1'b0),
      .seq_code_slot          (code_slot),
      .code_slice_wr_valid    (write_valid),
      .code_slice_wr_half     (write_half),
      .code_slice_wr_addr     (write_addr),
      .code_slice_wr_data     (write_data),
      .code_slot_done         (slice_done),
      .code_slot_payload_bytes(slice_bytes),
      .sched_sbuf_rd_valid    (read_valid),
      .sched_sbuf_rd_addr     (read_addr),
      .sbuf_sched_rd_data     (read_data),
      .sbuf_sched_info        (slice_info),
      .sched_sbuf_slot_done   (read_done)
  );

  bly_slot_sched u_slot_sched (
      .clk                       (clk),
      .core_rst_n                (core_rst_n),
      .core_rst_warn_next        (1'b0),
      .ctrl_all_frame_ctx        (all_ctx),
      .seq_sched_push            (sched_push),
      .seq_sched_slot            (sched_slot),
      .sched_sbuf_rd_valid       (read_valid),
      .sched_sbuf_rd_addr        (read_addr),
      .sbuf_sched_rd_data        (read_data),
      .sbuf_sched_info           (slice_info),
      .sched_sbuf_slot_done      (read_done),
      .m_slice_tvalid            (tvalid),
      .m_slice_tready            (tready),
      .m_slice_tdata             (tdata),
      .m_slice_tlast             (tlast),
      .m_slice_tuser             (tuser),
      .sched_seq_slot_end        (slot_end),
      .sched_seq_slot_ctx        (slot_end_ctx),
      .sched_ctrl_slice_sent     (slice_sent),
      .sched_ctrl_slice_cut      (slice_cut),
      .sched_ctrl_slice_dropped  (slice_dropped),
      .sched_ctrl_last_beat_stall(last_beat_stall),
      .sched_reg_slice_valid     (fill_valid),
      .sched_reg_payload_bytes   (fill_payload),
      .sched_reg_budget_bytes    (fill_budget),
      .sched_reg_row             (fill_row)
  );

  // READBACK BUFFER
  // A second slice buffer, driven on its own, reads the two halves in patterns the scheduler never
  // produces, among them the last beat of one half followed by the first of the other.
  logic readback_rst_n = 1'b0;
  bly_slot_t readback_code_slot;
  logic readback_write_valid;
  logic readback_write_half;
  logic [SLICE_ADDR_W-1:0] readback_write_addr;
  logic [SLICE_BEAT_W-1:0] readback_write_data;
  logic readback_code_done;
  logic [PAYLOAD_BYTES_W-1:0] readback_code_bytes;
  logic readback_read_valid;
  logic [SLICE_ADDR_W-1:0] readback_read_addr;
  logic [SLICE_BEAT_W-1:0] readback_read_data;
  bly_slice_info_t readback_info;
  logic readback_slot_done;

  bly_slice_buffer u_readback_buffer (
      .clk                    (clk),
      .core_rst_n             (readback_rst_n),
      .core_rst_warn          (1'b0),
      .seq_code_slot          (readback_code_slot),
      .code_slice_wr_valid    (readback_write_valid),
      .code_slice_wr_half     (readback_write_half),
      .code_slice_wr_addr     (readback_write_addr),
      .code_slice_wr_data     (readback_write_data),
      .code_slot_done         (readback_code_done),
      .code_slot_payload_bytes(readback_code_bytes),
      .sched_sbuf_rd_valid    (readback_read_valid),
      .sched_sbuf_rd_addr     (readback_read_addr),
      .sbuf_sched_rd_data     (readback_read_data),
      .sbuf_sched_info        (readback_info),
      .sched_sbuf_slot_done   (readback_slot_done)
  );

  // TEST VALUES, AS IN THE REFERENCE
  function automatic longint unsigned ctu_hash(int frame, int row, int col);
    longint unsigned sum;
    sum = longint'(frame) * 7919 + longint'(row) * 104729 + longint'(col) * 1299709 + 17;
    return sum * 64'd2654435761;
  endfunction

  function automatic bit flat_frame(int frame);
    return (frame >= 30 && frame < 40) || (frame >= 100 && frame < 200);
  endfunction

  function automatic bit noise_frame(int frame);
    return (frame >= 40 && frame < 50) || (frame >= 200 && frame < 300);
  endfunction

  function automatic bit relief_frame(int frame);
    return frame >= 300 && frame < 310;
  endfunction

  function automatic logic [COMPLEXITY_W-1:0] complexity_of(int frame, int row, int col);
    longint unsigned h = ctu_hash(frame, row, col);
    if (relief_frame(frame)) return COMPLEXITY_W'(64'h400 | ((h >> 16) & 64'hFFFF));
    if (flat_frame(frame)) return (row % 2 == 0 && col >= 4) ? '1 : '0;
    if (noise_frame(frame)) return '1;
    return COMPLEXITY_W'(((h >> 16) & 64'hFF_FFFF) >> (h & 64'd15));
  endfunction

  function automatic logic [BITS_W-1:0] bound_of(int frame, int row, int col);
    if (flat_frame(frame) || relief_frame(frame)) return BITS_W'(16);
    if (noise_frame(frame)) return BITS_W'(1500);
    return BITS_W'(64 + ((ctu_hash(frame, row, col) >> 32) & 64'd1023));
  endfunction

  function automatic logic fallback_of(int frame, int row, int col);
    if (flat_frame(frame) || relief_frame(frame)) return 1'b0;
    return ((ctu_hash(frame, row, col) >> 60) & 64'd15) == 64'd0;
  endfunction

  function automatic logic [9:0] cycles_of(int frame, int row, int col);
    if (flat_frame(frame)) return 10'(13);
    if (noise_frame(frame)) return 10'(400);
    return 10'(13 + ((ctu_hash(frame, row, col) >> 40) & 64'd511));
  endfunction

  function automatic logic [BITS_W-1:0] bits_of(int frame, int row, int col);
    if (flat_frame(frame) || relief_frame(frame)) return BITS_W'(8);
    if (noise_frame(frame)) return BITS_W'(1400);
    return BITS_W'(32 + ((ctu_hash(frame, row, col) >> 48) & 64'd511));
  endfunction

  // Code reports early, late or in between, so the spend copy must not pick up CTU k - 3.
  function automatic logic [SLOT_COUNT_W-1:0] bits_count_of(int col);
    return (col % 3 == 0) ? SLOT_COUNT_W'(5) : (col % 3 == 1) ?
        SLOT_COUNT_W'(CODE_BITS_LAST_COUNT) : SLOT_COUNT_W'(200);
  endfunction

  function automatic logic [63:0] payload_word(int frame, int row, int index);
    return longint'(frame) * 64'h9E3779B97F4A7C15 + longint'(row) * 64'hC2B2AE3D27D4EB4F
        + longint'(index) * 64'h165667B19E3779F9 + 64'h27D4EB2F165667C5;
  endfunction

  // STIMULUS AND EXPECTATIONS
  typedef struct {
    longint        edge_index;
    int            ctx;
    bly_cfg_bank_t bank;
    int            number;
    longint        capture;
  } frame_stim_t;

  typedef struct {
    longint      edge_index;
    logic [63:0] data;
    logic        last;
    logic [1:0]  user;
  } beat_t;

  frame_stim_t frames[$];
  int ready_ctx_at[longint];
  int ready_row_at[longint];
  int close_ctx_at[longint];
  int close_rows_at[longint];
  longint stall_low[$];
  longint stall_high[$];
  int payload_bytes[string];
  int expected_qp[string];
  int expected_count[string];
  beat_t expected_beats[$];
  longint end_edge = 0;
  longint reset_assert = -1;
  longint reset_release = -1;
  int errors = 0;

  function automatic string key3(int a, int b, int c);
    return $sformatf("%0d_%0d_%0d", a, b, c);
  endfunction

  task automatic read_files();
    string stim_name;
    string expect_name;
    int file;
    string kind;
    if (!$value$plusargs("stim=%s", stim_name) || !$value$plusargs("expect=%s", expect_name)) begin
      $fatal(1, "BLY_TB FAIL: +stim= and +expect= are required");
    end
    file = $fopen(stim_name, "r");
    if (file == 0) $fatal(1, "BLY_TB FAIL: cannot open %s", stim_name);
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "frame") begin
        frame_stim_t frame;
        longint edge_index;
        int ctx, width, height, depth, chroma, bpp16, base_qp, offset, flags, number;
        longint unsigned capture;
        void'($fscanf(
            file,
            "%d %d %d %d %d %d %d %d %d %d %d %h",
            edge_index,
            ctx,
            width,
            height,
            depth,
            chroma,
            bpp16,
            base_qp,
            offset,
            flags,
            number,
            capture
        ));
        frame.edge_index = edge_index;
        frame.ctx = ctx;
        frame.number = number;
        frame.capture = capture;
        frame.bank = '{
            width: PIXEL_W'(width),
            height: PIXEL_W'(height),
            depth: bly_depth_e'(depth),
            chroma_420: chroma[0],
            mip_en: flags[0],
            mts_en: flags[1],
            dq_en: flags[2],
            inter_row_en: flags[3],
            bpp16: BPP16_W'(bpp16),
            base_qp: QP_W'(base_qp),
            slot_offset: OFFSET_W'(offset)
        };
        frames.push_back(frame);
      end else if (kind == "ready") begin
        longint edge_index;
        int ctx, row;
        void'($fscanf(file, "%d %d %d", edge_index, ctx, row));
        ready_ctx_at[edge_index+1] = ctx;
        ready_row_at[edge_index+1] = row;
      end else if (kind == "close") begin
        longint edge_index;
        int ctx, rows;
        void'($fscanf(file, "%d %d %d", edge_index, ctx, rows));
        close_ctx_at[edge_index-1]  = ctx;
        close_rows_at[edge_index-1] = rows;
      end else if (kind == "stall") begin
        longint low, high;
        void'($fscanf(file, "%d %d", low, high));
        stall_low.push_back(low);
        stall_high.push_back(high);
      end else if (kind == "payload") begin
        int frame, row, bytes;
        void'($fscanf(file, "%d %d %d", frame, row, bytes));
        payload_bytes[$sformatf("%0d_%0d", frame, row)] = bytes;
      end else if (kind == "reset") begin
        void'($fscanf(file, "%d %d", reset_assert, reset_release));
      end else if (kind == "end") begin
        void'($fscanf(file, "%d", end_edge));
      end else begin
        $fatal(1, "BLY_TB FAIL: unparsed stimulus line starting with %s", kind);
      end
    end
    $fclose(file);

    file = $fopen(expect_name, "r");
    if (file == 0) $fatal(1, "BLY_TB FAIL: cannot open %s", expect_name);
    while ($fscanf(
        file, "%s", kind
    ) == 1) begin
      if (kind == "beat") begin
        beat_t beat;
        longint edge_index;
        logic [63:0] data;
        int last, user;
        void'($fscanf(file, "%d %h %d %d", edge_index, data, last, user));
        beat.edge_index = edge_index;
        beat.data = data;
        beat.last = last[0];
        beat.user = user[1:0];
        expected_beats.push_back(beat);
      end else if (kind == "qp") begin
        int frame, row, col, value;
        void'($fscanf(file, "%d %d %d %d", frame, row, col, value));
        expected_qp[key3(frame, row, col)] = value;
      end else if (kind == "count") begin
        string name;
        int value;
        void'($fscanf(file, "%s %d", name, value));
        expected_count[name] = value;
      end else begin
        $fatal(1, "BLY_TB FAIL: unparsed expectation line starting with %s", kind);
      end
    end
    $fclose(file);
    if (end_edge == 0) $fatal(1, "BLY_TB FAIL: stimulus has no end line");
  endtask

  function automatic logic ready_for_edge(longint edge_index);
    foreach (stall_low[index]) begin
      if (edge_index >= stall_low[index] && edge_index <= stall_high[index]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= MISMATCH_LIMIT) $display("BLY_TB ERROR at edge %0d: %s", cycle, message);
  endfunction

  // INPUT AND SERIALIZER DRIVE
  int frame_of_ctx[2];
  int next_frame = 0;
  int beat_index = 0;
  int counts[string];

  initial begin
    counts["sent"] = 0;
    counts["cut"] = 0;
    counts["dropped"] = 0;
    counts["last_stall"] = 0;
    counts["late"] = 0;
    counts["frame_done"] = 0;
  end

  always @(negedge clk) begin
    input_ctrl_sof <= 1'b0;
    row_ready <= 1'b0;
    frame_close <= 1'b0;
    tready <= ready_for_edge(cycle + 1);

    // The request names the entry of the frame and keeps the time of the cycle before it.
    if (next_frame < frames.size() && frames[next_frame].edge_index - 2 == cycle) begin
      time_ns <= frames[next_frame].capture;
    end
    if (next_frame < frames.size() && frames[next_frame].edge_index - 1 == cycle) begin
      bank <= frames[next_frame].bank;
      frame_number <= FRAME_NUMBER_W'(frames[next_frame].number);
      input_ctrl_sof <= 1'b1;
      sof_ctx <= frames[next_frame].ctx[0];
    end
    if (ready_ctx_at.exists(cycle)) begin
      row_ready <= 1'b1;
      ready_ctx <= ready_ctx_at[cycle][0];
      ready_row <= CTU_ROW_W'(ready_row_at[cycle]);
    end
    if (close_ctx_at.exists(cycle)) begin
      frame_close <= 1'b1;
      close_ctx   <= close_ctx_at[cycle][0];
      close_rows  <= CTU_ROW_W'(close_rows_at[cycle]);
    end
  end

  // The request is checked a quarter cycle after the drive, against the entries then in use.
  always @(negedge clk) begin
    #0.5;
    if (input_ctrl_sof) begin
      if (used[sof_ctx]) begin
        fail($sformatf("frame %0d requested entry %0d while it is in use", frames[next_frame].number,
                       sof_ctx));
      end
      frame_of_ctx[sof_ctx] = frames[next_frame].number;
      next_frame++;
    end
  end

  // TRANSFER MONITOR
  always @(negedge clk) begin
    #0.5;
    if (core_rst_n && tvalid && tready) begin
      if (beat_index >= expected_beats.size()) begin
        fail($sformatf("unexpected beat %016h", tdata));
      end else begin
        beat_t beat;
        beat = expected_beats[beat_index];
        if (beat.edge_index != cycle + 1 || beat.data !== tdata || beat.last !== tlast
            || beat.user !== tuser) begin
          fail($sformatf(
               "beat %0d: got edge %0d data %016h last %0d user %0d, expected edge %0d %016h %0d %0d",
               beat_index,
               cycle + 1,
               tdata,
               tlast,
               tuser,
               beat.edge_index,
               beat.data,
               beat.last,
               beat.user
               ));
        end
      end
      beat_index++;
    end
  end

  // STAGE MODELS
  int slice_count = 0;
  int code_half;
  int code_frame;
  int code_words_per_ctu;
  int code_words;
  longint done_at[$];
  int done_bytes[$];

  always @(negedge clk) begin
    complexity_valid <= 1'b0;
    commit_valid <= 1'b0;
    bits_valid <= 1'b0;
    write_valid <= 1'b0;
    slice_done <= 1'b0;

    if (search_slot.busy && search_slot.count == 9'(SEARCH_COMPLEXITY_COUNT)) begin
      complexity_valid <= 1'b1;
      complexity_value <= complexity_of(
          frame_of_ctx[search_slot.token.ctx], search_slot.token.row, search_slot.token.col
      );
    end

    if (recon_slot.busy && recon_slot.count == 9'(COMMIT_COUNT)) begin
      commit_valid <= 1'b1;
      commit <= '0;
      commit.bound <= bound_of(
          frame_of_ctx[recon_slot.token.ctx], recon_slot.token.row, recon_slot.token.col
      );
      commit.fallback <= fallback_of(
          frame_of_ctx[recon_slot.token.ctx], recon_slot.token.row, recon_slot.token.col
      );
      commit.coder_cycles <= cycles_of(
          frame_of_ctx[recon_slot.token.ctx], recon_slot.token.row, recon_slot.token.col
      );
    end

    if (decide_slot.start) begin
      string key;
      key = key3(frame_of_ctx[decide_slot.token.ctx], decide_slot.token.row, decide_slot.token.col);
      if (!expected_qp.exists(key)) begin
        fail($sformatf("decide token for an unexpected CTU %s", key));
      end else if (decide_slot.token.qp != QP_W'(expected_qp[key])) begin
        fail($sformatf(
             "QP of CTU %s is %0d, expected %0d", key, decide_slot.token.qp, expected_qp[key]));
      end
    end

    if (code_slot.busy) begin
      int frame;
      int row;
      int col;
      int cols;
      frame = frame_of_ctx[code_slot.token.ctx];
      row   = code_slot.token.row;
      col   = code_slot.token.col;
      cols  = all_ctx[code_slot.token.ctx].ctu_cols;
      if (code_slot.start && code_slot.token.first_col) begin
        code_half = slice_count % 2;
        code_frame = frame;
        code_words = (payload_bytes[$sformatf("%0d_%0d", frame, row)] + 7) / 8;
        code_words_per_ctu = (code_words + cols - 1) / cols;
        slice_count++;
      end
      if (code_slot.count >= 9'd1 && int'(code_slot.count) <= code_words_per_ctu) begin
        int index;
        index = col * code_words_per_ctu + int'(code_slot.count) - 1;
        if (index < code_words) begin
          write_valid <= 1'b1;
          write_half  <= code_half[0];
          write_addr  <= SLICE_ADDR_W'(index);
          write_data  <= payload_word(frame, row, index);
        end
      end
      if (code_slot.count == bits_count_of(col)) begin
        bits_valid <= 1'b1;
        bits_value <= bits_of(frame, row, col);
      end
      if (code_slot.count == 9'd447 && code_slot.token.last_col) begin
        done_at.push_back(cycle + FLUSH_DELAY);
        done_bytes.push_back(payload_bytes[$sformatf("%0d_%0d", frame, row)]);
      end
    end

    if (done_at.size() != 0 && done_at[0] == cycle) begin
      slice_done  <= 1'b1;
      slice_bytes <= PAYLOAD_BYTES_W'(done_bytes[0]);
      void'(done_at.pop_front());
      void'(done_bytes.pop_front());
    end
  end

  // SLICE BUFFER READBACK
  // How a slot ends: the done cycle on the last read and the next slot's first read right after
  // it, a done cycle without a read between the two, a done cycle without a read and no next read,
  // or a done cycle followed by idle cycles.
  typedef enum int {
    END_SWITCH_READ,
    END_GAP_SWITCH_READ,
    END_SWITCH_IDLE,
    END_SWITCH_LONG_IDLE
  } readback_end_e;

  typedef struct {
    int            bytes;
    int            gap_mode;   // 0 back to back, 1 every other cycle, 2 random
    int            cut_words;  // words read before the end, 0 for all
    bit            reread;
    readback_end_e ending;
  } readback_slice_t;

  readback_slice_t readback_slices[$];
  bit readback_written[int];
  bit readback_ended[int];
  int readback_reads = 0;

  function automatic logic [63:0] readback_word(int slice, int index);
    return payload_word(1000 + slice, 0, index);
  endfunction

  function automatic int readback_words(int slice);
    return (readback_slices[slice].bytes + 7) / 8;
  endfunction

  function automatic bly_slice_info_t readback_record(int slice);
    bly_slice_info_t record;
    record.ctx = 1'((slice / 2) % 2);
    record.row = CTU_ROW_W'(3 * slice + 1);
    record.qp = QP_W'((7 * slice + 5) % 52);
    record.payload_bytes = PAYLOAD_BYTES_W'(readback_slices[slice].bytes);
    return record;
  endfunction

  // code writes a slice with its first-column token, its words and its done pulse
  task automatic readback_write(int slice);
    int words;
    words = readback_words(slice);
    @(negedge clk);
    while (slice >= 2 && !readback_ended.exists(slice - 2)) @(negedge clk);
    readback_code_slot = '0;
    readback_code_slot.start = 1'b1;
    readback_code_slot.busy = 1'b1;
    readback_code_slot.token.first_col = 1'b1;
    readback_code_slot.token.ctx = readback_record(slice).ctx;
    readback_code_slot.token.row = readback_record(slice).row;
    readback_code_slot.token.qp = readback_record(slice).qp;
    for (int index = 0; index < words; index++) begin
      @(negedge clk);
      readback_code_slot.start = 1'b0;
      readback_code_slot.token.first_col = 1'b0;
      readback_code_slot.count = SLOT_COUNT_W'((index + 1) % 448);
      readback_write_valid = 1'b1;
      readback_write_half = 1'(slice % 2);
      readback_write_addr = SLICE_ADDR_W'(index);
      readback_write_data = readback_word(slice, index);
      if (slice % 3 == 2 && $urandom_range(0, 2) == 0) begin
        @(negedge clk);
        readback_write_valid = 1'b0;
      end
    end
    @(negedge clk);
    readback_write_valid = 1'b0;
    readback_code_slot   = '0;
    readback_code_done   = 1'b1;
    readback_code_bytes  = PAYLOAD_BYTES_W'(readback_slices[slice].bytes);
    @(negedge clk);
    readback_code_done = 1'b0;
    repeat (2) @(negedge clk);
    readback_written[slice] = 1'b1;
  endtask

  // One read cycle, driven at the falling edge. The word comes back in the next cycle, from the
  // half that is read in this one, and the record of that half is checked in this cycle.
  int readback_expect_slice = -1;
  int readback_expect_index;

  task automatic readback_cycle(bit read, int slice, int index, bit slot_done);
    @(negedge clk);
    if (readback_expect_slice >= 0) begin
      logic [63:0] word;
      string place;
      word  = readback_word(readback_expect_slice, readback_expect_index);
      place = $sformatf("word %0d of slice %0d", readback_expect_index, readback_expect_slice);
      readback_reads++;
      if (readback_read_data !== word) begin
        fail($sformatf("readback %s is %016h, expected %016h", place, readback_read_data, word));
      end
    end
    readback_read_valid = read;
    readback_read_addr = SLICE_ADDR_W'(read ? index : 0);
    readback_slot_done = slot_done;
    readback_expect_slice = read ? slice : -1;
    readback_expect_index = index;
    #0.5;
    if (read && readback_info !== readback_record(slice)) begin
      fail($sformatf("readback record is %p, expected that of slice %0d", readback_info, slice));
    end
  endtask

  task automatic readback_gap(int slice);
    int cycles;
    case (readback_slices[slice].gap_mode)
      0: cycles = 0;
      1: cycles = 1;
      default: cycles = $urandom_range(0, 3) == 0 ? $urandom_range(1, 3) : 0;
    endcase
    repeat (cycles) readback_cycle(1'b0, 0, 0, 1'b0);
  endtask

  // the scheduler reads every slot in order, each from its first beat
  task automatic readback_read_all();
    int count;
    int first;
    count = readback_slices.size();
    first = 0;
    while (!readback_written.exists(0)) @(negedge clk);
    for (int slice = 0; slice < count; slice++) begin
      int words;
      int last;
      readback_end_e ending;
      words = readback_words(slice);
      last = readback_slices[slice].cut_words != 0 ? readback_slices[slice].cut_words - 1 :
          words - 1;
      ending = readback_slices[slice].ending;
      if (slice == count - 1 && ending inside {END_SWITCH_READ, END_GAP_SWITCH_READ}) begin
        ending = END_SWITCH_IDLE;
      end

      for (int index = first; index < last; index++) begin
        readback_cycle(1'b1, slice, index, 1'b0);
        if (readback_slices[slice].reread && index % 5 == 3) begin
          readback_cycle(1'b1, slice, index, 1'b0);
        end
        readback_gap(slice);
      end
      if (ending inside {END_SWITCH_READ, END_GAP_SWITCH_READ}) begin
        while (!readback_written.exists(slice + 1)) readback_cycle(1'b0, 0, 0, 1'b0);
      end
      readback_cycle(1'b1, slice, last, ending == END_SWITCH_READ);

      case (ending)
        END_SWITCH_READ: begin
          readback_cycle(1'b1, slice + 1, 0, 1'b0);
          first = 1;
        end
        END_GAP_SWITCH_READ: begin
          readback_cycle(1'b0, 0, 0, 1'b1);
          readback_cycle(1'b1, slice + 1, 0, 1'b0);
          first = 1;
        end
        END_SWITCH_IDLE: begin
          readback_cycle(1'b0, 0, 0, 1'b1);
          first = 0;
        end
        default: begin
          readback_cycle(1'b0, 0, 0, 1'b1);
          repeat (5) readback_cycle(1'b0, 0, 0, 1'b0);
          first = 0;
        end
      endcase
      readback_ended[slice] = 1'b1;
      if (slice + 1 < count) begin
        while (!readback_written.exists(slice + 1)) readback_cycle(1'b0, 0, 0, 1'b0);
      end
    end
    readback_cycle(1'b0, 0, 0, 1'b0);
    readback_cycle(1'b0, 0, 0, 1'b0);
  endtask

  task automatic run_readback();
    readback_code_slot = '0;
    readback_write_valid = 1'b0;
    readback_write_half = 1'b0;
    readback_write_addr = '0;
    readback_write_data = '0;
    readback_code_done = 1'b0;
    readback_code_bytes = '0;
    readback_read_valid = 1'b0;
    readback_read_addr = '0;
    readback_slot_done = 1'b0;

    readback_slices = '{
        '{bytes: 96, gap_mode: 0, cut_words: 0, reread: 1'b0, ending: END_SWITCH_READ},
        '{bytes: 61, gap_mode: 0, cut_words: 0, reread: 1'b0, ending: END_SWITCH_READ},
        '{bytes: 8, gap_mode: 1, cut_words: 0, reread: 1'b0, ending: END_SWITCH_READ},
        '{bytes: 3, gap_mode: 0, cut_words: 0, reread: 1'b0, ending: END_GAP_SWITCH_READ},
        '{bytes: 200, gap_mode: 2, cut_words: 0, reread: 1'b1, ending: END_GAP_SWITCH_READ},
        '{bytes: 130, gap_mode: 1, cut_words: 0, reread: 1'b0, ending: END_SWITCH_IDLE},
        '{bytes: 23040, gap_mode: 0, cut_words: 0, reread: 1'b0, ending: END_SWITCH_READ},
        '{bytes: 400, gap_mode: 2, cut_words: 9, reread: 1'b0, ending: END_SWITCH_READ},
        '{bytes: 17, gap_mode: 0, cut_words: 0, reread: 1'b1, ending: END_SWITCH_LONG_IDLE},
        '{bytes: 23040, gap_mode: 2, cut_words: 0, reread: 1'b0, ending: END_GAP_SWITCH_READ},
        '{bytes: 24, gap_mode: 2, cut_words: 0, reread: 1'b1, ending: END_SWITCH_READ},
        '{bytes: 56, gap_mode: 0, cut_words: 0, reread: 1'b0, ending: END_SWITCH_IDLE}
    };

    repeat (4) @(negedge clk);
    readback_rst_n = 1'b1;
    fork
      for (int slice = 0; slice < readback_slices.size(); slice++) readback_write(slice);
      readback_read_all();
    join
  endtask

  // CORE RESET
  // The reset is applied just after its edge, as the synchronizer's output would be.
  always @(posedge clk) begin
    if (cycle + 1 == reset_assert) begin
      #0.2 core_rst_n = 1'b0;
      slice_count = 0;
      done_at.delete();
      done_bytes.delete();
    end else if (cycle + 1 == reset_release) begin
      #0.2 core_rst_n = 1'b1;
    end
  end

  // EVENT COUNTS
  always @(posedge clk) begin
    if (core_rst_n) begin
      if (slice_sent) counts["sent"]++;
      if (slice_cut) counts["cut"]++;
      if (slice_dropped) counts["dropped"]++;
      if (last_beat_stall) counts["last_stall"]++;
      if (row_late) counts["late"]++;
      if (frame_done) counts["frame_done"]++;
    end
  end

  // SCENARIO RUN
  task automatic run_scenario();
    read_files();

    repeat (5) @(posedge clk);
    #0.5 core_rst_n = 1'b1;
    wait (cycle == end_edge);
    @(negedge clk);

    if (beat_index != expected_beats.size()) begin
      fail($sformatf("%0d beats transferred, expected %0d", beat_index, expected_beats.size()));
    end
    foreach (expected_count[name]) begin
      if (counts[name] != expected_count[name]) begin
        fail($sformatf("count %s is %0d, expected %0d", name, counts[name], expected_count[name]));
      end
    end
    if (used != 2'b00) fail($sformatf("frame context entries still in use: %b", used));
    if (next_frame != frames.size()) fail("not every start of frame was driven");
  endtask

  // RUN
  initial begin
    string summary;
    input_ctrl_sof = 1'b0;
    sof_ctx = 1'b0;
    row_ready = 1'b0;
    frame_close = 1'b0;
    tready = 1'b1;
    bank = CFG_RESET;
    frame_number = '0;
    time_ns = '0;
    ready_ctx = 1'b0;
    ready_row = '0;
    close_ctx = 1'b0;
    close_rows = '0;
    complexity_valid = 1'b0;
    complexity_value = '0;
    commit_valid = 1'b0;
    commit = '0;
    bits_valid = 1'b0;
    bits_value = '0;
    write_valid = 1'b0;
    write_half = 1'b0;
    write_addr = '0;
    write_data = '0;
    slice_done = 1'b0;
    slice_bytes = '0;

    if ($test$plusargs("readback")) begin
      run_readback();
      summary =
          $sformatf("%0d words of %0d slices read back", readback_reads, readback_slices.size());
      summary = $sformatf("%s in %0d cycles", summary, cycle);
    end else begin
      run_scenario();
      summary = $sformatf("%0d beats, %0d frames", beat_index, frames.size());
    end

    if (errors == 0) $display("BLY_TB PASS: %s", summary);
    else $display("BLY_TB FAIL: %0d errors", errors);
    $finish;
  end

endmodule
