// CHROMA LINES QUEUED BEHIND THE LEAD WINDOW
// Every case places its chroma lines on exact edges through the script of the scripted input.
// Frames are 64 x 32 at 8 bits in 4:2:0, except those of the first-half claim, which are 128 wide
// so that one row takes eight slots to fetch.

// A read that completes at edge c sees the events counted at c - 2 or earlier.
task automatic read_event_edges(bly_tb_event_e event_bit, longint unsigned first, int reads,
                                longint unsigned edges[$], string what);
  for (int i = 0; i < reads; i++) begin
    longint unsigned c = first + 2 * longint'(i);
    int expected = 0;
    foreach (edges[j]) if (edges[j] + 2 <= c) expected++;
    read_at(c, counter_address(event_bit), expected, '1,
            $sformatf("%s: %s at edge %0d", what, event_bit.name(), c));
  end
endtask

function automatic bly_tb_frame queue_frame(string name, int x0, int y0);
  return make_frame(name, "texture_256x64_10", 64, 32, 8, x0, y0);
endfunction

// chroma lines of one frame, each on the edge after the last beat of the one before
function automatic longint unsigned script_chroma_run(bly_tb_frame frame, int first_line,
                                                      int beats[$], longint unsigned at,
                                                      bit marker, bit second = 0);
  foreach (beats[i]) begin
    script_line(1, first_line + i, beats[i], at, marker && i == 0, second);
    if (frame != null && beats[i] < frame.width / 2)
      bly_tb_image_cut_chroma_line(frame.image, first_line + i, beats[i]);
    at += longint'(beats[i]);
  end
  return at;
endfunction

