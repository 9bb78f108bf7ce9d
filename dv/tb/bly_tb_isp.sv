module bly_tb_isp
  import bly_tb_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    output logic        s_luma_tvalid,
    input  logic        s_luma_tready,
    output logic [31:0] s_luma_tdata,
    output logic        s_luma_tlast,
    output logic        s_luma_tuser,
    output logic        s_chroma_tvalid,
    input  logic        s_chroma_tready,
    output logic [31:0] s_chroma_tdata,
    output logic        s_chroma_tlast,
    output logic        s_chroma_tuser,
    input  logic [63:0] time_ns
);

  longint unsigned cycle = 0;
  int unsigned     stall_cycles = 0;  // tready low outside reset
  bit              busy = 0;
  bly_tb_frame     current;
  bit              abort = 0;  // stop the frame being sent, as an ISP restart would

  int unsigned     since_reset = 0;  // tready may still be low just after a core reset

  always @(posedge clk) begin
    cycle <= cycle + 1;
    since_reset <= rst_n ? since_reset + 1 : 0;
  end

  initial begin
    s_luma_tvalid = 0;
    s_luma_tdata = '0;
    s_luma_tlast = 0;
    s_luma_tuser = 0;
    s_chroma_tvalid = 0;
    s_chroma_tdata = '0;
    s_chroma_tlast = 0;
    s_chroma_tuser = 0;
  end

  // BEATS
  // A beat is presented at a falling edge and held until a rising edge finds tready high. The task
  // returns at the next falling edge, where the following beat can be presented at once.
  task automatic luma_beat(input logic [31:0] data, input bit first, input bit last,
                           output longint unsigned accepted, output logic [63:0] stamp);
    s_luma_tvalid = 1;
    s_luma_tdata  = data;
    s_luma_tuser  = first;
    s_luma_tlast  = last;
    forever begin
      @(posedge clk);
      if (s_luma_tready || abort) break;
      if (since_reset > 8) stall_cycles++;
    end
    accepted = cycle;
    stamp = time_ns;
    if (first && current != null) begin
      current.sof_cycle  = cycle;
      current.capture_ns = time_ns;
    end
    @(negedge clk);
    s_luma_tvalid = 0;
    s_luma_tuser  = 0;
    s_luma_tlast  = 0;
  endtask

  task automatic chroma_beat(input logic [31:0] data, input bit first, input bit last,
                             output longint unsigned accepted);
    s_chroma_tvalid = 1;
    s_chroma_tdata  = data;
    s_chroma_tuser  = first;
    s_chroma_tlast  = last;
    forever begin
      @(posedge clk);
      if (s_chroma_tready || abort) break;
      if (since_reset > 8) stall_cycles++;
    end
    accepted = cycle;
    @(negedge clk);
    s_chroma_tvalid = 0;
    s_chroma_tuser  = 0;
    s_chroma_tlast  = 0;
  endtask

  function automatic int unsigned gap(input bly_tb_frame frame);
    if (frame.gap_percent == 0) return 0;
    return ($urandom_range(99) < frame.gap_percent) ? $urandom_range(3, 1) : 0;
  endfunction

  // LINES
  task automatic luma_line(input bly_tb_frame frame, input int y);
    int beats = frame.line_beats(y, 0);
    int sent = frame.luma_cut_beats >= 0 && y == frame.luma_lines - 1 ? frame.luma_cut_beats : beats;
    longint unsigned accepted;
    logic [63:0] stamp;
    for (int k = 0; k < sent && !abort; k++) begin
      logic [31:0] data;
      data[15:0]  = frame.sample(COMPONENT_LUMA, 2 * k, y);
      data[31:16] = frame.sample(COMPONENT_LUMA, 2 * k + 1, y);
      repeat (gap(frame)) @(negedge clk);
      luma_beat(data, y == 0 && k == 0 && frame.send_sof, k == beats - 1, accepted, stamp);
    end
    if (sent == beats && !abort) frame.luma_end[y] = accepted;
  endtask

  task automatic chroma_line(input bly_tb_frame frame, input int y);
    int beats = frame.line_beats(2 * y, 1);
    int lines = (frame.luma_lines + 1) / 2;
    int sent = frame.chroma_cut_beats >= 0 && y == lines - 1 ? frame.chroma_cut_beats : beats;
    longint unsigned accepted;
    for (int k = 0; k < sent && !abort; k++) begin
      logic [31:0] data;
      data[15:0]  = frame.sample(COMPONENT_CB, k, y);
      data[31:16] = frame.sample(COMPONENT_CR, k, y);
      repeat (gap(frame)) @(negedge clk);
      chroma_beat(data, y == 0 && k == 0 && frame.send_sof, k == beats - 1, accepted);
    end
    if (sent == beats && !abort) frame.chroma_end[y] = accepted;
  endtask

  // FRAME
  // Line y starts line_period cycles after line y - 1, or fast_period from fast_line on, and chroma
  // line j starts with luma line 2j.
  task automatic send(input bly_tb_frame frame);
    longint unsigned start;
    int lines = frame.luma_lines;
    busy = 1;
    abort = 0;
    current = frame;
    @(negedge clk);
    while (cycle < frame.sof_at) @(negedge clk);
    start = cycle + frame.chroma_lead;
    if (!frame.scripted) begin
      frame.luma_end = new[lines];
      frame.chroma_end = new[(lines + 1) / 2];
      foreach (frame.luma_end[y]) frame.luma_end[y] = 0;
      foreach (frame.chroma_end[y]) frame.chroma_end[y] = 0;
    end
    fork
      begin
        for (int y = 0; y < lines && frame.send_luma && !abort; y++) begin
          while (cycle < start + frame.line_start(y)) @(negedge clk);
          luma_line(frame, y);
        end
      end
      begin
        if (frame.chroma_420 || frame.send_chroma) begin
          for (int y = 0; y < (lines + 1) / 2 && !abort; y++) begin
            while (cycle + frame.chroma_lead < start + frame.line_start(2 * y) + frame.chroma_delay)
            @(negedge clk);
            chroma_line(frame, y);
          end
        end
      end
    join
    frame.sent = 1;
    busy = 0;
  endtask

endmodule
