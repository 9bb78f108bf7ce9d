// Frame, line and row-buffer half tracking of the two input streams.
module bly_input_frame
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
#(
    // cycles the chroma marker may precede the luma marker
    parameter  int CHROMA_LEAD = 4,
    localparam int SLOT_W      = $clog2(CHROMA_LEAD)
) (
    input logic clk,
    input logic rst_n,

    // FRAME CONTEXTS
    input logic                 ctrl_core_enable,
    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    // Only the geometry of the bank is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_cfg_bank_t        reg_input_bank,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 sof_open_s1,          // start of frame in s1 with an entry free
    input logic                 sof_grant_s1,
    input logic                 sof_ctx_s1,
    input logic                 sof_config_error_s1,
    input logic                 sof_no_free_s1,

    // BEATS IN STAGE S1
    input logic luma_valid_s1,
    input logic luma_first_s1,
    input logic luma_last_s1,
    input logic chroma_valid_s1,
    input logic chroma_first_s1,
    input logic chroma_last_s1,

    // LINE CONTROL TO THE SINKS
    output logic                     luma_accept_s2,
    output logic                     luma_half_s2,
    output logic       [        3:0] luma_line_s2,
    output logic                     chroma_accept_s2,
    output logic                     chroma_half_s2,
    output logic       [        2:0] chroma_line_s2,
    output logic       [PIXEL_W-1:0] luma_width_s2,
    output bly_depth_e               luma_depth_s2,
    output logic       [PIXEL_W-1:0] chroma_width_s2,
    output bly_depth_e               chroma_depth_s2,
    output logic                     chroma_reclip_s2,
    output logic                     chroma_hold_s2,
    output logic       [ SLOT_W-1:0] chroma_hold_slot_s2,
    output logic                     chroma_release_s2,
    output logic                     chroma_release_half_s2,
    output logic       [        2:0] chroma_release_line_s2,

    // FETCH
    input  logic       fetch_input_release,
    input  logic       fetch_input_release_half,
    output logic [1:0] input_fetch_base_half,     // first half of the frame in each context
    output logic [1:0] input_half_ready,

    // SEQUENCER
    output logic                 input_seq_row_ready,
    output logic [CTU_ROW_W-1:0] input_seq_row,
    output logic                 input_seq_row_ctx,
    output logic                 input_seq_frame_close,
    output logic                 input_seq_frame_ctx,
    output logic [CTU_ROW_W-1:0] input_seq_frame_rows,

    output bly_events_t frame_events,
    output bly_events_t frame_chroma_events
);

  typedef enum logic [1:0] {
    STREAM_IDLE,
    STREAM_PENDING,
    STREAM_ACTIVE,
    STREAM_TAIL
  } stream_state_e;

  typedef enum logic [1:0] {
    HALF_FREE,
    HALF_FILLING,
    HALF_READY
  } half_state_e;

  typedef struct packed {
    half_state_e          state;
    logic                 frame_tag;
    logic [CTU_ROW_W-1:0] row;
    logic                 luma_done;
    logic                 chroma_done;
  } half_t;

  typedef struct packed {
    logic                 ctx;
    logic [CTU_ROW_W-1:0] rows;
  } close_t;

  localparam int LEAD_W = $clog2(CHROMA_LEAD + 1);
  localparam int NO_SOF_W = 3;

  // Row buffer place of a line queued in the chroma sink.
  typedef struct packed {
    logic       half;
    logic [2:0] line;
  } held_tag_t;

  // STATE
  stream_state_e                    luma_state_q;
  stream_state_e                    chroma_state_q;
  logic                             frame_open_q;
  logic                             frame_ctx_q;
  logic                             frame_tag_q;
  logic                             base_half_q;
  logic                             next_half_q;
  logic           [    PIXEL_W-1:0] luma_line_q;
  logic           [    PIXEL_W-1:0] chroma_line_q;
  logic           [  CTU_ROW_W-1:0] rows_ready_q;
  logic                             chroma_want_q;
  logic           [     LEAD_W-1:0] lead_timer_q;
  logic           [     LEAD_W-1:0] held_lines_q;  // lines queued in the chroma sink
  logic           [     LEAD_W-1:0] paired_lines_q;  // queued lines of a frame, at the head
  logic                             late_line_q;  // a line ended too late in the window to pair
  held_tag_t      [CHROMA_LEAD-1:0] held_tag_q;
  logic           [   NO_SOF_W-1:0] no_sof_wait_q;  // chroma NO_SOF_LINE events not yet sent
  half_t          [            1:0] half_q;
  logic           [            1:0] base_half_ctx_q;
  logic                             mono_q;  // last granted frame is 4:0:0

  stream_state_e                    luma_state_n;
  stream_state_e                    chroma_state_n;
  logic                             frame_open_n;
  logic                             frame_ctx_n;
  logic                             frame_tag_n;
  logic                             base_half_n;
  logic                             next_half_n;
  logic           [    PIXEL_W-1:0] luma_line_n;
  logic           [    PIXEL_W-1:0] chroma_line_n;
  logic           [  CTU_ROW_W-1:0] rows_ready_n;
  logic                             chroma_want_n;
  logic           [     LEAD_W-1:0] lead_timer_n;
  logic           [     LEAD_W-1:0] held_lines_n;
  logic           [     LEAD_W-1:0] paired_lines_n;
  logic                             late_line_n;
  held_tag_t      [CHROMA_LEAD-1:0] held_tag_n;
  logic           [   NO_SOF_W-1:0] no_sof_wait_n;
  half_t          [            1:0] half_n;
  logic           [            1:0] base_half_ctx_n;
  logic                             mono_n;

  // Only the geometry fields of the frame context are read.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t                   frame_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [  CTU_ROW_W-1:0] luma_row;
  logic           [  CTU_ROW_W-1:0] chroma_row;
  logic           [    PIXEL_W-1:0] luma_line_next;
  logic                             luma_last_line;
  logic                             chroma_last_line;
  logic           [  CTU_ROW_W-1:0] rows_ready_next;
  logic                             rows_last;
  logic                             chroma_discard;
  logic                             row_ready;
  logic                             row_ready_ctx;
  logic           [  CTU_ROW_W-1:0] row_ready_index;
  logic           [            1:0] close_count;
  close_t         [            1:0] close_record;
  bly_events_t                      events;
  bly_events_t                      chroma_events;
  logic           [   NO_SOF_W-1:0] no_sof_add;
  logic           [     NO_SOF_W:0] no_sof_total;

  // Claims the half of a row for a write, or reports an overrun when it holds another row.
  function automatic logic claim_half(input half_t half, input logic frame_tag,
                                      input logic [CTU_ROW_W-1:0] row, input logic chroma_420,
                                      output half_t claimed);
    claimed = half;
    if (half.state == HALF_FREE) begin
      claimed.state       = HALF_FILLING;
      claimed.frame_tag   = frame_tag;
      claimed.row         = row;
      claimed.luma_done   = 1'b0;
      claimed.chroma_done = ~chroma_420;
      return 1'b1;
    end
    return (half.state == HALF_FILLING) && (half.frame_tag == frame_tag) && (half.row == row);
  endfunction

  // The last chroma line of a frame is (h - 1) / 2. It is matched against the height itself, so no
  // subtraction sits on the path from the frame context port.
  function automatic logic is_last_chroma_line(input logic [PIXEL_W-1:0] line,
                                               input logic [PIXEL_W-1:0] height);
    logic [PIXEL_W-2:0] line_next;
    line_next = line[PIXEL_W-2:0] + 1'b1;
    return !line[PIXEL_W-1] && (height == {line[PIXEL_W-2:0], 1'b1} || height == {line_next, 1'b0});
  endfunction

  // Lines of the lead window that a drop counts, queued or not.
  function automatic logic [NO_SOF_W-1:0] lead_lines(
      input logic [LEAD_W-1:0] held, input logic [LEAD_W-1:0] paired, input logic late);
    return NO_SOF_W'(held - paired) + NO_SOF_W'(late);
  endfunction

  // SINK CONTROL IN S1
  logic                     luma_accept_s1;
  logic                     luma_half_s1;
  logic       [        3:0] luma_line_s1;
  logic                     chroma_accept_s1;
  logic                     chroma_half_s1;
  logic       [        2:0] chroma_line_s1;
  logic       [PIXEL_W-1:0] frame_width_s1;
  bly_depth_e               frame_depth_s1;
  logic       [PIXEL_W-1:0] chroma_width_s1;
  bly_depth_e               chroma_depth_s1;
  logic                     chroma_reclip_s1;
  logic                     chroma_hold_s1;
  logic       [ SLOT_W-1:0] chroma_hold_slot_s1;
  logic                     chroma_release_s1;
  logic                     chroma_release_half_s1;
  logic       [        2:0] chroma_release_line_s1;

  half_t                    claimed_half;
  logic                     claim_ok;

  always_comb begin
    luma_state_n     = luma_state_q;
    chroma_state_n   = chroma_state_q;
    frame_open_n     = frame_open_q;
    frame_ctx_n      = frame_ctx_q;
    frame_tag_n      = frame_tag_q;
    base_half_n      = base_half_q;
    next_half_n      = next_half_q;
    luma_line_n      = luma_line_q;
    chroma_line_n    = chroma_line_q;
    rows_ready_n     = rows_ready_q;
    chroma_want_n    = chroma_want_q;
    lead_timer_n     = lead_timer_q;
    held_lines_n     = held_lines_q;
    paired_lines_n   = paired_lines_q;
    late_line_n      = late_line_q;
    held_tag_n       = held_tag_q;
    no_sof_add       = '0;
    half_n           = half_q;
    base_half_ctx_n  = base_half_ctx_q;
    mono_n           = mono_q;
    events           = '0;
    chroma_events    = '0;
    close_count      = '0;
    close_record     = '0;
    luma_accept_s1   = 1'b0;
    chroma_accept_s1 = 1'b0;
    chroma_reclip_s1 = 1'b0;
    chroma_hold_s1   = 1'b0;
    row_ready        = 1'b0;
    row_ready_ctx    = frame_ctx_q;
    row_ready_index  = '0;

    // HALF RELEASE BY FETCH
    if (fetch_input_release) half_n[fetch_input_release_half].state = HALF_FREE;

    // CHROMA LEAD WINDOW
    // Lines of a window that runs out are dropped from the queue and counted.
    chroma_discard = mono_n;
    if (chroma_state_n == STREAM_PENDING) begin
      if (lead_timer_n == '0) begin
        chroma_state_n = STREAM_IDLE;
        if (!chroma_discard) begin
          no_sof_add = no_sof_add + lead_lines(held_lines_n, paired_lines_n, late_line_n);
        end
        held_lines_n = paired_lines_n;
        late_line_n  = 1'b0;
      end else begin
        lead_timer_n = lead_timer_n - LEAD_W'(1);
      end
    end

    // LUMA START OF FRAME
    events.config_error    = sof_config_error_s1;
    events.no_free_context = sof_no_free_s1;
    if (luma_valid_s1 && luma_first_s1) begin
      if (frame_open_n) begin
        events.frame_short = 1'b1;
        close_record[close_count] = '{ctx: frame_ctx_n, rows: rows_ready_n};
        close_count = close_count + 2'd1;
        for (int half = 0; half < 2; half++) begin
          if (half_n[half].state == HALF_FILLING) half_n[half].state = HALF_FREE;
        end
        frame_open_n = 1'b0;
      end
      if (chroma_state_n != STREAM_PENDING) chroma_state_n = STREAM_IDLE;
      chroma_want_n = 1'b0;
      luma_state_n  = STREAM_IDLE;
      if (sof_grant_s1) begin
        frame_open_n                = 1'b1;
        frame_ctx_n                 = sof_ctx_s1;
        frame_tag_n                 = ~frame_tag_q;
        base_half_n                 = next_half_n;
        base_half_ctx_n[sof_ctx_s1] = next_half_n;
        luma_state_n                = STREAM_ACTIVE;
        luma_line_n                 = '0;
        chroma_line_n               = '0;
        rows_ready_n                = '0;
        mono_n                      = ~reg_input_bank.chroma_420;
        if (!reg_input_bank.chroma_420) begin
          chroma_state_n = STREAM_IDLE;
          held_lines_n   = paired_lines_n;
        end else if (chroma_state_n == STREAM_PENDING) begin
          chroma_state_n   = STREAM_ACTIVE;
          chroma_reclip_s1 = 1'b1;

          // Lines held in the window
          // They become lines 0 and on of the frame, all in its first half. The height is at
          // least 16, so none of them completes the row or the frame. If the half cannot be
          // claimed, the luma beat of this cycle overruns on the same half.
          if (held_lines_n != paired_lines_n) begin
            if (claim_half(half_n[base_half_n], frame_tag_n, '0, 1'b1, claimed_half)) begin
              half_n[base_half_n] = claimed_half;
              for (int entry = 0; entry < CHROMA_LEAD; entry++) begin
                if (LEAD_W'(entry) >= paired_lines_n) held_tag_n[entry].half = base_half_n;
              end
              chroma_line_n  = PIXEL_W'(held_lines_n - paired_lines_n);
              paired_lines_n = held_lines_n;
            end else begin
              no_sof_add     = no_sof_add + NO_SOF_W'(held_lines_n - paired_lines_n);
              held_lines_n   = paired_lines_n;
              chroma_state_n = STREAM_IDLE;
            end
          end
        end else begin
          chroma_want_n = 1'b1;
        end
      end
    end

    // The entry of a frame granted in s1 is written at the end of the cycle, so its geometry comes
    // from the bank that the frame contexts latch then.
    frame_cfg = ctrl_all_frame_ctx[frame_ctx_n];
    if (sof_open_s1) begin
      frame_cfg.width      = reg_input_bank.width;
      frame_cfg.height     = reg_input_bank.height;
      frame_cfg.depth      = reg_input_bank.depth;
      frame_cfg.chroma_420 = reg_input_bank.chroma_420;
      frame_cfg.ctu_rows   = CTU_ROW_W'(ctu_count(reg_input_bank.height));
    end

    // LUMA BEAT
    luma_row     = luma_line_n[PIXEL_W-1:4];
    luma_half_s1 = base_half_n ^ luma_row[0];
    luma_line_s1 = luma_line_n[3:0];
    claimed_half = half_n[luma_half_s1];
    claim_ok     = 1'b0;
    if (luma_valid_s1 && luma_state_n == STREAM_ACTIVE) begin
      claim_ok = claim_half(half_n[luma_half_s1], frame_tag_n, luma_row, frame_cfg.chroma_420,
                            claimed_half);
      if (claim_ok) begin
        half_n[luma_half_s1] = claimed_half;
        luma_accept_s1 = 1'b1;
      end else begin
        events.overrun            = 1'b1;
        events.frame_short        = 1'b1;
        close_record[close_count] = '{ctx: frame_ctx_n, rows: rows_ready_n};
        close_count               = close_count + 2'd1;
        for (int half = 0; half < 2; half++) begin
          if (half_n[half].state == HALF_FILLING) half_n[half].state = HALF_FREE;
        end
        frame_open_n  = 1'b0;
        luma_state_n  = STREAM_IDLE;
        chroma_want_n = 1'b0;
        if (chroma_state_n != STREAM_PENDING) chroma_state_n = STREAM_IDLE;
      end
    end

    // LUMA LINE END
    // The next line number is compared with the height, to keep the subtraction off the port path.
    luma_line_next = luma_line_n + PIXEL_W'(1);
    luma_last_line = (luma_line_next == frame_cfg.height);
    if (luma_valid_s1 && luma_last_s1) begin
      if (luma_accept_s1) begin
        if (luma_line_n[3:0] == 4'(CTU_SIZE - 1) || luma_last_line) begin
          half_n[luma_half_s1].luma_done = 1'b1;

          // A chroma marker after the first luma row belongs to the next frame.
          chroma_want_n = 1'b0;
        end
        if (luma_last_line) luma_state_n = STREAM_TAIL;
        luma_line_n = luma_line_next;
      end else if (luma_state_n == STREAM_TAIL) begin
        events.frame_long_line = 1'b1;
      end else begin
        events.beat_without_sof = 1'b1;
      end
    end

    // CHROMA START OF FRAME
    if (chroma_valid_s1 && chroma_first_s1) begin
      if (chroma_want_n) begin
        chroma_state_n = STREAM_ACTIVE;
        chroma_line_n  = '0;
        chroma_want_n  = 1'b0;
      end else begin
        chroma_state_n = STREAM_PENDING;
        lead_timer_n   = LEAD_W'(CHROMA_LEAD);
        if (!mono_n) begin
          no_sof_add = no_sof_add + lead_lines(held_lines_n, paired_lines_n, late_line_n);
        end
        held_lines_n = paired_lines_n;
        late_line_n  = 1'b0;
      end
    end

    // HELD LINE RELEASE
    // The sink writes the head of its queue in every cycle in which it belongs to a frame.
    chroma_release_s1      = (paired_lines_n != '0);
    chroma_release_half_s1 = held_tag_n[0].half;
    chroma_release_line_s1 = held_tag_n[0].line;
    if (chroma_release_s1) begin
      for (int entry = 0; entry < CHROMA_LEAD - 1; entry++) held_tag_n[entry] = held_tag_n[entry+1];
      held_lines_n   = held_lines_n - LEAD_W'(1);
      paired_lines_n = paired_lines_n - LEAD_W'(1);
    end
    chroma_hold_slot_s1 = SLOT_W'(held_lines_n);

    // CHROMA BEAT
    // Beats inside the lead window are packed but never end a word, so the half they belong
    // to is only claimed once the pairing is known. A line that ends in the window is queued in
    // the sink until then. A line that ends in the last cycle of the window can no longer pair,
    // because a luma marker of the same cycle has already been handled, so it is only counted.
    chroma_row          = chroma_line_n[CTU_ROW_W+2:3];
    chroma_half_s1      = base_half_n ^ chroma_row[0];
    chroma_line_s1      = chroma_line_n[2:0];
    chroma_last_line    = is_last_chroma_line(chroma_line_n, frame_cfg.height);
    chroma_discard      = mono_n;
    if (chroma_valid_s1 && chroma_state_n == STREAM_PENDING) begin
      if (chroma_last_s1) begin
        if (lead_timer_n != '0) begin
          chroma_accept_s1 = 1'b1;
          chroma_hold_s1 = 1'b1;
          held_tag_n[chroma_hold_slot_s1] = '{
              half: 1'b0,
              line: 3'(held_lines_n - paired_lines_n)
          };
          held_lines_n = held_lines_n + LEAD_W'(1);
        end else begin
          late_line_n = 1'b1;
        end
      end else begin
        chroma_accept_s1 = 1'b1;
      end
    end else begin
      if (chroma_valid_s1 && chroma_state_n == STREAM_ACTIVE) begin
        claim_ok = claim_half(half_n[chroma_half_s1], frame_tag_n, chroma_row, 1'b1, claimed_half);
        if (claim_ok) begin
          half_n[chroma_half_s1] = claimed_half;
          chroma_accept_s1 = 1'b1;
        end else begin
          chroma_events.overrun     = 1'b1;
          chroma_events.frame_short = 1'b1;
          close_record[close_count] = '{ctx: frame_ctx_n, rows: rows_ready_n};
          close_count               = close_count + 2'd1;
          for (int half = 0; half < 2; half++) begin
            if (half_n[half].state == HALF_FILLING) half_n[half].state = HALF_FREE;
          end
          frame_open_n   = 1'b0;
          luma_state_n   = STREAM_IDLE;
          chroma_state_n = STREAM_IDLE;
        end
      end

      // CHROMA LINE END
      // A line that ends while others wait joins them, so lines reach the row buffer in order.
      if (chroma_valid_s1 && chroma_last_s1) begin
        if (chroma_accept_s1) begin
          if (held_lines_n != '0 || chroma_release_s1) begin
            chroma_hold_s1 = 1'b1;
            held_tag_n[chroma_hold_slot_s1] = '{half: chroma_half_s1, line: chroma_line_s1};
            held_lines_n = held_lines_n + LEAD_W'(1);
            paired_lines_n = paired_lines_n + LEAD_W'(1);
          end
          if (chroma_line_n[2:0] == 3'(CTU_CHROMA_SIZE - 1) || chroma_last_line) begin
            half_n[chroma_half_s1].chroma_done = 1'b1;
          end
          if (chroma_last_line) chroma_state_n = STREAM_TAIL;
          chroma_line_n = chroma_line_n + PIXEL_W'(1);
        end else if (chroma_state_n == STREAM_TAIL) begin
          chroma_events.frame_long_line = 1'b1;
        end else if (!chroma_discard) begin
          no_sof_add = no_sof_add + NO_SOF_W'(1);
        end
      end
    end

    // ROW COMPLETION
    // Rows complete in order and at most one per cycle, because each stream ends one line per
    // cycle and a row needs its luma lines, which come after those of the row before. The row
    // count is therefore compared one ahead, in parallel with the completion.
    rows_ready_next = rows_ready_n + CTU_ROW_W'(1);
    rows_last       = (rows_ready_next == frame_cfg.ctu_rows);
    for (int half = 0; half < 2; half++) begin
      if (half_n[half].state == HALF_FILLING && half_n[half].luma_done &&
          half_n[half].chroma_done) begin
        half_n[half].state = HALF_READY;
        row_ready          = 1'b1;
        row_ready_ctx      = frame_ctx_n;
        row_ready_index    = half_n[half].row;
        next_half_n        = ~1'(half);
        rows_ready_n       = rows_ready_next;
      end
    end

    if (row_ready && rows_last) begin
      frame_open_n = 1'b0;
      close_record[close_count] = '{ctx: frame_ctx_n, rows: rows_ready_n};
      close_count = close_count + 2'd1;
    end

    // Lines are not counted while the encoder is disabled, when no frame is expected. Chroma
    // lines dropped together from the queue are sent one per cycle.
    events.beat_without_sof = events.beat_without_sof & ctrl_core_enable;
    no_sof_total = {1'b0, no_sof_wait_q};
    if (ctrl_core_enable) no_sof_total = no_sof_total + {1'b0, no_sof_add};
    chroma_events.beat_without_sof = (no_sof_total != '0);
    no_sof_wait_n = NO_SOF_W'(no_sof_total - {{NO_SOF_W{1'b0}}, chroma_events.beat_without_sof});
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      luma_state_q    <= STREAM_IDLE;
      chroma_state_q  <= STREAM_IDLE;
      frame_open_q    <= 1'b0;
      frame_ctx_q     <= 1'b0;
      frame_tag_q     <= 1'b0;
      base_half_q     <= 1'b0;
      next_half_q     <= 1'b0;
      luma_line_q     <= '0;
      chroma_line_q   <= '0;
      rows_ready_q    <= '0;
      chroma_want_q   <= 1'b0;
      lead_timer_q    <= '0;
      held_lines_q    <= '0;
      paired_lines_q  <= '0;
      late_line_q     <= 1'b0;
      held_tag_q      <= '0;
      no_sof_wait_q   <= '0;
      half_q          <= '0;
      base_half_ctx_q <= '0;
      mono_q          <= 1'b0;
    end else begin
      luma_state_q    <= luma_state_n;
      chroma_state_q  <= chroma_state_n;
      frame_open_q    <= frame_open_n;
      frame_ctx_q     <= frame_ctx_n;
      frame_tag_q     <= frame_tag_n;
      base_half_q     <= base_half_n;
      next_half_q     <= next_half_n;
      luma_line_q     <= luma_line_n;
      chroma_line_q   <= chroma_line_n;
      rows_ready_q    <= rows_ready_n;
      chroma_want_q   <= chroma_want_n;
      lead_timer_q    <= lead_timer_n;
      held_lines_q    <= held_lines_n;
      paired_lines_q  <= paired_lines_n;
      late_line_q     <= late_line_n;
      held_tag_q      <= held_tag_n;
      no_sof_wait_q   <= no_sof_wait_n;
      half_q          <= half_n;
      base_half_ctx_q <= base_half_ctx_n;
      mono_q          <= mono_n;
    end
  end

  // SINK CONTROL
  assign frame_width_s1 = frame_cfg.width;
  assign frame_depth_s1 = frame_cfg.depth;

  // Inside the lead window the chroma frame is not known yet, so its beats are all kept.
  assign chroma_width_s1 = (chroma_state_n == STREAM_PENDING) ? PIXEL_W'(MAX_WIDTH_LIMIT) :
                                                               frame_cfg.width;
  assign chroma_depth_s1 = (chroma_state_n == STREAM_PENDING) ? DEPTH_12 : frame_cfg.depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      luma_accept_s2 <= 1'b0;
      chroma_accept_s2 <= 1'b0;
      chroma_reclip_s2 <= 1'b0;
      chroma_hold_s2 <= 1'b0;
      chroma_release_s2 <= 1'b0;
    end else begin
      luma_accept_s2 <= luma_accept_s1;
      chroma_accept_s2 <= chroma_accept_s1;
      chroma_reclip_s2 <= chroma_reclip_s1;
      chroma_hold_s2 <= chroma_hold_s1;
      chroma_release_s2 <= chroma_release_s1;
    end
  end

  always_ff @(posedge clk) begin
    luma_half_s2    <= luma_half_s1;
    luma_line_s2    <= luma_line_s1;
    luma_width_s2   <= frame_width_s1;
    luma_depth_s2   <= frame_depth_s1;
    chroma_half_s2  <= chroma_half_s1;
    chroma_hold_slot_s2 <= chroma_hold_slot_s1;
    chroma_release_half_s2 <= chroma_release_half_s1;
    chroma_release_line_s2 <= chroma_release_line_s1;
    chroma_line_s2  <= chroma_line_s1;
    chroma_width_s2 <= chroma_width_s1;
    chroma_depth_s2 <= chroma_depth_s1;
  end

  // FETCH VIEW
  assign input_fetch_base_half = base_half_ctx_q;
  for (genvar half = 0; half < 2; half++) begin : g_half_ready
    assign input_half_ready[half] = (half_q[half].state == HALF_READY);
  end

  // ROW READY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_seq_row_ready <= 1'b0;
      input_seq_row       <= '0;
      input_seq_row_ctx   <= 1'b0;
      frame_events        <= '0;
      frame_chroma_events <= '0;
    end else begin
      input_seq_row_ready <= row_ready;
      input_seq_row       <= row_ready_index;
      input_seq_row_ctx   <= row_ready_ctx;
      frame_events        <= events;
      frame_chroma_events <= chroma_events;
    end
  end

  // FRAME CLOSE QUEUE
  // Two closes can meet in one cycle when a cut frame is followed by a granted frame whose
  // first beat overruns. Every record belongs to a granted frame and the two contexts are not
  // reused before their close is seen, so two entries never overflow.
  close_t [1:0] close_queue_q;
  logic   [1:0] close_valid_q;
  close_t [1:0] close_queue_n;
  logic   [1:0] close_valid_n;

  // The sequencer sees a frame opened one edge after its grant in s1. A frame that its own
  // start-of-frame beat overruns is closed in that same s1, so its close waits one cycle at the
  // head of the queue to reach the sequencer after the open.
  logic granted_q;
  logic granted_ctx_q;
  logic close_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q     <= 1'b0;
      granted_ctx_q <= 1'b0;
    end else begin
      granted_q     <= sof_grant_s1;
      granted_ctx_q <= sof_ctx_s1;
    end
  end

  assign close_hold = granted_q && (close_queue_q[0].ctx == granted_ctx_q);

  always_comb begin
    close_queue_n = close_queue_q;
    close_valid_n = close_valid_q;
    if (close_valid_n[0] && !close_hold) begin
      close_queue_n[0] = close_queue_n[1];
      close_valid_n    = {1'b0, close_valid_n[1]};
    end
    for (int index = 0; index < 2; index++) begin
      if (index < int'(close_count)) begin
        if (!close_valid_n[0]) begin
          close_queue_n[0] = close_record[index];
          close_valid_n[0] = 1'b1;
        end else begin
          close_queue_n[1] = close_record[index];
          close_valid_n[1] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_queue_q <= '0;
      close_valid_q <= '0;
    end else begin
      close_queue_q <= close_queue_n;
      close_valid_q <= close_valid_n;
    end
  end

  assign input_seq_frame_close = close_valid_q[0] && !close_hold;
  assign input_seq_frame_ctx   = close_queue_q[0].ctx;
  assign input_seq_frame_rows  = close_queue_q[0].rows;

endmodule
