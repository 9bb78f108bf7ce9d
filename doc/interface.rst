Interface specification
=======================

Beauly-VENC takes 4:2:0 or 4:0:0 video on two AXI4-Stream inputs, codes it one 16-line row at a time
and sends every row as one slice in a time slot of fixed length on a 64-bit AXI4-Stream output.
Configuration, counters, the interrupt and the MIP table are reached over APB4. Everything at the
ports is synchronous to the single clock ``clk`` (480 MHz), the time base included.

This document is the reference for everything seen at the ports and registers. The coded payload is
in the Bitstream specification, and the QP of every CTU in Rate control.

We count time in rising edges of ``clk``. A transfer happens at the edge where its valid and ready
are both sampled high, and "cycle ``t``" means the edge ``t``. A register or output that changes at
edge ``e`` holds its new value from just after ``e``, so a port samples it at edge ``e + 1`` at the
earliest.

Ports
-----

The top module is ``bly_venc_top`` with the parameter ``MAX_WIDTH`` (3840 for the tests and
``make synth``, 1280 for ``make pnr``).

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - 480 MHz clock
   * - ``rst_n``
     - in
     - 1
     - video core reset, active low
   * - ``preset_n``
     - in
     - 1
     - APB and register reset, active low
   * - ``s_luma_tvalid``, ``s_luma_tready``, ``s_luma_tlast``
     - in, out, in
     - 1
     - luma stream handshake, ``tlast`` on the last beat of every line
   * - ``s_luma_tdata``
     - in
     - 32
     - two samples, left in bits 15:0 and right in bits 31:16, right-aligned at the bit depth
   * - ``s_luma_tuser``
     - in
     - 1
     - first beat of a frame
   * - ``s_chroma_tvalid``, ``s_chroma_tready``, ``s_chroma_tlast``
     - in, out, in
     - 1
     - chroma stream handshake, ``tlast`` on the last beat of every chroma line
   * - ``s_chroma_tdata``
     - in
     - 32
     - one pair, Cb in bits 15:0 and Cr in bits 31:16, right-aligned at the bit depth
   * - ``s_chroma_tuser``
     - in
     - 1
     - first chroma beat of a frame
   * - ``time_ns``
     - in
     - 64
     - time base in nanoseconds
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``paddr``
     - in
     - 16
     - APB4 byte address
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection type, accepted and ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``m_slice_tvalid``, ``m_slice_tready``, ``m_slice_tlast``
     - out, in, out
     - 1
     - slice stream handshake, ``tlast`` on the last beat of every slot or on a closing beat
   * - ``m_slice_tdata``
     - out
     - 64
     - eight bytes, byte 0 of the beat in bits 7:0
   * - ``m_slice_tuser``
     - out
     - 2
     - bit 0 on the first (header) beat of a slice, bit 1 on a closing beat
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set

Input streams
-------------

A luma line of width ``w`` is ``ceil(w / 2)`` beats with ``tlast`` on the last one. Each beat carries
two horizontally adjacent samples, the left one in bits 15:0. Chroma line ``j`` carries ``ceil(w / 2)``
Cb/Cr pairs and belongs to luma lines ``2j`` and ``2j + 1``. The ISP sends chroma only for even luma
lines, so a frame of height ``h`` has ``ceil(h / 2)`` chroma lines. Samples are taken from bits 11:0 of
each lane and clipped to the largest value of the frame's bit depth.

The first beat of every frame carries ``tuser[0]`` on the luma stream, and the first chroma beat of
the frame carries ``tuser[0]`` on the chroma stream. Each stream restarts its line count on its own
marker, so a short or broken frame on one stream never shifts the lines of the next frame on the
other. A marker counts on every beat that carries it, also inside a line. The line in progress on
that stream is then dropped with no line event, and the marked beat is the first beat of line 0 of
the new frame.

The input never stalls the ISP. Both ``tready`` outputs are low while the video core is in reset or
in its warning cycle, rise one cycle after the core reset is released and then stay high in every
mode until the next core reset. While the last frame opened is 4:0:0, the chroma stream is accepted
and discarded without any count, markers included, except a marker that pairs in the lead window of
a 4:2:0 frame.

Start of frame and pairing
~~~~~~~~~~~~~~~~~~~~~~~~~~

A luma beat with ``tuser[0]`` is a start of frame. While ``CTRL.ENABLE`` is set it is numbered and
either opens a frame or is refused (see Frame contexts below). ``time_ns`` is sampled in the cycle the
beat is accepted and becomes the frame's capture time. A start of frame always closes the frame that
is still open on the luma stream.

A chroma frame is paired with the luma frame that was opened last and has no chroma yet, provided
the chroma marker is accepted before the cycle in which the ``tlast`` of that frame's luma line 15
is accepted. The chroma marker may also arrive up to ``CHROMA_LEAD`` = 4 cycles before the luma
marker, in which case it pairs with the frame that marker opens. A chroma marker that finds no luma
frame to pair with opens nothing, and its lines are dropped.

