// Fetch stage: sends one CTU from the row buffer to the CTU buffer copies with edge padding.
module bly_fetch
  import bly_pkg::*;
#(
    parameter  int MAX_WIDTH     = 3840,
    localparam int WORD_W        = 16 * SAMPLE_W,
    localparam int WORD_ADDR_W   = $clog2(MAX_WIDTH / CTU_SIZE),
    localparam int LUMA_ADDR_W   = 4 + WORD_ADDR_W,
    localparam int CHROMA_ADDR_W = 3 + WORD_ADDR_W
) (
    input logic clk,
    input logic rst_n,

    input bly_slot_t            seq_fetch_slot,
    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input logic           [1:0] input_fetch_base_half,

    // ROW BUFFER
    output logic                     fetch_rowbuf_read_half,
    output logic                     fetch_rowbuf_luma_read,
    output logic [  LUMA_ADDR_W-1:0] fetch_rowbuf_luma_address,
    output logic                     fetch_rowbuf_chroma_read,
    output logic [CHROMA_ADDR_W-1:0] fetch_rowbuf_chroma_address,
    input  logic [       WORD_W-1:0] rowbuf_fetch_luma_data,
    input  logic [       WORD_W-1:0] rowbuf_fetch_chroma_data,
    input  logic [      PIXEL_W-1:0] rowbuf_fetch_luma_length,
    input  logic [     SAMPLE_W-1:0] rowbuf_fetch_luma_last,
    input  logic [      PIXEL_W-1:0] rowbuf_fetch_chroma_length,
    input  logic [   2*SAMPLE_W-1:0] rowbuf_fetch_chroma_last,

    // HALF RELEASE
    output logic fetch_input_release,
    output logic fetch_input_release_half,

    // STAGE COPIES
    output logic         fetch_stage_row_valid,
    output bly_ctu_row_t fetch_stage_row
);

  // SCHEDULE
  localparam logic [SLOT_COUNT_W-1:0] LUMA_FIRST_COUNT = SLOT_COUNT_W'(1);
  localparam logic [SLOT_COUNT_W-1:0] LUMA_LAST_COUNT = SLOT_COUNT_W'(CTU_SIZE);
  // Chroma lines follow the luma lines, because a stage copy takes one row per cycle.
  localparam logic [SLOT_COUNT_W-1:0] CHROMA_FIRST_COUNT = SLOT_COUNT_W'(CTU_SIZE + 1);
  localparam logic [SLOT_COUNT_W-1:0] CHROMA_LAST_COUNT = SLOT_COUNT_W'(CTU_SIZE + CTU_CHROMA_SIZE);
  localparam logic [SLOT_COUNT_W-1:0] RELEASE_COUNT = SLOT_COUNT_W'(28);

  // Only some fields of the token and the frame context are read.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_token_t                        token;
  bly_frame_ctx_t                    frame_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [SLOT_COUNT_W-1:0] count;

  assign token     = seq_fetch_slot.token;
  assign count     = seq_fetch_slot.count;
  assign frame_cfg = ctrl_all_frame_ctx[token.ctx];

  // SLOT SETUP
  logic       half_q;
  logic [3:0] luma_last_line_q;
  logic [2:0] chroma_last_line_q;
  logic [3:0] height_last;

  assign height_last = 4'(frame_cfg.height - PIXEL_W'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_q             <= 1'b0;
      luma_last_line_q   <= '0;
      chroma_last_line_q <= '0;
    end else if (seq_fetch_slot.start) begin
      half_q             <= input_fetch_base_half[token.ctx] ^ token.row[0];
      luma_last_line_q   <= token.last_row ? height_last[3:0] : 4'(CTU_SIZE - 1);
      chroma_last_line_q <= token.last_row ? height_last[3:1] : 3'(CTU_CHROMA_SIZE - 1);
    end
  end

  // READ ISSUE
  logic       luma_issue;
  logic       chroma_issue;
  logic [3:0] luma_line;
  logic [2:0] chroma_line;
  logic [3:0] luma_source;
  logic [2:0] chroma_source;

  assign luma_issue = seq_fetch_slot.busy && count >= LUMA_FIRST_COUNT && count <= LUMA_LAST_COUNT;
  assign chroma_issue  = seq_fetch_slot.busy && count >= CHROMA_FIRST_COUNT &&
                         count <= CHROMA_LAST_COUNT;
  assign luma_line = 4'(count - LUMA_FIRST_COUNT);
  assign chroma_line = 3'(count - CHROMA_FIRST_COUNT);
  assign luma_source = (luma_line > luma_last_line_q) ? luma_last_line_q : luma_line;
  assign chroma_source = (chroma_line > chroma_last_line_q) ? chroma_last_line_q : chroma_line;

  assign fetch_rowbuf_read_half = half_q;
  assign fetch_rowbuf_luma_read = luma_issue;
  assign fetch_rowbuf_luma_address = {luma_source, token.col[WORD_ADDR_W-1:0]};
  assign fetch_rowbuf_chroma_read = chroma_issue;
  assign fetch_rowbuf_chroma_address = {chroma_source, token.col[WORD_ADDR_W-1:0]};

  // VALID LANES
  // Lanes at or past the stored length of the source line take its last sample. The count is
  // clamped to 0..16 so a line that ends before this CTU repeats its last sample throughout.
  function automatic logic [4:0] valid_lanes(input logic [PIXEL_W-1:0] length,
                                             input logic [CTU_COL_W-1:0] col, input int shift);
    logic [PIXEL_W:0] start;
    logic [PIXEL_W:0] remaining;
    start     = (PIXEL_W + 1)'(col) << shift;
    remaining = {1'b0, length} - start;
    if (remaining[PIXEL_W]) return 5'd0;
    if (remaining > (PIXEL_W + 1)'(CTU_SIZE)) return 5'(CTU_SIZE);
    return remaining[4:0];
  endfunction

  // PIPELINE
  // The line records come out of the row buffer with the words, in the cycle after the read.
  logic                         luma_valid_p1;
  logic                         luma_valid_p2;
  logic        [           3:0] luma_line_p1;
  logic        [           3:0] luma_line_p2;
  logic        [           4:0] luma_lanes_p2;
  bly_sample_t                  luma_last_p2;
  logic        [    WORD_W-1:0] luma_data_p2;
  logic                         chroma_valid_p1;
  logic                         chroma_valid_p2;
  logic        [           2:0] chroma_line_p1;
  logic        [           2:0] chroma_line_p2;
  logic        [           4:0] chroma_lanes_p2;
  logic        [2*SAMPLE_W-1:0] chroma_last_p2;
  logic        [    WORD_W-1:0] chroma_data_p2;
  logic        [ CTU_COL_W-1:0] col_p1;
  logic        [           1:0] entry_p1;
  logic        [           1:0] entry_p2;
  logic                         first_col_p1;
  logic                         first_col_p2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      luma_valid_p1   <= 1'b0;
      luma_valid_p2   <= 1'b0;
      chroma_valid_p1 <= 1'b0;
      chroma_valid_p2 <= 1'b0;
    end else begin
      luma_valid_p1   <= luma_issue;
      luma_valid_p2   <= luma_valid_p1;
      chroma_valid_p1 <= chroma_issue;
      chroma_valid_p2 <= chroma_valid_p1;
    end
  end

  always_ff @(posedge clk) begin
    if (luma_issue || chroma_issue) begin
      col_p1       <= token.col;
      entry_p1     <= token.ctu_buf;
      first_col_p1 <= token.first_col;
    end
    if (luma_issue) luma_line_p1 <= luma_line;
    if (chroma_issue) chroma_line_p1 <= chroma_line;
    if (luma_valid_p1 || chroma_valid_p1) begin
      entry_p2     <= entry_p1;
      first_col_p2 <= first_col_p1;
    end
    if (luma_valid_p1) begin
      luma_line_p2  <= luma_line_p1;
      luma_lanes_p2 <= valid_lanes(rowbuf_fetch_luma_length, col_p1, 4);
      luma_last_p2  <= rowbuf_fetch_luma_last;
      luma_data_p2  <= rowbuf_fetch_luma_data;
    end
    if (chroma_valid_p1) begin
      chroma_line_p2  <= chroma_line_p1;
      chroma_lanes_p2 <= valid_lanes(rowbuf_fetch_chroma_length, col_p1, 3);
      chroma_last_p2  <= rowbuf_fetch_chroma_last;
      chroma_data_p2  <= rowbuf_fetch_chroma_data;
    end
  end

  // EDGE REPLICATION
  bly_sample_t [       CTU_SIZE-1:0] luma_line_samples;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] cb_line_samples;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] cr_line_samples;

  always_comb begin
    for (int lane = 0; lane < CTU_SIZE; lane++) begin
      luma_line_samples[lane] = (5'(lane) < luma_lanes_p2) ?
          luma_data_p2[lane*SAMPLE_W+:SAMPLE_W] : luma_last_p2;
    end
    for (int lane = 0; lane < CTU_CHROMA_SIZE; lane++) begin
      cb_line_samples[lane] = (5'(lane) < chroma_lanes_p2) ?
          chroma_data_p2[lane*2*SAMPLE_W+:SAMPLE_W] : chroma_last_p2[SAMPLE_W-1:0];
      cr_line_samples[lane] = (5'(lane) < chroma_lanes_p2) ?
          chroma_data_p2[lane*2*SAMPLE_W+SAMPLE_W+:SAMPLE_W] :
          chroma_last_p2[2*SAMPLE_W-1:SAMPLE_W];
    end
  end

  // LEFT COLUMN
  // Every slot writes its lines in order, so the right column of the previous CTU is a delay line
  // of one slot: the sample leaving it belongs to the line being written.
  bly_sample_t [       CTU_SIZE-1:0] right_luma_q;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] right_cb_q;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] right_cr_q;

  always_ff @(posedge clk) begin
    if (luma_valid_p2) right_luma_q <= {luma_line_samples[CTU_SIZE-1], right_luma_q[CTU_SIZE-1:1]};
    if (chroma_valid_p2) begin
      right_cb_q <= {cb_line_samples[CTU_CHROMA_SIZE-1], right_cb_q[CTU_CHROMA_SIZE-1:1]};
      right_cr_q <= {cr_line_samples[CTU_CHROMA_SIZE-1], right_cr_q[CTU_CHROMA_SIZE-1:1]};
    end
  end

  // LEFT SAMPLES
  bly_sample_t luma_left;
  bly_sample_t cb_left;
  bly_sample_t cr_left;

  assign luma_left = first_col_p2 ? luma_line_samples[0] : right_luma_q[0];
  assign cb_left   = first_col_p2 ? cb_line_samples[0] : right_cb_q[0];
  assign cr_left   = first_col_p2 ? cr_line_samples[0] : right_cr_q[0];

  // STAGE COPY WRITE
  always_comb begin
    fetch_stage_row_valid = luma_valid_p2 | chroma_valid_p2;
    fetch_stage_row.entry = entry_p2;
    if (chroma_valid_p2) begin
      fetch_stage_row.row     = PLANE_ROW_W'(PLANE_CHROMA_ROW) + PLANE_ROW_W'(chroma_line_p2);
      fetch_stage_row.samples = {cr_line_samples, cb_line_samples};
      fetch_stage_row.left    = {cr_left, cb_left};
    end else begin
      fetch_stage_row.row     = PLANE_ROW_W'(luma_line_p2);
      fetch_stage_row.samples = luma_line_samples;
      fetch_stage_row.left    = {SAMPLE_W'(0), luma_left};
    end
  end

  // HALF RELEASE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_input_release      <= 1'b0;
      fetch_input_release_half <= 1'b0;
    end else begin
      fetch_input_release      <= seq_fetch_slot.busy && token.last_col &&
                                  (count == RELEASE_COUNT - SLOT_COUNT_W'(1));
      fetch_input_release_half <= half_q;
    end
  end

endmodule
