Input, fetch and line store
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The input unit (``bly_input``) takes the two pixel streams, checks every line and frame against the
frame context, and writes complete CTU rows into a ping-pong row buffer. Fetch reads one CTU per
slot out of the row buffer and sends it row by row to the CTU buffer copies of search, decide and
reconstruct, and the line store keeps the reconstructed row above for those three stages. Neither port ever stalls the ISP. ``s_luma_tready`` and
``s_chroma_tready`` are low during the core reset and in its warning cycle, rise one cycle after
the reset is released, and stay high from then on. Each is a flop of its sink, loaded from
``rst_warn_next``, so no path runs from the reset synchronizer through the unit to the port.

Streams and line checks
"""""""""""""""""""""""

A luma beat carries two samples and a chroma beat one Cb/Cr pair, so a line of width ``w`` needs
``ceil(w / 2)`` beats on either stream. Samples are taken from bits 11:0 of each lane and clipped to
the largest value of the frame's bit depth. Each line is stored as received, with its length and its
last stored sample, and fetch replicates that sample over the rest of the padded width. The same
mechanism therefore pads widths that are not a multiple of 16 and repairs short lines.

- A line that ends with fewer beats than ``ceil(w / 2)`` is a short line. It is kept and counted
  (``line_short``).
- Beats after the last one the width needs are dropped until ``tlast``, and the line is counted once
  (``line_long``).
- Luma lines beyond the frame height, and chroma lines beyond ``ceil(h / 2)``, are dropped until the
  next start of frame and counted once per line (``frame_long_line``).
- Lines that arrive with no open frame are dropped and counted once per line at their ``tlast``
  (``beat_without_sof``). This covers the time after reset, after a frame that was refused and after
  an overrun.

Lines are not counted while ``ctrl_core_enable`` is low. Each event is a one-cycle pulse in
``input_ctrl_events``. When both streams raise the same event in one cycle, the second pulse
follows in a later cycle, so the counters see every event. Up to three events of one kind can
wait, which only lines of one or two beats on both streams can exceed.

Frames and pairing
""""""""""""""""""

The input unit decides every start of frame itself, from its own ports into its own flops, so no
path runs from a port of the input through the frame contexts and back. Every beat is taken at the
port, decided on in s1, the cycle after the edge at which it is transferred, and packed and clipped
in s2, so the sinks write nothing of a beat before s2. The start of frame is decided in two steps.

- In the cycle in which a luma beat with ``tuser[0]`` is accepted, the input registers whether it is
  numbered (``ctrl_core_enable`` high, and no core reset warning in the next cycle by
  ``rst_warn_next``) and which entry it would take: the free entry with the lower index by
  ``ctrl_input_ctx_used``, where an entry granted in s1 of the same cycle counts as used.
- In s1 the frame is granted when an entry was free and ``reg_input_bank_valid`` is high. The new
  frame is opened with the geometry of ``reg_input_bank`` in that cycle, because its entry is only
  written at the end of it. The pairing of held chroma lines, the claim of the first half, and the
  width and bit depth that the beats of s1 are packed and clipped with in s2 all come from that
  bank, which is the bank the registers take at the end of s1. A numbered start of frame with no
  free entry raises ``no_free_context``, and one with a free entry but a bank out of range raises
  ``config_error``.

The registered request (``input_ctrl_sof_numbered``, ``input_ctrl_sof_open`` and
``input_ctrl_sof_ctx``) is seen by the registers and the frame contexts in s1 as well. They number
the frame, take the bank and write the entry at the edge that ends s1, from the same bank and range
check that the input used, so the two sides always agree. The frame contexts tell the sequencer
one edge later. The close of a frame that its own first beat overruns is therefore held in the
close queue for one cycle, so the sequencer sees the frame open before it sees it closed.

A start of frame always closes the frame that is still open. Rows of the old frame that are not
yet ready are dropped, and the new frame starts in the half that this frees. A refused start of
frame opens nothing, so the following lines are dropped as lines without a start of frame.

Chroma restarts its own line counter on its own ``tuser[0]``. We pair a chroma frame with the luma
frame that was granted last and has no chroma yet, provided the luma has not completed its first
row. The chroma marker may also precede the luma marker by at most ``CHROMA_LEAD`` (4) cycles, in
which case it pairs with the grant that follows. A chroma marker that finds no luma frame to pair
with opens nothing, and its lines are dropped and counted as above. Beats inside the lead window
keep all 12 bits and are clipped to the frame's bit depth when the pairing is made. While the last
granted frame is 4:0:0, every chroma beat is accepted and discarded without a count.

With the chroma marker at edge ``m``, a luma marker at edges ``m`` to ``m + 4`` pairs with it, so the
lead window holds the chroma beats of edges ``m`` to ``m + 3``. A line that ends there is short, and
it cannot be written yet because its half and bit depth are not known. Up to four lines of one
beat each can end in the window. The chroma sink holds them in a queue of ``CHROMA_LEAD`` entries,
each with room for ``CHROMA_LEAD`` Cb/Cr pairs and the line's beat count, and the frame unit keeps
the half and line index of every entry. The queue is a shift register read only at its head, so it
is not an array read by index.

When the luma marker pairs, the frame unit claims the frame's first half for row 0, and the held
lines become chroma lines 0, 1 and so on of the frame. The grant and the bank are decided in s1 of
the luma start-of-frame beat, so from s2 of that beat on the sink writes the head of the queue in
every cycle: word 0 of the line with its pairs clipped
to the frame's bit depth, and the line record with its length and last pair. Pairs past the length
are never read. Each held line is checked against the frame's width as it is written, so it counts
as ``LINE_SHORT``.

The sink has one write port into the row buffer and one into the line records, and it writes at
most one line per cycle. A chroma line that ends while lines wait in the queue is therefore not
written directly but joins the queue behind them. Lines are written, and their line events
counted, in the order of the lines. A chroma line is written at edge ``w = max(x, w' + 1)`` and
counts ``LINE_SHORT`` or ``LINE_LONG`` at ``w + 4``. Here ``x`` is the edge of its ``tlast``, or for
a line held in the lead window the edge of the luma start of frame that pairs it, and ``w'`` is the
edge at which the chroma line before it was written. For chroma line ``k`` of a frame opened at edge
``t`` this is ``max(x, t + k)`` whenever the queue held nothing of an earlier frame at ``t``, so
held lines count in the order of their lines, one edge apart, and a line that is not held counts
at its own ``tlast`` as before.

The queue stays small because it loses one line per cycle once its lines are paired:

- A line held in the window has at most ``CHROMA_LEAD`` beats. A line of a paired frame joins the
  queue only while an earlier line waits, and each of its beats before ``tlast`` took a cycle in
  which a waiting line was written, so it has at most ``CHROMA_LEAD`` beats as well. Every cycle
  adds at most one line, and one leaves whenever a paired line waits, so the queue never holds more
  than ``CHROMA_LEAD`` lines.
- The stream writes a full word on the eighth beat of a line. The seven beats before it emptied
  the queue, so a word write never meets a queued line.
- Chroma line ``k`` of a frame opened at ``t`` is written by ``t + k + 4`` or at its ``tlast``,
  whichever is later. Its row cannot be ready before luma line ``2k + 1`` and luma line 15 have
  ended (the height is at least 16), which is no earlier than ``t + max(2k + 1, 15)`` and never
  before ``t + k + 4``. A row is therefore never ready while one of its lines waits.

The checker asserts all three. A paired line stays queued when its frame is closed by a start of
frame or an overrun, and it is then written into the half that the frame freed. Any later frame
writes its lines behind it on the same port, so a late write never overwrites a line of a later
frame.

Lines of the window that do not pair are dropped from the queue at once. This happens when the
window runs out at edge ``m + 5``, when another chroma marker arrives and opens a
new window, and when the luma start of frame cannot claim its first half, in which case the luma
beat of that cycle overruns on the same half. Each dropped line counts as ``NO_SOF_LINE``, unless the
last granted frame is 4:0:0. A 4:0:0 grant drops them without a count. The frame unit sends the
chroma ``NO_SOF_LINE`` events one per cycle in the order they arise, from the cycle of the drop on,
so the lines of a window that runs out count from ``m + CHROMA_LEAD + 4``, one edge apart. A line
that ends at edge ``m + 4`` with no luma marker at that edge can no longer pair, because a luma
marker at an edge is handled before the chroma beat of the same edge. It is not queued and counts
after the held lines when the window runs out.

A row is ready when both its luma lines and its chroma lines of the same frame are complete. The
luma part ends with the ``tlast`` of line ``16n + 15`` or of the frame's last line, and the chroma
part with line ``8n + 7`` or line ``ceil(h / 2) - 1``. Because the chroma of a row arrives alongside
its even luma lines, chroma normally completes first. The frame is closed when its last row is
ready, or earlier by a start of frame or an overrun, and ``input_seq_frame_close`` then reports the
number of rows that were made ready.

.. list-table::
   :header-rows: 1

   * - rule
     - value
   * - row-ready pulse after the accepted beat that completes the row
     - exactly 2 cycles
   * - frame close
     - in the cycle of its last row-ready pulse or later, one close per cycle
   * - largest lead of the chroma marker over the luma marker
     - ``CHROMA_LEAD`` = 4 cycles
   * - chroma lines held in the sink
     - at most ``CHROMA_LEAD``, of at most ``CHROMA_LEAD`` beats each
   * - lines written per cycle and component
     - one, in the order of the lines
   * - latest chroma marker
     - before the luma frame completes its first row
   * - chroma frame still open at the next luma start of frame
     - its unready rows are dropped with the luma frame

Row buffer
""""""""""