With the chroma marker at edge ``m``, a luma start of frame at edges ``m`` to ``m + 4`` pairs with
it. Chroma lines that end at edges ``m`` to ``m + 3`` are held until then. There are at most
``CHROMA_LEAD`` of them, each of at most ``CHROMA_LEAD`` beats and therefore short. When the start of
frame opens the frame, the held lines become its chroma lines 0, 1 and so on. From that edge on,
chroma lines are written one per cycle in the order of the lines, and a line that ends while
earlier lines wait is written behind them. A waiting line whose frame is closed by a start of frame
or an overrun still takes its turn and counts as a line of that frame. A luma start of frame is
handled before the chroma beat of the same edge, so a chroma line that ends at the edge of the start
of frame is not held, and a line that ends at ``m + 4`` with no start of frame at that edge can no
longer pair.

The held lines are dropped without pairing in three cases: the window runs out at ``m + 5``, another
chroma marker arrives, or the luma start of frame cannot take the row buffer half for its first
row (see Errors). A refused start of frame pairs nothing, and the window then runs out. A 4:0:0 frame
opened in the window also drops the held lines. Events, counters and interrupt gives the edges at
which held and dropped lines are counted.

The largest skew between the streams is set by the row buffer. Chroma line ``8n + 7`` (or the
frame's last chroma line) must complete before the first beat of luma line ``16n + 32`` is
accepted, and luma line ``16n + 15`` must complete before the first beat of chroma line ``8n + 16``.
A stream that falls further behind causes an overrun.

Row ready
~~~~~~~~~

Row ``n`` of a frame is ready when both its components are complete: luma line ``16n + 15`` (or the
frame's last line) and, in 4:2:0, chroma line ``8n + 7`` (or the last chroma line). ``ready(n)`` is the
cycle in which the beat with ``tlast`` that completes the later of the two is accepted. A frame is
closed when its last row is ready, or earlier by the next start of frame or an overrun.

The rows of a frame take the two halves of the row buffer in turn. A frame's first row takes the
half after the one whose row became ready last, half 0 after a core reset.

Output stream
-------------

Each ready row gives one slice, and each slice owns a slot of exactly ``SLOT_BEATS`` beats on
``m_slice``. With ``m_slice_tready`` high, beat ``i`` of the slot of row ``n`` is transferred in cycle
``slot_start(n) + i`` for ``i`` from 0 to ``SLOT_BEATS - 1``, with no gap. ``m_slice_tvalid`` is low
outside slots. The slot contains the header (4 beats), the payload and padding:

- beat 0 carries ``tuser[0]``, and no other beat does;
- the payload starts at beat 4 and takes ``ceil(L / 8)`` beats for a payload of ``L`` bytes;
- bytes after the payload in its last beat, and every later beat, are zero;
- beat ``SLOT_BEATS - 1`` carries ``tlast``, and no other beat of a slot does.

``SLOT_BEATS = 4 + ceil(B / 64)``, where ``B = bpp16 x W_pad`` is the slice budget in bits and
``W_pad`` is the width rounded up to a multiple of 16. The payload never exceeds ``B`` bits.

Slice header
~~~~~~~~~~~~

The header is 32 bytes in beats 0 to 3. Multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - value
   * - 0 to 3
     - sync word
     - ``0x53594C42`` (the bytes ``B``, ``L``, ``Y``, ``S``)
   * - 4 to 7
     - frame number
     - number of the frame, see ``FRAME_NUMBER``
   * - 8 to 15
     - capture time
     - ``time_ns`` sampled with the frame's start-of-frame beat
   * - 16 to 17
     - row
     - CTU row index ``n``, 0 at the top of the picture
   * - 18 to 19
     - payload length
     - ``L`` in bytes
   * - 20
     - slice QP
     - ``QP(0)``, the QP' that rate control gives the row's first CTU
   * - 21
     - tool flags
     - bit 0 MIP, bit 1 MTS, bit 2 dependent quantization, bit 3 prediction from the row above,
       bit 4 chroma 4:2:0, bits 7:5 zero
   * - 22
     - bit depth
     - bits 1:0 the bit depth code (0 for 8, 1 for 10, 2 for 12), bits 7:2 zero
   * - 23
     - slice flags
     - bit 0 late row (see Row start), bits 7:1 zero
   * - 24 to 25
     - width
     - frame width in pixels
   * - 26 to 27
     - height
     - frame height in pixels
   * - 28
     - bpp16
     - target bits per pixel in sixteenths
   * - 29
     - base QP
     - ``CFG_RATE.BASE_QP`` of the frame
   * - 30
     - header version
     - 1
   * - 31
     - reserved
     - zero

Every field except row, payload length, slice QP and the late flag is the same in all slices of a
frame. The tool flags, bit depth, width, height, bpp16 and base QP are the frame's latched
configuration.

The slice QP holds ``QP(0)`` also when CTU 0 is coded as a fallback CTU, which carries no QP of its
own, so a decoder can compare it with the coded QP only when CTU 0 is normal. The late flag follows
the timing of the row and not its coded data. It is 1 when the row started late and 0 otherwise.

Cut slices
~~~~~~~~~~

A beat that is not transferred in its cycle because ``m_slice_tready`` is low cuts the slice. The
beat stays on the bus unchanged, as AXI4-Stream requires, until it is transferred. In the cycle after
that, a closing beat follows with ``tlast`` high, ``tuser`` = 2'b10 and ``tdata`` zero, and it is held
until it is transferred. The rest of the slot is discarded. The cut is counted once
(``CNT_SLICE_CUT``) and raises ``IRQ_STATUS.SLICE_CUT``.

If the stalled beat is the slot's last beat, it already carries ``tlast``, so no closing beat is
sent. The slice is then complete but late, and the stall is counted in ``CNT_LAST_BEAT_STALL`` and
raises ``IRQ_STATUS.LAST_BEAT_STALL`` instead of the cut.

A slot whose first cycle finds a stalled beat or a closing beat still on the bus is dropped whole.
Nothing of that slice is sent, it is counted (``CNT_SLICE_DROP``) and raises ``IRQ_STATUS.SLICE_DROP``.
A closing beat transferred in the very cycle a slot starts still drops that slot. The encoder keeps
coding in every case, so the next slot that finds the bus free is sent normally. A receiver that holds
an open slice discards it when it sees the next ``tuser[0]``.

Timing
------

Every CTU takes 448 cycles in each of the five pipeline stages. The slot of a row follows from input
timing and configuration alone.

.. list-table::
   :header-rows: 1

   * - name
     - value
     - meaning
   * - ``W``
     - ``ceil(width / 16)``
     - CTU columns of a row
   * - ``D_READY``
     - 16 cycles
     - earliest row start after ``ready(n)``
   * - ``R_MIN``
     - 5 slots
     - shortest row period
   * - ``P``
     - ``max(W, R_MIN) x 448`` cycles
     - row period of the pipeline
   * - ``T_FLUSH``
     - 64 cycles
     - coder flush and header assembly after the last CTU
   * - ``OFFSET``
     - ``CFG_OFFSET.SLOT_OFFSET``
     - slot start after row start
   * - ``OFFSET_MIN``
     - ``(W + 4) x 448 + T_FLUSH``
     - smallest legal offset
   * - ``OFFSET_MAX``
     - ``2 x P - SLOT_BEATS - D_READY``
     - largest legal offset, so that a row that is not late sends its last beat before
       ``ready(n) + 2 x P``

Row start
~~~~~~~~~

Rows start in the order in which they became ready, across frames. Row ``n`` starts at

::

   row_start(n) = max( ready(n) + D_READY,
                       row_start(n-1) + P(n-1),
                       slot_end(n-1) - OFFSET(n),
                       slot_end(n-2) - 4 x 448 )

   slot_start(n) = row_start(n) + OFFSET(n)
   slot_end(n)   = slot_start(n) + SLOT_BEATS(n)

Here ``n-1`` and ``n-2`` are the two rows started before row ``n``, of whichever frame, and ``P``,
``OFFSET`` and ``SLOT_BEATS`` are taken from the configuration of the frame each row belongs to. A
term that refers to a row started before the last core reset is left out.

- The second term keeps the pipeline stages of consecutive rows apart.
- The third term keeps a frame's first slot clear of the previous frame's last slot when the width
  or the offset changes. Inside a frame it never wins, because ``SLOT_BEATS < P``.
- The fourth term keeps code from writing the slice buffer half that the slot of row ``n-2`` is still
  reading. Inside a frame it never wins, because ``OFFSET <= OFFSET_MAX``.

A row is late when it starts after ``ready(n) + D_READY``. Its slot moves with it. It is counted
(``CNT_ROW_LATE``), raises ``IRQ_STATUS.ROW_LATE`` and has the late flag set in its header.

At 3840 x 2160 and 30 frames per second with 3 bits per pixel, ``P`` is 107,520 cycles,
``OFFSET_MIN`` is 109,376, ``SLOT_BEATS`` is 2,884 and ``OFFSET_MAX`` is 212,140.

Frame contexts and configuration
--------------------------------

Configuration is written to shadow registers, which have no effect on their own. Writing
``CTRL.COMMIT`` copies every shadow register into the pending bank in that one cycle, and
``STATUS.COMMIT_PENDING`` reads 1 from then on. A later commit replaces the pending bank whole. Shadow
writes after a commit change only the shadow registers, so no frame ever sees part of one commit and
part of another.

A start of frame whose beat is transferred at edge ``t`` is taken in two steps. Whether it is
numbered, and whether a frame context entry is free for it, is decided from ``CTRL.ENABLE`` and the
entries in use as they stand after edge ``t - 1``. The registers and the frame contexts then take it
at edge ``t + 1``: the bank, its range check and ``FRAME_NUMBER`` are those that stand after edge
``t``, and the entry, ``FRAME_NUMBER`` and ``COMMIT_PENDING`` change at ``t + 1``. The capture time is
still ``time_ns`` of the cycle in which the beat is transferred.

The bank is range-checked in the ``COMMIT_SETTLE`` = 5 cycles after the commit. A start of frame at
edge ``t`` takes the pending bank if its commit completed at edge ``t - 4`` or earlier. The bank then
becomes the active configuration and ``COMMIT_PENDING`` clears. Any other start of frame takes the
active configuration, which is the bank taken by the last start of frame, or the reset values if
there was none, and a pending bank stays pending. A frame that follows no new commit therefore reuses
the last committed configuration.

A start of frame while ``CTRL.ENABLE`` is set is numbered and then handled as follows.

.. list-table::
   :header-rows: 1

   * - condition
     - outcome
   * - both frame context entries are in use
     - no frame is opened and its lines are dropped, ``CNT_FRAME_DROP``, ``IRQ_STATUS.FRAME_DROP``,
       a pending bank stays pending
   * - the configuration it takes is out of range
     - no frame is opened and its lines are dropped, ``CNT_CONFIG_ERROR``, ``IRQ_STATUS.CONFIG_ERROR``,
       the bank is taken
   * - otherwise
     - the frame opens in the free entry with the lower index, and the configuration, the frame
       number and the capture time are latched into it

The first row whose condition holds applies.

A configuration is in range when all of these hold:

- ``64 <= WIDTH <= MAX_WIDTH`` of the build and ``WIDTH`` is even;
- ``16 <= HEIGHT <= 2160`` and ``HEIGHT`` is even;
- ``BIT_DEPTH`` is 0, 1 or 2;
- ``16 <= BPP16 <= 48``;
- ``BASE_QP <= 51 + 12 x BIT_DEPTH``, the largest QP' of the bit depth;
- ``OFFSET_MIN <= SLOT_OFFSET <= OFFSET_MAX``.

An entry stays in use until its frame is closed and every row of it that became ready has reached
its ``slot_end``. A frame that was closed in its first row, before any row was ready, is freed as
soon as it is closed, and so is a frame whose last slot ended before the closure was detected.
Release of an entry raises ``IRQ_STATUS.FRAME_DONE`` and counts in ``CNT_FRAME_DONE``. An entry
released at the edge ``t`` of a start of frame, or later, is not free for that start of frame.

Clearing ``CTRL.ENABLE`` refuses further starts of frame without numbering or counting them. The
frame in progress is finished with the configuration it latched. A start of frame refused this way
still closes a frame that was left short, as in Errors, so its entry is released and
``STATUS.BUSY`` falls. A frame that stops short with no later start of frame stays open until a
core reset.

Registers
---------

Registers are 32 bits wide at word-aligned byte addresses. The slave has no wait states outside
reset, except one on every write to the MIP table window, so ``pready`` is otherwise high in the
access phase. The response signals are specified in the access phase only, and ``pready`` may be
high in a setup phase that a wait state follows. In every cycle in which the register reset is
asserted inside or warning, ``pready`` is low. A write changes only the bytes whose ``pstrb`` bit is
set. Reserved bits read as zero and ignore writes. The following accesses complete with ``pslverr``
high and change nothing: an address that is not in the map, an address with bits 1:0 not zero, a
write to a read-only register, a read of the MIP table window and a refused MIP table write. A read
with ``pslverr`` returns zero.

A read that completes at edge ``c`` returns the register as it stood after edge ``c - 2``, which is
its value in the setup phase, because the read data is registered at the edge that ends the setup
phase. A change at edge ``c - 1`` or ``c`` is therefore seen only by a later read. The rule also
holds for a read that ``pready`` holds during a register reset. ``STATUS.CORE_RESET`` is the one
exception (see Register timing).

A write that completes at edge ``w`` takes effect at edge ``w``. The written value is returned by a
read that completes at ``w + 2`` or later, which is the next read when the two are back to back.
A write to ``CTRL`` with ``pstrb[0]`` set writes ``ENABLE`` from bit 0 in every case, so a commit
that must leave the encoder enabled writes 0x3.

.. list-table::
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - contents
   * - 0x000
     - ``ID``
     - RO
     - 0x424C5901
     - block identifier and version
   * - 0x004
     - ``CTRL``
     - RW
     - 0
     - bit 0 ``ENABLE``, bit 1 ``COMMIT`` (write 1 to commit, reads as ``COMMIT_PENDING``)
   * - 0x008
     - ``STATUS``
     - RO
     - 0
     - status of the core and the banks, see below. ``BUSY``, ``CTX0_USED``, ``CTX1_USED`` and
       ``CORE_RESET`` follow the core and are not reset by ``preset_n``, so the reset value holds
       only after both resets and until ``SHADOW_VALID`` rises
   * - 0x00C
     - ``FRAME_NUMBER``
     - RO
     - 0
     - number that the next start of frame receives, counting up by one and wrapping from
       0xFFFF_FFFF to 0
   * - 0x010
     - ``CFG_SIZE``
     - RW
     - 0x02D0_0500
     - bits 11:0 ``WIDTH`` (1280), bits 27:16 ``HEIGHT`` (720)
   * - 0x014
     - ``CFG_FORMAT``
     - RW
     - 0x0000_0810
     - bits 1:0 ``BIT_DEPTH``, bit 4 ``CHROMA_420``, bit 8 ``MIP_EN``, bit 9 ``MTS_EN``, bit 10
       ``DQ_EN``, bit 11 ``INTER_ROW_EN``
   * - 0x018
     - ``CFG_RATE``
     - RW
     - 0x0000_2020
     - bits 5:0 ``BPP16`` (32), bits 14:8 ``BASE_QP`` (32)
   * - 0x01C
     - ``CFG_OFFSET``
     - RW
     - 0x0000_9340
     - bits 19:0 ``SLOT_OFFSET`` in cycles (37,696, the smallest offset at the reset width)
   * - 0x020
     - ``IRQ_STATUS``
     - W1C
     - 0
     - one bit per event, see below
   * - 0x024
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits as ``IRQ_STATUS``
   * - 0x028
     - ``LAST_SLICE``
     - RO
     - 0
     - bits 15:0 payload length and bits 23:16 row of the last slice whose slot was not dropped
   * - 0x040 to 0x078
     - ``CNT_*``
     - RC by write
     - 0
     - event counters, see below
   * - 0x07C
     - ``CNT_PAYLOAD_BYTES``
     - RC by write
     - 0
     - sum of ``L`` over slices whose slot was not dropped
   * - 0x080
     - ``CNT_BUDGET_BYTES``
     - RC by write
     - 0
     - sum of ``B / 8`` over the same slices
   * - 0x1000 to 0x23FF
     - ``MIP_TABLE``
     - WO
     - kept
     - MIP weight table, 1,280 words

The four ``CFG_*`` registers are shadow registers. Their reset values form a legal configuration
for both builds.

.. list-table::
   :header-rows: 1

   * - ``STATUS`` bit
     - name
     - meaning
   * - 0
     - ``BUSY``
     - a frame context entry is in use
   * - 1
     - ``COMMIT_PENDING``
     - a committed bank waits for a start of frame
   * - 2
     - ``CTX0_USED``
     - entry 0 is in use
   * - 3
     - ``CTX1_USED``
     - entry 1 is in use
   * - 4
     - ``CORE_RESET``
     - the video core is in reset or in its reset warning cycle
   * - 5
     - ``SHADOW_VALID``
     - the shadow registers form a legal configuration, see Register timing

Register timing
~~~~~~~~~~~~~~~

The table gives the edge at which each register that hardware changes takes its new value. Here
``w`` is the edge at which the write completes, ``t`` the edge at which the start-of-frame beat is
transferred, and ``slot_start`` and ``slot_end`` are those of the Timing section. A read sees the
change if it completes at the edge given plus 2 or later.

.. list-table::
   :header-rows: 1

   * - register or bit
     - changes at edge
     - notes
   * - ``CTRL.ENABLE``, ``CFG_*``, ``IRQ_ENABLE``
     - ``w``
     - the written bytes only
   * - ``STATUS.SHADOW_VALID``
     - ``w + 4``
     - after edge ``e + 4`` it describes the shadow registers as they stood after edge ``e``. After
       ``preset_n`` it rises at the eighth edge after ``preset_n`` rises, so a read that completes
       at the tenth edge or later returns it set
   * - ``STATUS.COMMIT_PENDING`` (``CTRL.COMMIT``)
     - set at ``w`` of the commit, cleared at ``t + 1`` of the start of frame that takes the bank
     - a commit that completes at that edge ``t + 1`` leaves it set
   * - ``STATUS.BUSY``, ``CTX0_USED``, ``CTX1_USED``
     - set at ``t + 1`` of the start of frame that opens the entry, cleared when the entry is
       released
     - release is at the later of ``slot_end`` of the last row of the frame that became ready and
       edge ``x + 3``, where ``x`` is the edge of the beat that closes the frame (the ``tlast`` beat
       that completes its last row, the next start-of-frame beat, or the beat that overruns). It is
       ``x + 4`` when the frame's own start-of-frame beat overruns. Two frames closed at one
       edge are released one edge apart
   * - ``STATUS.CORE_RESET``
     - not a register
     - a read that completes at edge ``c`` returns 1 when the core is in reset or in its warning
       cycle between edges ``c - 1`` and ``c``. With ``rst_n`` falling before edge 1, reads that
       complete at edge 4 or later return 1. With ``rst_n`` rising before edge 1, reads that complete
       at edge 5 or later return 0
   * - ``FRAME_NUMBER``
     - ``t + 1`` of every numbered start of frame
     - refused frames are numbered too, see Frame contexts and configuration
   * - ``IRQ_STATUS`` bit and its counter
     - ``K`` of the event
     - see Events, counters and interrupt
   * - ``LAST_SLICE``
     - ``slot_start`` of a slot that is not dropped
     -
   * - ``CNT_PAYLOAD_BYTES``, ``CNT_BUDGET_BYTES``
     - ``slot_start + 1`` of a slot that is not dropped
     -
   * - ``irq``
     - one edge after the ``IRQ_STATUS`` or ``IRQ_ENABLE`` change
     -

Events, counters and interrupt
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every event has a bit in ``IRQ_STATUS`` and ``IRQ_ENABLE`` and a counter at ``0x040 + 4 x bit``.

.. list-table::
   :header-rows: 1

   * - bit
     - counter
     - event
   * - 0
     - ``CNT_LINE_SHORT``
     - a line ended with fewer beats than the width needs
   * - 1
     - ``CNT_LINE_LONG``
     - a line had more beats than the width needs
   * - 2
     - ``CNT_NO_SOF_LINE``
     - a line arrived with no open frame and was dropped
   * - 3
     - ``CNT_FRAME_SHORT``
     - a frame was closed before its last line (start of frame, overrun)
   * - 4
     - ``CNT_EXTRA_LINE``
     - a line beyond the frame height was dropped
   * - 5
     - ``CNT_ROW_LATE``
     - a row started late
   * - 6
     - ``CNT_OVERRUN``
     - the input overran the row buffer
   * - 7
     - ``CNT_CONFIG_ERROR``
     - a start of frame took an out-of-range configuration
   * - 8
     - ``CNT_FRAME_DROP``
     - a start of frame found no free frame context
   * - 9
     - ``CNT_FALLBACK``
     - a CTU was replaced by its fallback at commit
   * - 10
     - ``CNT_SLICE_SENT``
     - a slot was started on the bus
   * - 11
     - ``CNT_SLICE_CUT``
     - a slice was cut
   * - 12
     - ``CNT_SLICE_DROP``
     - a slot was dropped
   * - 13
     - ``CNT_LAST_BEAT_STALL``
     - the last beat of a slot was stalled
   * - 14
     - ``CNT_FRAME_DONE``
     - a frame context entry was released

The line events (bits 0, 1, 2 and 4) are counted once per line and stream. ``NO_SOF_LINE`` is not
counted while ``CTRL.ENABLE`` is clear. A line counts as ``NO_SOF_LINE`` whenever no frame is open on
its stream when its ``tlast`` is taken. This includes the line in which an overrun closes a frame
and every later line of that frame, and the lines after a start of frame that opened no frame
(``CONFIG_ERROR`` or ``FRAME_DROP``). Held chroma lines that are dropped without pairing (see Start of
frame and pairing) count as ``NO_SOF_LINE`` as well, unless the drop is caused by a 4:0:0 frame or
happens while the last frame opened is 4:0:0, in which case they are discarded without a count.
Lines past the height of a frame that was closed by its last row count as ``EXTRA_LINE`` instead.

An event sets its ``IRQ_STATUS`` bit and adds to its counter at one edge, ``K``, counted as in the
table from the port event that causes it. The edges are fixed by the pipeline and do not depend on
the configuration.

.. list-table::
   :header-rows: 1

   * - counter
     - ``K``
     - counted from
   * - ``LINE_SHORT``, ``LINE_LONG``
     - ``x + 4`` for a luma line, ``w + 4`` for a chroma line
     - ``x``, the edge at which the ``tlast`` beat of the line is transferred, or for a held chroma
       line the edge of the luma start of frame that pairs it. A chroma line is written at
       ``w = max(x, w' + 1)``, ``w'`` being the edge at which the chroma line before it was written
   * - ``NO_SOF_LINE``, ``EXTRA_LINE``
     - ``x + 3``, and ``max(x + 3, K' + 1)`` for a chroma ``NO_SOF_LINE``
     - ``x``, the edge of the ``tlast`` beat. A dropped held line takes as ``x`` the edge of its
       drop: ``m + CHROMA_LEAD + 1`` when the window of its chroma marker at ``m`` runs out, the
       edge of the next chroma marker, or the edge of the luma start of frame that cannot take its
       first half. ``K'`` is the edge of the chroma ``NO_SOF_LINE`` counted before it
   * - ``FRAME_SHORT``
     - ``x + 3``
     - ``x``, the edge of the start-of-frame beat or of the beat that overruns
   * - ``OVERRUN``
     - ``x + 3``
     - ``x``, the edge of the first beat that finds its row buffer half holding another row
   * - ``CONFIG_ERROR``, ``FRAME_DROP``
     - ``t + 3``
     - ``t``, the edge of the start-of-frame beat
   * - ``ROW_LATE``
     - ``row_start + 2``
     - ``row_start`` of the late row, which is ``slot_start - OFFSET``
   * - ``FALLBACK``
     - in the reconstruct slot of the CTU
     - no port event. It is counted before ``slot_start`` of the CTU's row
   * - ``SLICE_SENT``, ``SLICE_DROP``
     - ``slot_start + 1``
     - ``slot_start``, the edge at which beat 0 of the slot is due
   * - ``SLICE_CUT``, ``LAST_BEAT_STALL``
     - ``x + 2``
     - ``x``, the first edge at which a beat of the slot is offered with ``m_slice_tready`` low
   * - ``FRAME_DONE``
     - one edge after the release
     - release as for ``STATUS.BUSY`` in Register timing

Held lines count in the order of their lines, one edge apart. The chroma ``NO_SOF_LINE`` events
are counted one per edge in the order of the lines as well, so the held lines of a window that runs
out count from ``m + CHROMA_LEAD + 4``, and a frameless chroma line that ends behind them counts
after them.

When both streams raise the same event at one edge, the second is counted at ``K + 1``, and so is
the second of two releases at one edge. Up to three
events of one kind can wait. Only lines of one or two beats on both streams can exceed that, and the
events beyond it are lost. Events of the core are not counted from the warning cycle of ``rst_n``
until the core leaves reset.

Counters are 32 bits and saturate at 0xFFFF_FFFF, so they never wrap. The fill counters saturate in
the same way. A write with any ``pstrb`` bit set clears a counter, whatever the data. Writing 1 to
a status bit clears it. ``irq`` is the OR of ``IRQ_STATUS & IRQ_ENABLE``, registered, so it follows a
change of either one edge later.

.. list-table::
   :header-rows: 1

   * - counter clear or W1C completes at
     - counter afterwards
     - ``IRQ_STATUS`` bit afterwards
   * - ``K - 1`` or earlier
     - 1
     - set
   * - ``K``
     - 1
     - set
   * - ``K + 1`` or later
     - 0
     - clear

For the fill counters the counter holds the byte amount of the slot instead of 1.

MIP table window
~~~~~~~~~~~~~~~~

Word ``a`` of the window (byte address ``0x1000 + 4a``) holds table bytes ``4a`` to ``4a + 3``, byte
``4a`` in bits 7:0. The table layout is that of the Decoding process. A write must have ``pstrb`` =
4'hF. Every write to the window has one wait state, so its access phase lasts two cycles whether it
is accepted or refused. Every write to 0x1000 to 0x23FF has it, a misaligned one too. A write is
refused if ``CTRL.ENABLE`` or ``STATUS.BUSY`` is set in its setup cycle or in the first cycle of its
access phase, if ``STATUS.CORE_RESET`` is set in either cycle of its access phase, or when ``pstrb``
is not 4'hF. Software can therefore poll ``CTRL.ENABLE``, ``STATUS.BUSY`` and ``STATUS.CORE_RESET``
to know that a load will be taken. The window cannot be read. The table keeps its contents through
both resets. It has no reset value, so software must write all 1,280 words before it sets
``MIP_EN``.

Resets
------

``rst_n`` and ``preset_n`` are asynchronous inputs, each synchronized inside in both directions. A
reset must be held low for at least four cycles, and ``clk`` must run while either reset is low.
Assertion reaches the logic at the fourth edge after ``rst_n`` or ``preset_n`` falls, so transfers
completed before that edge are taken and then lost with the reset. At the third edge a one-cycle
warning starts, in which no RAM is enabled and no state passes between the two reset domains,
except that a start of frame transferred at the edge at which the warning of ``preset_n`` starts
still takes its bank and frame number in that warning cycle (see below). Release reaches the logic at the fourth edge after the input rises. A start of frame is refused and
not numbered when it is transferred at the edge at which the warning of ``rst_n`` starts, or in the
warning cycle of ``preset_n``, because ``CTRL.ENABLE`` reads as clear there.

Every stream port is held quiet from the warning cycle of ``rst_n``. With ``rst_n`` falling before
edge 1, ``s_luma_tready``, ``s_chroma_tready`` and ``m_slice_tvalid`` are low between edges 3 and 4
and stay low until after release, so the last transfer on any stream is at edge 3. A slice beat
that is not transferred by edge 3 is withdrawn without a closing beat.

A start-of-frame beat transferred at an edge before the warning of ``rst_n`` starts is taken,
numbered (or refused with its event counted) and then lost with the reset, so no slice of that frame
is sent. The one exception is a beat at the edge just before the warning starts (edge 2), whose
``CONFIG_ERROR`` or ``FRAME_DROP`` would be counted in the warning cycle and is therefore lost. A
beat transferred at the edge at which the warning starts (edge 3) is refused and not numbered. A
start of frame that the ISP holds at the port through the reset is transferred at the sixth edge
after ``rst_n`` rises, when ``tready`` is first high, and is handled as any other.

A start of frame transferred at the edge at which the warning of ``preset_n`` starts is taken by
the frame contexts in that warning cycle. Its frame opens with the bank and frame number as they
stand before the register reset, and the number is lost with ``FRAME_NUMBER``.

.. list-table::
   :header-rows: 1

   * - effect
     - ``rst_n`` alone
     - ``preset_n`` alone
   * - registers, pending and active banks
     - kept
     - reset values, ``ENABLE`` cleared
   * - counters, ``IRQ_STATUS``, ``IRQ_ENABLE``, ``FRAME_NUMBER``, ``LAST_SLICE``
     - kept, events of the core are not counted while it is in reset
     - cleared
   * - ``irq``
     - unchanged
     - low
   * - MIP table
     - kept
     - kept
   * - frame contexts, rows, slots, slice buffer
     - cleared, every frame in flight is abandoned
     - kept, the frame in progress finishes with its latched configuration
   * - ``s_luma_tready``, ``s_chroma_tready``
     - low from the warning cycle
     - unchanged
   * - ``m_slice_tvalid``
     - low from the warning cycle, a slice in transmission is abandoned without a closing beat
     - unchanged
   * - ``pready``
     - unchanged
     - low
   * - first transfer after release
     - a stream beat at the sixth edge after ``rst_n`` rises at the earliest, and the core waits for a
       start of frame on each stream
     - an access completes at the sixth edge after ``preset_n`` rises at the earliest

An APB access that arrives while the register reset is asserted inside, or in its warning cycle, is
held with ``pready`` low and completes normally after release. APB accesses during ``rst_n`` alone
complete normally, except that MIP table writes are refused. After ``preset_n`` the encoder is
disabled, so the core takes no start of frame until software sets ``ENABLE`` again.

Errors
------

.. list-table::
   :header-rows: 1

   * - event
     - outcome
   * - line shorter than the width
     - the rest of the line is replicated from its last sample, ``LINE_SHORT``
   * - line longer than the width
     - extra beats are dropped until ``tlast``, ``LINE_LONG``
   * - start of frame before the last line
     - the partial row is dropped with no slice, started rows finish, ``FRAME_SHORT``
   * - lines beyond the height
     - dropped until the next start of frame, ``EXTRA_LINE`` once per line
   * - lines with no open frame, held chroma lines that pair with no frame
     - dropped, ``NO_SOF_LINE`` once per line
   * - input faster than the encoder
     - rows start late (``ROW_LATE``), and a write into a row buffer half not yet fetched closes the
       frame as short (``OVERRUN`` and ``FRAME_SHORT``). The rest of its lines are dropped as
       ``NO_SOF_LINE``. A luma start of frame whose first half has not been fetched yet overruns with
       its own beat, so the frame it opens is closed at once and its held chroma lines are dropped
       as ``NO_SOF_LINE``
   * - configuration out of range at start of frame
     - frame not encoded, input dropped until the next start of frame, ``CONFIG_ERROR``
   * - no free frame context at start of frame
     - frame not encoded, ``FRAME_DROP``
   * - ``m_slice_tready`` low inside a slot
     - slice cut, ``SLICE_CUT``, or ``LAST_BEAT_STALL`` on the last beat
   * - slot start with a stalled or closing beat on the bus
     - slice dropped, ``SLICE_DROP``
   * - CTU over its bit bound, coder cycles or bins at commit
     - fallback coding of the CTU, ``FALLBACK``
   * - MIP table write while enabled, busy or in core reset
     - ``pslverr``, table unchanged

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - requests in the same cycle
     - outcome
   * - event counted at ``K`` and W1C clear of its ``IRQ_STATUS`` bit completing at ``K``
     - the bit stays set. See Events, counters and interrupt for adjacent edges
   * - event counted at ``K`` and a write that clears its counter completing at ``K``
     - the counter reads 1 afterwards (or the byte amount for the fill counters). See Events,
       counters and interrupt for adjacent edges
   * - two events of one kind from the two input streams
     - both counted, see Events, counters and interrupt
   * - luma start of frame and a chroma beat
     - the start of frame is handled first. A chroma marker in that cycle pairs with it, and a line
       of a lead window that pairs with it and ends in that cycle is not held
   * - commit completing at ``t - 4`` or earlier and a start of frame at ``t``
     - the start of frame takes the committed bank
   * - commit completing at ``t - 3`` to ``t`` and a start of frame at ``t``
     - the start of frame takes the active configuration, the new bank stays pending for the next
       start of frame
   * - commit completing at ``t + 1`` of a start of frame at ``t``
     - the start of frame takes the bank it would have taken without the commit, and the new bank
       stays pending
   * - commit or shadow write completing at the edge of the ``tlast`` beat of a frame's last line
     - no effect on that frame, whose configuration was latched at its start of frame. The bank is
       taken by a start of frame at least 4 edges after the commit
   * - two starts of frame at ``t`` and ``t + 1``
     - the second sees the entry that the first opens as in use, and takes the next frame number
       and the active configuration that the first left
   * - shadow write while a commit is pending
     - the pending bank is unchanged
   * - start of frame and release of a frame context entry
     - the released entry is not available to that start of frame
   * - MIP table write and a start of frame
     - cannot meet, because the write is refused while ``ENABLE`` is set
   * - ``ENABLE`` cleared and a start of frame
     - the start of frame is handled with the value before the write
   * - closing beat transferred and slot start
     - the slot is dropped
   * - APB access and either reset
     - see Resets
