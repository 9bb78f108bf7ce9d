// SCRIPTED INPUT
// These cases place every line of a frame on an edge of their own, which the ISP's frame task
// cannot do. isp.send first runs on the frame with no line, so the frame becomes the ISP's current
// one and launch numbers it and hands it to the model as for any other frame. The lines of the
// script then go through the ISP's beat tasks. With script_high_bits set, bits 15:12 of every
// lane carry random values above the sample.
import "DPI-C" function int bly_tb_image_tiles(
  input int width,
  input int height,
  input int depth,
  input int seed
);
import "DPI-C" function int bly_tb_model_mts_term_ctus(input int encoding);

typedef struct {
  bit chroma;
  int line;
  int beats;
  bit first;  // tuser on the first beat
  bit second;  // a line of script_second, whose marker follows the first frame's
  bit unended;  // no tlast on the last beat
  longint unsigned at;  // edge of the first beat
} script_line_t;

script_line_t script[$];
bly_tb_frame script_second;
bit script_high_bits = 0;
int unsigned script_high_lanes = 0;  // lanes sent with bits 15:12 not all zero

function automatic void script_line(bit chroma, int line, int beats, longint unsigned at,
                                    bit first = 0, bit second = 0, bit unended = 0);
  script_line_t entry;
  entry.chroma = chroma;
  entry.line = line;
  entry.beats = beats;
  entry.first = first;
  entry.second = second;
  entry.unended = unended;
  entry.at = at;
  script.push_back(entry);
endfunction

// Whole lines at the ISP's own pace from a luma marker at edge t, chroma from line first_chroma on.
function automatic void script_ordinary(bly_tb_frame frame, longint unsigned t,
                                        int first_chroma = 0, bit second = 0);
  for (int y = 0; y < frame.height; y++)
    script_line(0, y, frame.width / 2, t + frame.line_start(y), y == 0, second);
  if (frame.chroma_420)
    for (int y = first_chroma; y < frame.height / 2; y++)
      script_line(1, y, frame.width / 2, t + frame.line_start(2 * y) + frame.chroma_delay, y == 0,
                  second);
endfunction

function automatic logic [15:0] script_lane(logic [15:0] sample);
  logic [15:0] value = sample;
  if (script_high_bits) begin
    value[15:12] = 4'($urandom_range(15));
    if (value[15:12] != 0) script_high_lanes++;
  end
  return value;
endfunction

task automatic play_stream(bly_tb_frame frame, bit chroma);
  foreach (script[i]) begin
    longint unsigned accepted;
    logic [63:0] stamp;
    logic [31:0] data;
    bly_tb_frame source;
    if (script[i].chroma != chroma) continue;
    source = script[i].second ? script_second : frame;
    while (cycle < script[i].at) @(negedge clk);
    if (cycle != script[i].at)
      report_error($sformatf("stimulus: %s line %0d of %s offered at edge %0d, planned %0d",
                             chroma ? "chroma" : "luma", script[i].line, frame.name, cycle,
                             script[i].at));
    for (int k = 0; k < script[i].beats; k++) begin
      bit first = script[i].first && k == 0;
      bit last = k == script[i].beats - 1 && !script[i].unended;
      if (chroma) begin
        data[15:0]  = script_lane(source.sample(COMPONENT_CB, k, script[i].line));
        data[31:16] = script_lane(source.sample(COMPONENT_CR, k, script[i].line));
        isp.chroma_beat(data, first, last, accepted);
        if (last && script[i].line < source.chroma_end.size())
          source.chroma_end[script[i].line] = accepted;
      end else begin
        data[15:0]  = script_lane(source.sample(COMPONENT_LUMA, 2 * k, script[i].line));
        data[31:16] = script_lane(source.sample(COMPONENT_LUMA, 2 * k + 1, script[i].line));
        if (first) isp.current = source;
        isp.luma_beat(data, first, last, accepted, stamp);
        if (last && script[i].line < source.luma_end.size())
          source.luma_end[script[i].line] = accepted;
      end
    end
  end
endtask

// Returns once the luma marker is taken, as launch does, and the script goes on behind it.
task automatic launch_scripted(bly_tb_frame frame);
  frame.luma_lines = 0;
  frame.sof_at = 0;
  fork
    begin
      while (!frame.sent) @(negedge clk);
      frame.sent = 0;
      isp.busy = 1;
      frame.luma_end = new[frame.height];
      frame.chroma_end = new[(frame.height + 1) / 2];
      fork
        play_stream(frame, 0);
        play_stream(frame, 1);
      join
      script.delete();
      frame.sent = 1;
      isp.busy   = 0;
    end
  join_none
  launch(frame);
endtask