The row buffer has two halves, each holding 16 luma lines and 8 chroma lines. Rows alternate
between the halves and continue alternating across frames, so a frame's first row goes into the
half after the last row of the frame before it. Each half is in one of three states:

- free, when fetch has released it,
- filling, from the first write of a row until both components of the row are complete,
- ready, until fetch has read the row's last CTU.

A write into a half that holds a different row which is filling or ready is an overrun. It is
counted (``overrun``), the frame is closed as short, and both streams drop their lines until the
next start of frame. At 4K30 the input delivers a row every 107,520 cycles, exactly ``P``. When
row ``n`` starts ``D_READY`` cycles after it is ready, fetch releases its half about 400 cycles
before the first line of row ``n + 2`` arrives.

We pack eight beats into one 192-bit word: 16 luma samples, or 8 Cb/Cr pairs with Cb in the low
12 bits of each pair. A word covers the columns of exactly one CTU. The sink writes a word when it is
full or at ``tlast``, so each port writes at most once every eight cycles except at the end of a
line. Word ``(line, column)`` sits at address ``line x 256 + column`` in luma and chroma alike (the
stride is 128 at ``MAX_WIDTH`` 1280), so the address needs no multiplier. Each sink assembles the
word in a 192-bit register, one beat per cycle, and writes it out whole. That register is a
pipeline stage and is never read by index.

