module bly_tb_serializer
  import bly_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_slice_tvalid,
    output logic        m_slice_tready,
    input  logic [63:0] m_slice_tdata,
    input  logic        m_slice_tlast,
    input  logic [ 1:0] m_slice_tuser
);

  longint unsigned cycle = 0;

  // tready schedule
  int unsigned drop_percent = 0;  // chance per cycle inside a slice that tready drops
  int drop_slice = -1;  // slice index that gets one planned stall
  int drop_beat = -1;  // beat index of that stall, -1 for the beat with tlast
  int unsigned drop_length = 1;

  // results
  bly_tb_slice slices[$];
  int unsigned slice_count = 0;  // markers seen
  int unsigned orphan_beats = 0;  // transfers outside a slice
  int unsigned resyncs = 0;  // open slices discarded at a marker
  int unsigned protocol_errors = 0;

  bly_tb_slice open_slice;
  bit pending = 0;  // a beat was stalled at the last edge
  logic [66:0] pending_beat;
  int unsigned stall_left = 0;

  always @(posedge clk) cycle <= cycle + 1;

  initial m_slice_tready = 1;

  // TREADY
  always @(negedge clk) begin
    bit planned;
    int beat_index;
    beat_index = open_slice != null ? open_slice.beats.size() : 0;
    planned = m_slice_tvalid && (int'(slice_count) - 1 == drop_slice) && open_slice != null &&
              stall_left == 0 && open_slice.stall_cycles == 0 &&
              (drop_beat >= 0 ? beat_index == drop_beat : m_slice_tlast);
    if (m_slice_tvalid && m_slice_tuser[0] && !pending && drop_slice == int'(slice_count) &&
        drop_beat == 0)
      planned = 1;
    if (planned) stall_left = drop_length;
    else if (stall_left == 0 && drop_percent != 0 && open_slice != null && $urandom_range(
            99
        ) < drop_percent)
      stall_left = $urandom_range(4, 1);
    if (stall_left != 0) begin
      m_slice_tready = 0;
      stall_left--;
    end else begin
      m_slice_tready = 1;
    end
  end

  // MONITOR
  function automatic void close_slice();
    slices.push_back(open_slice);
    open_slice = null;
  endfunction

  // The port is undefined until the first reset has reached the logic.
  bit armed = 0;

  always @(posedge clk) begin
    logic [66:0] beat;
    beat = {m_slice_tuser, m_slice_tlast, m_slice_tdata};
    if (rst_n) armed = 1;
    if (armed) monitor(beat);
  end

  function automatic void monitor(logic [66:0] beat);
    // stalled beat must hold until it is taken
    if (pending && rst_n) begin
      if (!m_slice_tvalid) begin
        report_error("slice stream: tvalid dropped while a beat was stalled");
        protocol_errors++;
      end else if (beat !== pending_beat) begin
        report_error(
            $sformatf(
            "slice stream: stalled beat changed from 0x%017h to 0x%017h", pending_beat, beat));
        protocol_errors++;
      end
    end

    if (m_slice_tvalid && m_slice_tuser[0] && !(pending && rst_n)) begin
      if (open_slice != null) begin
        open_slice.discarded = 1;
        resyncs++;
        close_slice();
      end
      open_slice = new();
      open_slice.start_cycle = cycle;
      slice_count++;
    end

    if (open_slice != null && !open_slice.closed) begin
      if (!m_slice_tvalid && m_slice_tready) open_slice.gap_cycles++;
      if (m_slice_tvalid && !m_slice_tready) begin
        if (open_slice.stall_cycles == 0) open_slice.stall_cycle = cycle;
        open_slice.stall_cycles++;
      end
    end

    if (m_slice_tvalid && m_slice_tready) begin
      if (m_slice_tuser[1] && !m_slice_tlast) begin
        report_error("slice stream: cut flag without tlast");
        protocol_errors++;
      end
      if (open_slice == null) begin
        orphan_beats++;
        report_error($sformatf(
                     "slice stream: beat 0x%016h tlast %0b tuser %b outside a slice",
                     m_slice_tdata,
                     m_slice_tlast,
                     m_slice_tuser
                     ));
      end else begin
        open_slice.beats.push_back(m_slice_tdata);
        if (m_slice_tlast) begin
          open_slice.closed = 1;
          open_slice.cut = m_slice_tuser[1];
          open_slice.end_cycle = cycle;
          close_slice();
        end
      end
    end

    pending = m_slice_tvalid && !m_slice_tready;
    pending_beat = beat;
  endfunction

endmodule