// LARGEST OFFSET
// OFFSET_MAX of the Timing section, 2 x P - SLOT_BEATS - D_READY.
function automatic int slot_offset_max(int width, int bpp16);
  return 2 * row_period(width) - slot_beats(width, bpp16) - D_READY;
endfunction

localparam int LATENCY_LIMIT = 32 * LINE_PERIOD_4K30;  // from a row's last input pixel

// edges of the slice beats with tlast, in order
bit latency_watch = 0;
longint unsigned last_beat_edges[$];

always @(posedge clk)
  if (latency_watch && m_slice_tvalid && m_slice_tready && m_slice_tlast)
    last_beat_edges.push_back(cycle);

// HIGH LANE BITS
// A smooth gradient in bits 11:0 of every lane and random values in bits 15:12. The encoder takes
// bits 11:0 only, so the slices must be those of the picture with the high bits clear.
task automatic test_input_high_bits();
  int depths[] = '{8, 10, 12};
  script_high_bits = 1;
  foreach (depths[i]) begin
    bly_tb_frame frame = make_frame($sformatf("high-bits-%0d", depths[i]), "gradient_256x64_10", 64,
                                    16, depths[i], 16 * i, 8 * i);
    longint unsigned t;
    configure(frame);
    t = cycle + 40;
    script_ordinary(frame, t);
    launch_scripted(frame);
    wait_sent(frame);
    drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  end
  if (script_high_lanes == 0) report_error("stimulus: no lane carried a bit above bit 11");
  $display("BLY_TB %0d lanes sent with bits 15:12 set", script_high_lanes);
  expect_counter(EVENT_LINE_SHORT, 0);
  expect_counter(EVENT_LINE_LONG, 0);
  expect_counter(EVENT_NO_SOF_LINE, 0);
  expect_counter(EVENT_SLICE_SENT, 3);
  expect_counter(EVENT_FRAME_DONE, 3);
endtask

// One error that names every counter that differs. The list is in event order, -1 for a counter
// that is not checked.
task automatic expect_counter_set(string what, int expected[$]);
  string differ = "";
  foreach (expected[i]) begin
    logic [31:0] value;
    bly_tb_event_e event_bit = bly_tb_event_e'(i);
    if (expected[i] < 0) continue;
    apb.read(counter_address(event_bit), value);
    if (value != expected[i])
      differ = {differ, $sformatf(" %s %0d (expected %0d)", event_bit.name(), value, expected[i])};
  end
  if (differ != "") report_error({what, ": counters", differ});
endtask