The length and last sample of every line go into a record array per component beside the halves,
one word per line and half (``bly_sram_1r1w``, flops). A record is written only into the half being
filled and read only from a ready half, so the two ports never meet on a word.

Fetch
"""""

Fetch (``bly_fetch``) reads the half named by the token's frame context and row parity. Rows past
the picture's last line read that line again, and columns at or beyond a line's stored length take
its last stored sample. Each line word is read in the same cycle as its line record. The left column comes
from the previous CTU of the row. In the first column fetch copies the CTU's own column 0, so that
the entry never holds stale data.

.. list-table::
   :header-rows: 1

   * - fetch count
     - action
   * - 0
     - token arrives, half and line limits computed
   * - 1 to 16
     - luma line reads with their records, one per cycle, lines clamped to the picture
   * - 17 to 24
     - chroma line reads with their records
   * - 3 to 18
     - luma rows 0 to 15 replicated past their length and sent on the row stream (asserted)
   * - 19 to 26
     - chroma rows 16 to 23, one Cb and Cr row pair per cycle (asserted)
   * - 27
     - entry complete in every copy
   * - 28
     - half released when the token has ``last_col``

Chroma follows luma because a luma row takes all 16 banks of a copy in its cycle. The right column
of the CTU just fetched is held for the next one in three shift registers (16, 8 and 8 samples).
Every slot sends its rows in order, so the sample leaving a register always belongs to the row
being sent. They are pipeline registers of one slot's delay and are never read by index.

Row stream and stage copies
"""""""""""""""""""""""""""

