// Bit packer of the code stage: carry resolution and 64-bit payload words.
module bly_ec_packer
  import bly_pkg::*;
  import bly_ec_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            coder_packer_start,      // first CTU of a slice
    input  logic                            coder_packer_valid,
    input  logic                            coder_packer_carry,
    input  logic [             SHIFT_W-1:0] coder_packer_count,
    input  logic [      MAX_CYCLE_BITS-1:0] coder_packer_bits,       // first bit in the MSB
    input  logic                            coder_packer_final,
    output logic                            code_slice_wr_valid,
    output logic                            code_slice_wr_half,
    output logic [    CODE_WORD_ADDR_W-1:0] code_slice_wr_addr,
    output logic [        SLICE_BEAT_W-1:0] code_slice_wr_data,
    output logic                            code_slot_done,
    output logic [CODE_PAYLOAD_BYTES_W-1:0] code_slot_payload_bytes
);

  localparam int WORD_W = SLICE_BEAT_W;
  localparam int PEND_W = WORD_W + 32;  // one word, the bits of one cycle and the final bit
  localparam int FILL_W = $clog2(PEND_W + 1);
  localparam int RUN_W = CODE_WORD_ADDR_W + 1;
  localparam int QUEUE_DEPTH = 8;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int TOTAL_BITS_W = CODE_PAYLOAD_BYTES_W + 3;

  typedef logic [WORD_W-1:0] word_t;

  // A queue entry writes its word count + 1 times.
  typedef struct packed {
    word_t            word;
    logic [RUN_W-1:0] count;
    logic             last;   // final word of a slice
  } entry_t;

  // Stream order puts the first bit in bit 63 of a word; the slice stream wants byte 0 in bits 7:0
  // with its first bit in bit 7.
  function automatic word_t stream_to_beat(input word_t stream);
    word_t beat;
    for (int byte_index = 0; byte_index < WORD_W / 8; byte_index++) begin
      beat[8*byte_index+:8] = stream[WORD_W-1-8*byte_index-:8];
    end
    return beat;
  endfunction

  // PENDING BITS
  logic   [      PEND_W-1:0] pend;
  logic   [      FILL_W-1:0] pend_fill;
  logic                      held;  // the word with the last zero is held back
  word_t                     held_word;
  logic   [       RUN_W-1:0] held_ones;  // all-ones words after the held word
  logic   [TOTAL_BITS_W-1:0] total_bits;
  logic                      flushing;
  logic                      flush_second;

  logic   [      PEND_W-1:0] pend_carried;
  logic   [      PEND_W-1:0] pend_appended;
  logic   [      PEND_W-1:0] pend_next;
  logic   [      PEND_W-1:0] valid_mask;
  logic   [      FILL_W-1:0] fill_appended;
  logic   [      FILL_W-1:0] fill_padded;
  logic   [      FILL_W-1:0] fill_next;
  logic                      word_out;
  logic                      word_final;
  logic                      word_has_zero;
  logic                      held_next;
  word_t                     held_word_next;
  logic   [       RUN_W-1:0] held_ones_next;
  entry_t [             2:0] push_entry;
  logic   [             1:0] push_count;

  always_comb begin
    pend_carried   = pend;
    held_next      = held;
    held_word_next = held_word;
    held_ones_next = held_ones;
    push_entry     = '0;
    push_count     = '0;

    // carry into the pending bits or into the held words
    if (coder_packer_valid && coder_packer_carry) begin
      if (held) begin
        pend_carried  = '0;
        push_entry[0] = '{word: held_word + word_t'(1), count: '0, last: 1'b0};
        push_count    = 2'd1;
        if (held_ones != '0) begin
          push_entry[1] = '{word: '0, count: held_ones - RUN_W'(1), last: 1'b0};
          push_count    = 2'd2;
        end
        held_next      = 1'b0;
        held_ones_next = '0;
      end else begin
        pend_carried = pend + (PEND_W'(1) << (FILL_W'(PEND_W) - pend_fill));
      end
    end

    // append the new bits
    pend_appended = pend_carried;
    fill_appended = pend_fill;
    if (coder_packer_valid) begin
      pend_appended = pend_carried | (PEND_W'({coder_packer_bits, (PEND_W - MAX_CYCLE_BITS)'(0)}) >>
                                      pend_fill);
      fill_appended = pend_fill + FILL_W'(coder_packer_count);
    end
    fill_padded = coder_packer_final ? ((fill_appended + FILL_W'(7)) & ~FILL_W'(7)) : fill_appended;

    // A zero after the held run makes the run final.
    valid_mask = ~(PEND_W'({PEND_W{1'b1}}) >> fill_appended);
    if (held_next && |(~pend_appended & valid_mask)) begin
      push_entry[push_count] = '{word: held_word_next, count: '0, last: 1'b0};
      push_count             = push_count + 2'd1;
      if (held_ones_next != '0) begin
        push_entry[push_count] = '{word: '1, count: held_ones_next - RUN_W'(1), last: 1'b0};
        push_count             = push_count + 2'd1;
      end
      held_next      = 1'b0;
      held_ones_next = '0;
    end

    // first word out once a zero follows it, else into the held run
    word_has_zero = |(~pend_appended[PEND_W-1-:WORD_W]);
    word_final = |(~pend_appended[PEND_W-WORD_W-1:0] & valid_mask[PEND_W-WORD_W-1:0]);
    word_out = !coder_packer_final && (fill_appended > FILL_W'(WORD_W));
    pend_next = pend_appended;
    fill_next = fill_padded;
    if (word_out) begin
      pend_next = pend_appended << WORD_W;
      fill_next = fill_appended - FILL_W'(WORD_W);
      if (word_final || !(held_next || word_has_zero)) begin
        push_entry[push_count] = '{word: pend_appended[PEND_W-1-:WORD_W], count: '0, last: 1'b0};
        push_count             = push_count + 2'd1;
      end else if (held_next) begin
        held_ones_next = held_ones_next + RUN_W'(1);
      end else begin
        held_next      = 1'b1;
        held_word_next = pend_appended[PEND_W-1-:WORD_W];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend       <= '0;
      pend_fill  <= '0;
      held       <= 1'b0;
      held_word  <= '0;
      held_ones  <= '0;
      total_bits <= '0;
    end else if (coder_packer_start) begin
      pend       <= '0;
      pend_fill  <= '0;
      held       <= 1'b0;
      held_word  <= '0;
      held_ones  <= '0;
      total_bits <= '0;
    end else if (coder_packer_valid) begin
      pend       <= pend_next;
      pend_fill  <= fill_next;
      held       <= held_next;
      held_word  <= held_word_next;
      held_ones  <= held_ones_next;
      total_bits <= total_bits + TOTAL_BITS_W'(coder_packer_count);
    end else if (flushing) begin
      if (!flush_second) begin
        held      <= 1'b0;
        held_ones <= '0;
      end else begin
        pend      <= '0;
        pend_fill <= '0;
      end
    end
  end

  // FLUSH AT THE SLICE END
  // The held run goes out in the first flush cycle and the pending bits, now padded, in the second.
  entry_t [2:0] flush_entry;
  logic   [1:0] flush_count;

  always_comb begin
    flush_entry = '0;
    flush_count = '0;
    if (flushing && !flush_second) begin
      if (held) begin
        flush_entry[0] = '{word: held_word, count: '0, last: 1'b0};
        flush_count    = 2'd1;
        if (held_ones != '0) begin
          flush_entry[1] = '{word: '1, count: held_ones - RUN_W'(1), last: 1'b0};
          flush_count    = 2'd2;
        end
      end
    end else if (flushing) begin
      flush_entry[0] = '{word: pend[PEND_W-1-:WORD_W], count: '0, last: 1'b1};
      flush_count    = 2'd1;
      if (pend_fill > FILL_W'(WORD_W)) begin
        flush_entry[0].last = 1'b0;
        flush_entry[1] = '{
            word: {pend[PEND_W-WORD_W-1:0], (2 * WORD_W - PEND_W)'(0)},
            count: '0,
            last: 1'b1
        };
        flush_count = 2'd2;
      end
    end
  end

  logic flush_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flushing     <= 1'b0;
      flush_second <= 1'b0;
    end else if (coder_packer_start) begin
      flushing     <= 1'b0;
      flush_second <= 1'b0;
    end else if (coder_packer_valid && coder_packer_final) begin
      flushing     <= 1'b1;
      flush_second <= 1'b0;
    end else if (flushing && !flush_second) begin
      flush_second <= 1'b1;
    end else if (flushing) begin
      flushing     <= 1'b0;
      flush_second <= 1'b0;
    end
  end

  assign flush_done = flushing && flush_second;

  // WRITE QUEUE
  entry_t [QUEUE_DEPTH-1:0] queue;
  logic   [QUEUE_PTR_W-1:0] queue_write;
  logic   [QUEUE_PTR_W-1:0] queue_read;
  logic   [  QUEUE_PTR_W:0] queue_used;
  logic   [      RUN_W-1:0] repeat_done;
  entry_t [            2:0] queue_push;
  logic   [            1:0] queue_push_count;
  logic                     queue_pop;
  logic                     write_now;

  assign queue_push       = (coder_packer_valid) ? push_entry : flush_entry;
  assign queue_push_count = (coder_packer_valid) ? push_count : flush_count;
  assign write_now        = (queue_used != '0);
  assign queue_pop        = write_now && (repeat_done == queue[queue_read].count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_write <= '0;
      queue_read  <= '0;
      queue_used  <= '0;
      repeat_done <= '0;
    end else begin
      queue_write <= queue_write + QUEUE_PTR_W'(queue_push_count);
      queue_used  <= queue_used + (QUEUE_PTR_W + 1)'(queue_push_count) -
          (QUEUE_PTR_W + 1)'(queue_pop);
      if (queue_pop) begin
        queue_read  <= queue_read + QUEUE_PTR_W'(1);
        repeat_done <= '0;
      end else if (write_now) begin
        repeat_done <= repeat_done + RUN_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < 3; slot++) begin
      if (slot < int'(queue_push_count)) begin
        queue[queue_write+QUEUE_PTR_W'(slot)] <= queue_push[slot];
      end
    end
  end

  // SLICE BUFFER WRITES
  // The queue carries a slice's last words past the start of the next one, so the writer keeps
  // its own address and half and moves on after the entry marked last.
  logic                            slice_half;
  logic [    CODE_WORD_ADDR_W-1:0] word_address;
  logic [CODE_PAYLOAD_BYTES_W-1:0] finished_bytes;
  logic                            slice_written;

  assign slice_written = queue_pop && queue[queue_read].last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_half     <= 1'b0;
      word_address   <= '0;
      finished_bytes <= '0;
    end else begin
      if (slice_written) begin
        slice_half   <= ~slice_half;
        word_address <= '0;
      end else if (write_now) begin
        word_address <= word_address + CODE_WORD_ADDR_W'(1);
      end
      if (flush_done) begin
        finished_bytes <= CODE_PAYLOAD_BYTES_W'((total_bits + TOTAL_BITS_W'(7)) >> 3);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      code_slice_wr_valid     <= 1'b0;
      code_slot_done          <= 1'b0;
      code_slot_payload_bytes <= '0;
    end else begin
      code_slice_wr_valid <= write_now;
      code_slot_done      <= slice_written;
      if (slice_written) code_slot_payload_bytes <= finished_bytes;
    end
  end

  always_ff @(posedge clk) begin
    if (write_now) begin
      code_slice_wr_half <= slice_half;
      code_slice_wr_addr <= word_address;
      code_slice_wr_data <= stream_to_beat(queue[queue_read].word);
    end
  end

endmodule
