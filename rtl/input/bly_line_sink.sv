// AXI4-Stream pixel sink that checks line length and packs beats into row buffer words.
module bly_line_sink
  import bly_pkg::*;
#(
    parameter  int MAX_WIDTH   = 3840,
    parameter  bit CHROMA      = 1'b0,
    // lines the queue holds, and pairs per held line
    parameter  int HELD_LINES  = 4,
    localparam int WORD_BEATS  = 8,
    localparam int WORD_W      = WORD_BEATS * 2 * SAMPLE_W,
    localparam int WORD_ADDR_W = $clog2(MAX_WIDTH / CTU_SIZE),
    localparam int LINE_W      = CHROMA ? 3 : 4,
    localparam int ADDR_W      = LINE_W + WORD_ADDR_W,
    localparam int BEAT_W      = PIXEL_W,
    localparam int SLOT_W      = $clog2(HELD_LINES),
    localparam int COUNT_W     = $clog2(HELD_LINES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,
    input logic rst_warn_next,

    // STREAM PORT
    input  logic                   s_tvalid,
    output logic                   s_tready,
    // Bits 15:12 of each lane are not part of the sample.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [2*IN_LANE_W-1:0] s_tdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_tlast,
    input  logic                   s_tuser,
    output logic                   port_first_accept, // marked beat accepted this cycle

    // BEAT IN STAGE S1
    output logic beat_valid_s1,
    output logic beat_first_s1,
    output logic beat_last_s1,

    // LINE CONTROL FOR THE BEAT IN S2
    input logic                     line_accept_s2,
    input logic                     line_half_s2,
    input logic       [ LINE_W-1:0] line_index_s2,
    input logic       [PIXEL_W-1:0] line_width_s2,
    input bly_depth_e               line_depth_s2,
    input logic                     line_reclip_s2,        // clip the packed beats to the new depth
    input logic                     line_hold_s2,          // queue the line ending in s2
    input logic       [ SLOT_W-1:0] line_hold_slot_s2,
    input logic                     line_release_s2,       // write the line at the queue head
    input logic                     line_release_half_s2,
    input logic       [ LINE_W-1:0] line_release_index_s2,

    // ROW BUFFER WRITE
    output logic              sink_rowbuf_write_valid_s3,
    output logic              sink_rowbuf_write_half_s3,
    output logic [ADDR_W-1:0] sink_rowbuf_write_address_s3,
    output logic [WORD_W-1:0] sink_rowbuf_write_data_s3,

    // LINE END
    output logic                  sink_rowbuf_line_end_s3,
    output logic                  sink_rowbuf_line_half_s3,
    output logic [    LINE_W-1:0] sink_rowbuf_line_index_s3,
    output logic [   PIXEL_W-1:0] sink_rowbuf_line_length_s3,
    output logic [2*SAMPLE_W-1:0] sink_rowbuf_line_last_s3,
    output logic                  sink_ctrl_line_short_s3,
    output logic                  sink_ctrl_line_long_s3
);

  // PORT CAPTURE
  logic                  port_ready_q;
  logic                  port_accept;
  logic [2*SAMPLE_W-1:0] port_samples;
  logic [2*SAMPLE_W-1:0] beat_data_s1;

  // tready is a flop loaded from the look-ahead of the warning, so it falls with the warning cycle
  // and no path runs from the synchronizer to the port. The warning itself changes nothing here,
  // because the reset follows it, but its gate keeps the path from the port above the flop's hold
  // time at the slow corner.
  assign s_tready          = port_ready_q;
  assign port_accept       = s_tvalid & s_tready;
  assign port_first_accept = port_accept & s_tuser;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_ready_q  <= 1'b0;
      beat_valid_s1 <= 1'b0;
      beat_first_s1 <= 1'b0;
      beat_last_s1  <= 1'b0;
    end else begin
      port_ready_q  <= ~(rst_warn_next | rst_warn);
      beat_valid_s1 <= port_accept;
      beat_first_s1 <= port_accept & s_tuser;
      beat_last_s1  <= port_accept & s_tlast;
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assign port_samples[lane*SAMPLE_W+:SAMPLE_W] = s_tdata[lane*IN_LANE_W+:SAMPLE_W];
  end

  always_ff @(posedge clk) begin
    if (port_accept) beat_data_s1 <= port_samples;
  end

  // The frame decision for a beat is taken in s1 and registered, so the beat is packed in s2.
  logic                  beat_valid_s2;
  logic                  beat_first_s2;
  logic                  beat_last_s2;
  logic [2*SAMPLE_W-1:0] beat_data_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
      beat_first_s2 <= 1'b0;
      beat_last_s2  <= 1'b0;
    end else begin
      beat_valid_s2 <= beat_valid_s1;
      beat_first_s2 <= beat_first_s1;
      beat_last_s2  <= beat_last_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid_s1) beat_data_s2 <= beat_data_s1;
  end

  // SAMPLE CLIPPING
  logic [SAMPLE_W-1:0] sample_max;
  logic [1:0][SAMPLE_W-1:0] beat_samples;

  always_comb begin
    unique case (line_depth_s2)
      DEPTH_8:  sample_max = SAMPLE_W'((1 << 8) - 1);
      DEPTH_10: sample_max = SAMPLE_W'((1 << 10) - 1);
      default:  sample_max = SAMPLE_W'((1 << SAMPLE_W) - 1);
    endcase
    for (int lane = 0; lane < 2; lane++) begin
      if (beat_data_s2[lane*SAMPLE_W+:SAMPLE_W] > sample_max) begin
        beat_samples[lane] = sample_max;
      end else begin
        beat_samples[lane] = beat_data_s2[lane*SAMPLE_W+:SAMPLE_W];
      end
    end
  end

  // LINE COUNTING
  // A marked beat starts a new line even when the previous one had no tlast, so its index
  // restarts from zero before the beat is stored.
  logic [BEAT_W-1:0] beat_count_q;
  logic [BEAT_W-1:0] beats_needed;
  logic              beat_in_line;
  logic              line_long_q;
  logic [BEAT_W-1:0] beat_index;
  logic              beat_index_stored;
  logic [BEAT_W-1:0] index_stored_beats;

  assign beats_needed       = (line_width_s2 + PIXEL_W'(1)) >> 1;
  assign beat_in_line       = beat_valid_s2 & line_accept_s2;
  assign beat_index         = beat_first_s2 ? '0 : beat_count_q;
  assign beat_index_stored  = beat_in_line & (beat_index < beats_needed);
  assign index_stored_beats = beat_index_stored ? beat_index + BEAT_W'(1) : beat_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count_q <= '0;
      line_long_q  <= 1'b0;
    end else if (beat_valid_s2) begin
      if (!line_accept_s2 || beat_last_s2) begin
        beat_count_q <= '0;
        line_long_q  <= 1'b0;
      end else begin
        beat_count_q <= index_stored_beats;
        line_long_q  <= (line_long_q & ~beat_first_s2) | ~beat_index_stored;
      end
    end
  end

  // WORD PACKING
  function automatic logic [2*SAMPLE_W-1:0] clip_pair(logic [2*SAMPLE_W-1:0] pair,
                                                      logic [SAMPLE_W-1:0] limit);
    for (int lane = 0; lane < 2; lane++) begin
      if (pair[lane*SAMPLE_W+:SAMPLE_W] > limit) pair[lane*SAMPLE_W+:SAMPLE_W] = limit;
    end
    return pair;
  endfunction

  // Beats taken before their frame is known keep all 12 bits and are clipped once the frame's bit
  // depth is known.
  logic [WORD_BEATS-1:0][2*SAMPLE_W-1:0] word_clipped;
  logic [2*SAMPLE_W-1:0]                 last_clipped;
  logic [WORD_BEATS-1:0][2*SAMPLE_W-1:0] word_q;
  logic [WORD_BEATS-1:0][2*SAMPLE_W-1:0] word_next;
  logic [2*SAMPLE_W-1:0]                 last_stored_q;
  logic [2*SAMPLE_W-1:0]                 last_stored_next;
  logic                                  word_write;

  // A long line ends its last word on the last beat the width needs, not on tlast.
  assign word_write = beat_index_stored & ~line_hold_s2 &
                      ((beat_index[2:0] == 3'(WORD_BEATS - 1)) | beat_last_s2 |
                       (index_stored_beats == beats_needed));

  always_comb begin
    word_clipped = word_q;
    last_clipped = last_stored_q;
    if (line_reclip_s2) begin
      for (int beat = 0; beat < WORD_BEATS; beat++) begin
        word_clipped[beat] = clip_pair(word_clipped[beat], sample_max);
      end
      last_clipped = clip_pair(last_clipped, sample_max);
    end
    word_next = word_clipped;
    word_next[beat_index[2:0]] = {beat_samples[1], beat_samples[0]};
    last_stored_next = last_clipped;
    if (beat_index_stored) begin
      if (CHROMA) begin
        last_stored_next = {beat_samples[1], beat_samples[0]};
      end else if ({beat_index, 1'b1} < {1'b0, line_width_s2}) begin
        last_stored_next = {SAMPLE_W'(0), beat_samples[1]};
      end else begin
        last_stored_next = {SAMPLE_W'(0), beat_samples[0]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_index_stored) begin
      word_q        <= word_next;
      last_stored_q <= last_stored_next;
    end else if (line_reclip_s2) begin
      word_q        <= word_clipped;
      last_stored_q <= last_clipped;
    end
  end

  // HELD LINES
  // Lines wait in a shift register and leave from its head, one per cycle. A queued line never has
  // more than HELD_LINES beats, so only the first pairs of its word are kept.
  typedef struct packed {
    logic [HELD_LINES-1:0][2*SAMPLE_W-1:0] pairs;
    logic [COUNT_W-1:0]                    beats;
  } held_line_t;

  held_line_t [HELD_LINES-1:0]                 held_q;
  held_line_t [HELD_LINES-1:0]                 held_n;
  held_line_t                                  held_head;
  logic                                        held_enter;
  logic       [WORD_BEATS-1:0][2*SAMPLE_W-1:0] held_word;
  logic       [2*SAMPLE_W-1:0]                 held_last;

  assign held_enter = beat_in_line & beat_last_s2 & line_hold_s2;
  assign held_head  = held_q[0];

  always_comb begin
    held_n = held_q;
    if (line_release_s2) begin
      for (int entry = 0; entry < HELD_LINES - 1; entry++) held_n[entry] = held_q[entry+1];
    end
    if (held_enter) begin
      held_n[line_hold_slot_s2].pairs = word_next[HELD_LINES-1:0];
      held_n[line_hold_slot_s2].beats = index_stored_beats[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (line_release_s2 || held_enter) held_q <= held_n;
  end

  always_comb begin
    held_word = '0;
    for (int beat = 0; beat < HELD_LINES; beat++) begin
      held_word[beat] = clip_pair(held_head.pairs[beat], sample_max);
    end
    held_last = held_word[held_head.beats-COUNT_W'(1)];
  end

  // WRITE AND LINE END
  logic [PIXEL_W-1:0] line_length;
  logic [PIXEL_W-1:0] luma_samples;

  assign luma_samples = {index_stored_beats[PIXEL_W-2:0], 1'b0};

  always_comb begin
    if (CHROMA) begin
      line_length = index_stored_beats;
    end else if (luma_samples > line_width_s2) begin
      line_length = line_width_s2;
    end else begin
      line_length = luma_samples;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sink_rowbuf_write_valid_s3 <= 1'b0;
      sink_rowbuf_line_end_s3    <= 1'b0;
      sink_ctrl_line_short_s3    <= 1'b0;
      sink_ctrl_line_long_s3     <= 1'b0;
    end else begin
      sink_rowbuf_write_valid_s3 <= word_write | line_release_s2;
      sink_rowbuf_line_end_s3 <= (beat_in_line & beat_last_s2 & ~line_hold_s2) | line_release_s2;
      if (line_release_s2) begin
        sink_ctrl_line_short_s3 <= BEAT_W'(held_head.beats) < beats_needed;
        sink_ctrl_line_long_s3  <= BEAT_W'(held_head.beats) > beats_needed;
      end else begin
        sink_ctrl_line_short_s3 <= beat_in_line & beat_last_s2 & ~line_hold_s2 &
                                   (index_stored_beats < beats_needed);
        sink_ctrl_line_long_s3  <= beat_in_line & beat_last_s2 & ~line_hold_s2 &
                                   ((line_long_q & ~beat_first_s2) | ~beat_index_stored);
      end
    end
  end

  // Only the chroma sink queues lines, so a held line is as long as its beat count.
  always_ff @(posedge clk) begin
    if (line_release_s2) begin
      sink_rowbuf_write_half_s3    <= line_release_half_s2;
      sink_rowbuf_write_address_s3 <= {line_release_index_s2, WORD_ADDR_W'(0)};
      sink_rowbuf_write_data_s3    <= held_word;
    end else if (word_write) begin
      sink_rowbuf_write_half_s3    <= line_half_s2;
      sink_rowbuf_write_address_s3 <= {line_index_s2, beat_index[WORD_ADDR_W+2:3]};
      sink_rowbuf_write_data_s3    <= word_next;
    end
    if (line_release_s2) begin
      sink_rowbuf_line_half_s3   <= line_release_half_s2;
      sink_rowbuf_line_index_s3  <= line_release_index_s2;
      sink_rowbuf_line_length_s3 <= PIXEL_W'(held_head.beats);
      sink_rowbuf_line_last_s3   <= held_last;
    end else if (beat_in_line && beat_last_s2) begin
      sink_rowbuf_line_half_s3   <= line_half_s2;
      sink_rowbuf_line_index_s3  <= line_index_s2;
      sink_rowbuf_line_length_s3 <= line_length;
      sink_rowbuf_line_last_s3   <= last_stored_next;
    end
  end

endmodule