Fetch sends one row per cycle on ``fetch_stage_row_valid`` and ``fetch_stage_row``
(``bly_ctu_row_t``), which ``bly_input`` passes out to the three stages. Each stage writes the
stream into its own ``bly_ctu_copy``, so the three copies always hold the same data.

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``entry``
     - CTU buffer entry of the token in fetch
   * - ``row``
     - plane row: 0 to 15 for luma, 16 to 23 for chroma rows 0 to 7
   * - ``samples``
     - a luma row in lanes 0 to 15, or Cb in lanes 0 to 7 and Cr in lanes 8 to 15
   * - ``left``
     - the left neighbour of the row: luma in ``left[0]``, or Cb in ``left[0]`` and Cr in
       ``left[1]``

A copy holds four entries. Its sample planes sit in a ``bly_plane_ram`` of 16 banks under the plane
map of the Storage section, and its left columns in a ``bly_sram_1r1w`` of one plane row per word,
so a row write never touches another row's word. A stage reads one row, column, aligned 4x4 block
or 8x8 beat of the entry named by its token per cycle, with the data two cycles later, and one left
word per cycle, with the data one cycle later.

The sequencer gives every token that fetch loads the count of fetch loads modulo 4 as its entry.
The count runs on across rows, frames and gaps and is cleared only by the core reset. A CTU in
search, decide or reconstruct was therefore loaded one, two or three loads before the CTU in fetch,
and its entry is never the one fetch writes. The checker asserts this for every stage.

Line store
""""""""""

The line store (``bly_line_store``) holds one reconstructed line of each component in one
single-port array of 384-bit words. Word ``c`` contains the 16 luma, 8 Cb and 8 Cr samples of CTU
column ``c``. At count 0 of a search, decide or reconstruct slot whose token has
``above_available``, the line store queues reads of words ``c - 1``, ``c`` and ``c + 1``, skipping
those outside the row, and delivers them as ``bly_above_t``. Words it skips are delivered as zero.
Reads are served one per cycle, reconstruct first and search last, and the delayed write of a
bottom row uses a cycle only when no read is waiting.

.. list-table::
   :header-rows: 1

   * - event
     - count of the requesting stage
   * - output register cleared, read request queued
     - 0
   * - last read issued, with the six reads of the other stages ahead of it
     - 9 at the latest
   * - data stable in the output register
     - 11 at the latest
   * - ``NBR_READY_COUNT``, data used
     - 24 to 447

The slack of 13 cycles covers the worst case of three stages starting in the same cycle, which
happens whenever their slots are in phase. A write never delays a read, because it only takes a
cycle in which no read is waiting. The checker asserts that every read has returned before
``NBR_READY_COUNT``.

Reconstruct sends the bottom row of CTU ``c`` after its commit. The line store keeps it in a
two-entry buffer until the next reconstruct slot has issued its reads, because that slot still needs
word ``c`` of the row above as its above-left sample. A bottom row with ``last_col`` is not held.
Search of row ``n + 1`` reads word ``c`` no earlier than ``R_MIN`` slots after reconstruct of row
``n`` held CTU ``c``, so the write has always drained by then. The checker keeps the row that last
wrote each word and asserts that a stage with ``above_available`` reads only words written by the
row above its own.

Memories
""""""""

Every RAM sits behind ``bly_sram_sp`` (single port) or ``bly_sram_1r1w``. An array of at most 4,096
bits is built from flops. A larger one is tiled from the ASAP7 macro shape that needs the fewest
macros, and of those the least area, with the word split across macros side by side and the depth
split by address. Read data is valid in the cycle after the read and undefined otherwise, because
the fakeram macros do not hold their output. An array within the flop limit can instead be read
directly, in the cycle of its address, as the plane RAM banks are. Every enable is forced low
while the reset warning (``rst_warn``) is high, so no macro sees an access in the cycle its clock
domain enters reset.
The register files are used with both clocks tied to ``clk`` and the write mask tied high.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits
     - macros at ``MAX_WIDTH`` 3840
     - macros at 1280
   * - luma row buffer, each half
     - 4,096 x 192 (2,048 x 192 at 1280)
     - 10 x fakeram7_2048x39
     - 5 x fakeram7_2048x39
   * - chroma row buffer, each half
     - 2,048 x 192 (1,024 x 192 at 1280)
     - 5 x fakeram7_2048x39
     - 4 x fakeram7_256x256
   * - line store
     - 240 x 384 (80 x 384 at 1280)
     - 2 x fakeram7_256x256
     - 2 x fakeram7_256x256
   * - line records, luma and chroma
     - 32 x 24 and 16 x 36
     - flops
     - flops
   * - CTU buffer copy, each of three
     - 16 banks of 96 x 12, and 96 x 24 for the left columns
     - flops
     - flops
   * - MIP table copy in search, decide and reconstruct, each
     - 80 x 512
     - 2 x fakeram7_256x256
     - 2 x fakeram7_256x256

The row buffer address strides are powers of two (256 words per line at 3840, 128 at 1280), so a
frame wider than ``MAX_WIDTH`` would overwrite other lines. The configuration check must refuse
such a width at start of frame.

Unit tests
""""""""""