// CHROMA LINES IN THE LEAD WINDOW
// The chroma marker and whole chroma lines of one beat come before the luma marker at edge t.
// Each held line is a short line of the frame opened at t, replicated from its last pair, and the
// lines count as LINE_SHORT one edge apart in line order from t + 4. The second case ends its
// second line in the cycle of the luma marker, and the third holds four lines, the most the
// window has room for.
task automatic lead_lines_case(string name, int x0, int lead, int lines[$], int beats[$]);
  bly_tb_frame frame = make_frame(name, "texture_256x64_10", 64, 32, 8, x0, 0);
  longint unsigned t;
  longint unsigned at;
  int short_lines = 0;
  clear_counters();
  t  = cycle + 60;
  at = t - longint'(lead);
  foreach (lines[i]) begin
    script_line(1, lines[i], beats[i], at, i == 0);
    at += longint'(beats[i]);
    if (beats[i] < frame.width / 2) begin
      short_lines++;
      bly_tb_image_cut_chroma_line(frame.image, lines[i], beats[i]);
    end
  end
  script_ordinary(frame, t, lines.size());
  fork
    launch_scripted(frame);
    // A read that completes at edge c sees the events counted up to c - 2, which are
    // c - t - 5 of them.
    for (longint unsigned c = t + 6; c <= t + 6 + longint'(short_lines); c += 2) begin
      int counted = int'(c - t) - 5;
      read_at(c, counter_address(EVENT_LINE_SHORT), counted < short_lines ? counted : short_lines,
              '1, {name, ": LINE_SHORT of the held lines"});
    end
  join
  if (frame.sof_cycle != t)
    report_error($sformatf("stimulus: luma marker of %s taken at edge %0d, planned %0d", name,
                           frame.sof_cycle, t));
  if (!frame.granted) report_error({name, ": the luma marker opened no frame"});
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  expect_counter_set(name, '{short_lines, 0, 0, 0, 0, -1, 0, 0, 0, -1, frame.ctu_rows(), -1, -1, -1,
                            1});
  expect_flagged(1 << EVENT_LINE_SHORT,
                 1 << EVENT_NO_SOF_LINE | 1 << EVENT_FRAME_SHORT | 1 << EVENT_LINE_LONG);
  apb.check(REG_STATUS, 0, 32'h1 << STATUS_BUSY);
  print_counters({"after ", name});
endtask

// +lead_case runs one of the three cases alone.
task automatic test_chroma_lead_lines();
  bly_tb_frame frame = make_frame("lead-lines-config", "texture_256x64_10", 64, 32, 8);
  int lead_case = -1;
  void'($value$plusargs("lead_case=%d", lead_case));
  configure(frame);
  if (lead_case < 0 || lead_case == 0) lead_lines_case("lead-two-lines", 0, 3, '{0, 1}, '{1, 1});
  if (lead_case < 0 || lead_case == 1)
    lead_lines_case("lead-line-at-marker", 16, 3, '{0, 1}, '{1, 3});
  if (lead_case < 0 || lead_case == 2)
    lead_lines_case("lead-four-lines", 32, CHROMA_LEAD, '{0, 1, 2, 3}, '{1, 1, 1, 1});
endtask

// TWO RELEASES AT ONE EDGE
// Frame A is whole at the largest offset, so its entry is released at slot_end of its row. Frame
// B opens after A is closed and gets four luma and two chroma lines, no ready row. A third marker
// three edges before that slot_end closes B, whose entry is then released at the same edge, and
// is itself dropped with both entries in use. The two releases count one edge apart.
task automatic test_frame_done_pair();
  bly_tb_frame a = make_frame("pair-a", "gradient_256x64_10", 64, 16);
  bly_tb_frame b = make_frame("pair-b", "texture_256x64_10", 64, 32);
  bly_tb_frame c = make_frame("pair-c", "texture_256x64_10", 64, 32, 8, 32, 0);
  bly_tb_slot slot;
  longint unsigned release_edge;
  a.slot_offset = slot_offset_max(a.width, a.bpp16);
  $display("BLY_TB largest offset at width %0d and bpp16 %0d: %0d cycles", a.width, a.bpp16,
           a.slot_offset);
  configure(a);
  launch(a);
  write_config(b);
  commit();
  wait_sent(a);
  b.sof_at = cycle + 40;
  b.luma_lines = 4;
  b.grant_expected = 1;
  launch(b);
  wait_sent(b);
  wait_slot(a, 0, slot);
  release_edge = slot.slot_end;
  c.sof_at = release_edge - 3;
  c.luma_lines = 2;
  c.grant_expected = 0;
  if (cycle + 8 >= c.sof_at)
    report_error($sformatf("stimulus: B ends at edge %0d, too late for the marker at %0d", cycle,
                           c.sof_at));
  fork
    launch(c);
    begin
      read_at(release_edge + 1, counter_address(EVENT_FRAME_DONE), 0, '1,
              "FRAME_DONE before the releases");
      read_at(release_edge + 3, counter_address(EVENT_FRAME_DONE), 1, '1,
              "FRAME_DONE after the first release");
      read_at(release_edge + 5, counter_address(EVENT_FRAME_DONE), 2, '1,
              "FRAME_DONE after the second release");
      read_at(release_edge + 7, REG_STATUS, 0, 32'hD, "STATUS after both releases");
    end
  join
  if (c.sof_cycle != release_edge - 3)
    report_error($sformatf("stimulus: marker of C taken at edge %0d, planned %0d", c.sof_cycle,
                           release_edge - 3));
  wait_sent(c);
  drain(4 * longint'(a.slot_offset) + 4 * row_period(a.width));
  expect_counter(EVENT_FRAME_DONE, 2);
  expect_counter(EVENT_FRAME_DROP, 1);
  expect_counter(EVENT_FRAME_SHORT, 1);
  expect_counter(EVENT_CONFIG_ERROR, 0);
  expect_counter(EVENT_SLICE_SENT, 1);
  expect_counter(EVENT_NO_SOF_LINE, 3);
  expect_flagged(1 << EVENT_FRAME_DONE | 1 << EVENT_FRAME_DROP | 1 << EVENT_FRAME_SHORT,
                 1 << EVENT_CONFIG_ERROR);
  print_counters("after the two releases");
endtask

// LATENCY AT THE LARGEST OFFSET
// Three rows of 12-bit noise, 3840 wide at 3 bits per pixel and the 4K30 line time, at the
// largest legal offset. Every row must meet the latency target, and the offset one above must be
// refused at its start of frame.
task automatic test_latency_offset_max();
  bly_tb_frame frame = new("latency-offset-max", bly_tb_image_noise(3840, 48, 12, seed), 3840, 48);
  bly_tb_frame over;
  frame.depth = 12;
  frame.bpp16 = BPP16_MAX;
  frame.line_period = LINE_PERIOD_4K30;
  frame.slot_offset = slot_offset_max(frame.width, frame.bpp16);
  $display("BLY_TB largest offset at width %0d and bpp16 %0d: %0d cycles", frame.width,
           frame.bpp16, frame.slot_offset);
  configure(frame);
  apb.check(REG_STATUS, STATUS_LEGAL, STATUS_LEGAL);
  latency_watch = 1;
  run_and_drain(frame);
  latency_watch = 0;
  if (last_beat_edges.size() != frame.ctu_rows())
    report_error($sformatf("%0d slices ended, expected %0d", last_beat_edges.size(),
                           frame.ctu_rows()));
  foreach (last_beat_edges[row]) begin
    longint unsigned latency;
    if (row >= frame.ctu_rows()) break;
    latency = last_beat_edges[row] - frame.row_ready(row);
    $display(
        "BLY_TB MEASURE latency of row %0d at offset %0d: %0d cycles, %0.3f line times of %0d cycles",
        row, frame.slot_offset, latency, real'(latency) / real'(LINE_PERIOD_4K30),
        LINE_PERIOD_4K30);
    if (latency > LATENCY_LIMIT)
      report_error($sformatf("row %0d: latency %0d cycles is over 32 line times (%0d)", row,
                             latency, LATENCY_LIMIT));
  end

  over = new("offset-over-max", bly_tb_image_noise(3840, 16, 12, seed + 1), 3840, 16);
  over.depth = 12;
  over.bpp16 = BPP16_MAX;
  over.line_period = LINE_PERIOD_4K30;
  over.slot_offset = frame.slot_offset + 1;
  over.luma_lines = 1;
  over.grant_expected = 0;
  write_config(over);
  repeat (8) @(negedge clk);
  apb.check(REG_STATUS, 0, STATUS_LEGAL);
  commit();
  repeat (COMMIT_SETTLE + 2) @(negedge clk);
  run(over);
  repeat (16) @(negedge clk);
  expect_counter(EVENT_CONFIG_ERROR, 1);
  expect_counter(EVENT_FRAME_DROP, 0);
  expect_flagged(1 << EVENT_CONFIG_ERROR);
endtask

// MTS RATE TERM
// Frames of 112x32 with MTS on and MIP and dependent quantization off, compared with the model's
// decisions of the stages' tool set, in which decide evaluates pair 0 only. Decide must still add
// 16 x mb(0) to the rate of a luma TU with a nonzero level. Each CTU holds another kind of content
// (bly_tb_image_tiles). A picture is used only if the model's decide, run again without that term
// at the same QP and context snapshot, splits at least one coded CTU otherwise, so that a decide
// that leaves the term out codes another partition there. Pictures that miss are replaced by the
// next of the sequence before anything is sent.
localparam int MTS_RATE_ATTEMPTS = 16;

task automatic test_mts_rate();
  int depths[] = '{8, 10, 12, 12};
  bit formats[] = '{0, 1, 1, 0};
  int base_qps[] = '{20, 32, 44, 50};
  foreach (depths[i]) begin
    string name = $sformatf("mts-rate-%0d-%s", depths[i], formats[i] ? "420" : "400");
    int image = -1;
    int decided = 0;
    int attempt;
    bly_tb_frame frame;
    for (attempt = 0; attempt < MTS_RATE_ATTEMPTS && decided == 0; attempt++) begin
      int probe;
      image = bly_tb_image_tiles(112, 32, depths[i], 1000 * seed + 100 * i + attempt);
      probe = bly_tb_model_encode(image, 112, 32, depths[i], int'(formats[i]), BPP16_MAX,
                                  offset_min(112), 0, 1, 0, 1, base_qps[i], 0, 0, model_tools);
      decided = bly_tb_model_mts_term_ctus(probe);
      bly_tb_release(probe);
      if (decided < 0) begin
        report_error($sformatf("%s: the model's decide could not be run again (%0d)", name,
                               decided));
        decided = 0;
        break;
      end
    end
    if (decided == 0) begin
      report_error($sformatf(
                   "stimulus: in %0d pictures for %s the MTS rate term decides no partition", attempt,
                   name));
      continue;
    end
    $display("BLY_TB frame %s: picture %0d, the MTS rate term decides the partition of %0d CTUs",
             name, attempt - 1, decided);
    frame = new(name, image, 112, 32);
    frame.depth = depths[i];
    frame.chroma_420 = formats[i];
    frame.mts_en = 1;
    frame.bpp16 = BPP16_MAX;
    frame.base_qp = base_qps[i];
    frame.tools = model_tools;
    configure(frame);
    run_and_drain(frame);
  end
endtask

// TEST SELECTION
initial begin
  wait (test_started);
  if (test_name == "input_high_bits") begin
    test_input_high_bits();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "chroma_lead_lines") begin
    test_chroma_lead_lines();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "frame_done_pair") begin
    test_frame_done_pair();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "latency_offset_max") begin
    test_latency_offset_max();
    finish_test();
  end
end

initial begin
  wait (test_started);
  if (test_name == "mts_rate") begin
    test_mts_rate();
    finish_test();
  end
end