task automatic check_marker(bly_tb_frame frame, longint unsigned planned, bit granted);
  if (frame.sof_cycle != planned)
    report_error($sformatf("stimulus: luma marker of %s taken at edge %0d, planned %0d", frame.name,
                           frame.sof_cycle, planned));
  if (frame.granted != granted)
    report_error($sformatf("%s: luma marker %s, expected %s", frame.name,
                           string'(frame.granted ? "taken" : "refused"),
                           string'(granted ? "taken" : "refused")));
endtask

// LINES JOINING THE QUEUE
// Four one-beat lines are held from the chroma marker at m = t - 4. Line 4 ends at the luma
// marker's edge t, line 5 (two beats) at t + 2 and line 6 at t + 3, so each joins the queue behind
// the held lines. Line k is written at t + k and counts LINE_SHORT at t + 4 + k.
task automatic queue_join_case();
  bly_tb_frame frame = queue_frame("queue-join", 0, 0);
  longint unsigned t;
  longint unsigned edges[$];
  clear_counters();
  t = cycle + 60;
  void'(script_chroma_run(frame, 0, '{1, 1, 1, 1}, t - CHROMA_LEAD, 1));
  void'(script_chroma_run(frame, 4, '{1, 2, 1}, t, 0));
  script_ordinary(frame, t, 7);
  for (int k = 0; k < 7; k++) edges.push_back(t + 4 + longint'(k));
  fork
    launch_scripted(frame);
    read_event_edges(EVENT_LINE_SHORT, t + 6, 5, edges, frame.name);
  join
  check_marker(frame, t, 1);
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  expect_counter_set(frame.name, '{7, 0, 0, 0, 0, -1, 0, 0, 0, -1, frame.ctu_rows(), -1, -1, -1, 1});
  expect_flagged(1 << EVENT_LINE_SHORT,
                 1 << EVENT_NO_SOF_LINE | 1 << EVENT_FRAME_SHORT | 1 << EVENT_OVERRUN);
endtask

// A FRAME CLOSED WHILE ITS LINES WAIT
// Frame A pairs at t with four held one-beat lines, and its luma line 0 is cut after the marked
// beat by frame B's luma marker at t + 1. A is closed in its first row with lines 1 to 3 still
// queued. They take their turns at t + 1 to t + 3 as lines of A, and B's one-beat chroma line 0,
// which ends at t + 1 with B's chroma marker, is written behind them at t + 4. The five lines
// count LINE_SHORT at t + 4 to t + 8. B opens in the half that A freed and must be coded whole,
// because no stream beat of B finds that half holding another row. Whether A's late lines are
// written into that half is left open by the specification, and B overwrites those lines with
// its own either way.
task automatic queue_closed_case();
  bly_tb_frame a = queue_frame("queue-closed-a", 16, 0);
  bly_tb_frame b = queue_frame("queue-closed-b", 32, 16);
  longint unsigned t;
  longint unsigned edges[$];
  clear_counters();
  t = cycle + 60;
  void'(script_chroma_run(a, 0, '{1, 1, 1, 1}, t - CHROMA_LEAD, 1));
  script_line(0, 0, 1, t, 1, 0, 1);
  b.scripted = 1;
  b.luma_lines = 0;
  b.sof_at = 0;
  b.luma_end = new[b.height];
  b.chroma_end = new[b.height / 2];
  script_second = b;
  for (int y = 0; y < b.height; y++) script_line(0, y, b.width / 2, t + 1 + b.line_start(y), y == 0, 1);
  void'(script_chroma_run(b, 0, '{1}, t + 1, 1, 1));
  for (int y = 1; y < b.height / 2; y++)
    script_line(1, y, b.width / 2, t + 1 + b.line_start(2 * y) + b.chroma_delay, 0, 1);
  for (int k = 0; k < 5; k++) edges.push_back(t + 4 + longint'(k));
  fork
    begin
      launch_scripted(a);
      launch(b);
    end
    read_event_edges(EVENT_LINE_SHORT, t + 6, 4, edges, "queue-closed");
  join
  check_marker(a, t, 1);
  check_marker(b, t + 1, 1);
  wait_sent(a);
  drain(4 * longint'(b.slot_offset) + 4 * row_period(b.width));
  expect_counter_set("queue-closed", '{5, 0, 0, 1, 0, -1, 0, 0, 0, -1, b.ctu_rows(), -1, -1, -1, 2});
  expect_flagged(1 << EVENT_LINE_SHORT | 1 << EVENT_FRAME_SHORT,
                 1 << EVENT_NO_SOF_LINE | 1 << EVENT_OVERRUN | 1 << EVENT_FRAME_DROP);
endtask

// HELD LINES DROPPED
// Chroma with no luma marker after it. The window of the marker at m runs out at m + 5, and its
// held lines count NO_SOF_LINE one edge apart from m + 8. A line that ends at m + 4 is not held
// and counts behind them. No more than three of these events are ever outstanding, because the
// depth of waiting chroma NO_SOF_LINE events is not given by the specification.
task automatic window_out_case(string name, int beats[$], longint unsigned edges_from_marker[$]);
  bly_tb_frame source = queue_frame(name, 48, 0);
  longint unsigned m;
  longint unsigned edges[$];
  clear_counters();
  m = cycle + 60;
  source.chroma_end = new[source.height / 2];
  void'(script_chroma_run(null, 0, beats, m, 1));
  foreach (edges_from_marker[i]) edges.push_back(m + edges_from_marker[i]);
  fork
    play_stream(source, 1);
    read_event_edges(EVENT_NO_SOF_LINE, m + 8, 4, edges, name);
  join
  script.delete();
  repeat (64) @(negedge clk);
  expect_counter_set(name, '{0, 0, edges.size(), 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0});
endtask

// A second chroma marker at m + 2 drops the two one-beat lines held from m, which count
// NO_SOF_LINE at m + 5 and m + 6. Its own window holds three one-beat lines and pairs with the
// luma marker at m + 6, so they are the frame's short lines 0 to 2 at t + 4 to t + 6.
task automatic new_marker_case();
  bly_tb_frame frame = queue_frame("new-marker", 0, 32);
  longint unsigned m;
  longint unsigned t;
  clear_counters();
  m = cycle + 60;
  t = m + 2 + CHROMA_LEAD;
  void'(script_chroma_run(null, 0, '{1, 1}, m, 1));
  void'(script_chroma_run(frame, 0, '{1, 1, 1}, m + 2, 1));
  script_ordinary(frame, t, 3);
  fork
    launch_scripted(frame);
    begin
      read_event_edges(EVENT_NO_SOF_LINE, m + 6, 2, '{m + 5, m + 6}, frame.name);
      read_event_edges(EVENT_LINE_SHORT, t + 6, 2, '{t + 4, t + 5, t + 6}, frame.name);
    end
  join
  check_marker(frame, t, 1);
  wait_sent(frame);
  drain(4 * longint'(frame.slot_offset) + 4 * row_period(frame.width));
  expect_counter_set(frame.name, '{3, 0, 2, 0, 0, -1, 0, 0, 0, -1, frame.ctu_rows(), -1, -1, -1, 1});
endtask

// FIRST HALF NOT FETCHED
// Frame F is 128 wide at 80 cycles a line, so its row 1 is ready while row 0 is still in its
// fetch, which lasts eight slots from row_start(0) = ready(0) + D_READY. Frame N's chroma marker
// comes at t - 2 on a two-beat line, and its luma marker at t, 400 edges after F's row 1 became
// ready. N takes the free entry, but its first half is row 0's, so its marker overruns: N is
// closed at once, OVERRUN and FRAME_SHORT count at t + 3, the held line is dropped as
// NO_SOF_LINE at t + 3, and N's two luma lines count NO_SOF_LINE at their tlast. A frame after
// it is coded.
task automatic claim_overrun_case();
  bly_tb_frame first = make_frame("claim-first", "texture_256x64_10", 128, 32, 8, 0, 0);
  bly_tb_frame refused = make_frame("claim-overrun", "texture_256x64_10", 128, 32, 8, 32, 16);
  bly_tb_frame after = make_frame("claim-after", "texture_256x64_10", 128, 32, 8, 64, 0);
  longint unsigned t;
  longint unsigned fetch_last;
  first.line_period = 80;
  configure(first);
  clear_counters();
  run(first);
  t = first.row_ready(1) + 400;
  fetch_last = first.row_ready(0) + ROW_START_DELAY + (first.ctu_columns() - 1) * SLOT_CYCLES;
  if (first.row_ready(1) == 0 || t + 400 > fetch_last)
    report_error($sformatf("stimulus: marker at %0d is not well inside the fetch of row 0 (its last slot from %0d)",
                           t, fetch_last));
  refused.chroma_lead = 2;
  refused.chroma_delay = 0;
  refused.chroma_short_line = 0;
  refused.chroma_short_beats = 2;
  refused.luma_lines = 2;
  refused.sof_at = t - 2;
  refused.grant_expected = 1;
  fork
    launch(refused);
    read_at(t + 5, REG_IRQ_STATUS,
            1 << EVENT_OVERRUN | 1 << EVENT_FRAME_SHORT | 1 << EVENT_NO_SOF_LINE,
            1 << EVENT_OVERRUN | 1 << EVENT_FRAME_SHORT | 1 << EVENT_NO_SOF_LINE | 1 << EVENT_LINE_SHORT,
            "claim-overrun: IRQ_STATUS at t + 5");
  join
  close_frame(refused, t);
  open_frame = null;
  check_marker(refused, t, 1);
  wait_sent(refused);
  drain(4 * longint'(first.slot_offset) + 4 * row_period(first.width));
  expect_counter_set("claim-overrun", '{0, 0, 3, 1, 0, 1, 1, 0, 0, -1, 2, -1, -1, -1, 2});
  run_and_drain(after);
  expect_counter(EVENT_SLICE_SENT, 4);
  expect_counter(EVENT_FRAME_DONE, 3);
endtask

// The 4:2:0 frame before the cases makes it the last frame opened, so dropped held lines count.
task automatic test_chroma_queue(string which);
  bly_tb_frame frame = queue_frame("queue-before", 8, 8);
  configure(frame);
  run_and_drain(frame);
  case (which)
    "chroma_queue_join": queue_join_case();
    "chroma_queue_closed": queue_closed_case();
    "chroma_window_drops": begin
      window_out_case("window-four-lines", '{1, 1, 1, 1}, '{8, 9, 10, 11});
      window_out_case("window-line-at-m4", '{2, 2, 1}, '{8, 9, 10});
      new_marker_case();
    end
    "chroma_claim_overrun": claim_overrun_case();
    default: report_error({"no chroma queue case ", which});
  endcase
  print_counters({"after ", which});
endtask

initial begin
  wait (test_started);
  if (test_name inside {"chroma_queue_join", "chroma_queue_closed", "chroma_window_drops",
                        "chroma_claim_overrun"}) begin
    test_chroma_queue(test_name);
    finish_test();
  end
end