The tests are self-checking Verilator testbenches with the bound checkers enabled, started from
random initial state. The input and line store tests run at ``MAX_WIDTH`` 3840 and again at 1280
(the input test with seed 1 only), so both macro tilings of the row buffer are exercised.

.. list-table::
   :header-rows: 1

   * - target
     - stimulus
     - checked against
   * - ``unit-input``
     - twelve frames per seed (seeds 1 to 4): widths 64 to 100 that are mostly not multiples of 16,
       heights 16 to 48, every bit depth, short and long lines, out-of-range samples, a 4:0:0
       frame with chroma sent, chroma markers 2, 4 and 6 cycles ahead of luma, a short frame, a long
       frame, a refused frame, lines before the first start of frame, an overrun, and a core reset
       between two lines and another inside a line
     - a Python reference written from the rules above, for every CTU buffer entry, the order of
       row-ready and close reports and every event count. The real frame contexts take the
       registered request, and each frame's bank is offered only from the edge of its
       start-of-frame beat on
   * - ``unit-mem``
     - the plane RAM with four planes and a CTU buffer copy, seeds 1 to 3: every legal position of
       every shape written with random masks and read back in each plane, 20,000 cycles of random
       writes and reads in the same cycle (half of them to another plane), writes under the reset
       warning, shapes off their grid, and fetch filling one entry while the stage reads the others
     - reference arrays in the testbench, and the bound checker of ``bly_plane_ram``, which
       recomputes the bank of every lane from the plane map and asserts one lane per bank for
       every legal shape
   * - ``unit-nbr``
     - five frames of 4 to 240 CTU columns, row periods of ``P`` plus 0, 1, 160, 311 and 447
       cycles, inter-row prediction on and off, and random accesses to both RAM wrappers at flop
       and tiled shapes with random reset warnings
     - the row above rebuilt by the testbench at counts 24 and 447, and plain arrays for the
       wrappers

The tests do not cover the saturation of waiting events or the encoder disabled during traffic.
Several chroma lines in the lead window are exercised by the top-level tests ``chroma_lead_lines``
(two lines, four lines, and a second line that ends at the luma marker), ``chroma_queue_join``
(lines that join the queue after the marker), ``chroma_queue_closed`` (queued lines of a frame
closed before they are written), ``chroma_window_drops`` (the drop of several window lines and a
line that ends at edge ``m + 4``) and ``chroma_claim_overrun`` (a luma start of frame that cannot
claim the first half for its held lines). No test expects a depth of waiting chroma
``NO_SOF_LINE`` events, which the Interface specification leaves open.
A column read that starts at row 16 returns, in its lanes 8 to 15, words past the entry, which the
reader must ignore. In the last entry these words lie past the banks, so their value is undefined.
