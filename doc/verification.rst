Verification
============

We verify Beauly-VENC at two levels. Each unit has its own self-checking testbench under
``dv/unit/<unit>/``, written by the unit's designer against a small reference written from the
specification. The whole encoder is run in one SystemVerilog testbench (``dv/tb/``) with
behavioural models of the devices around it, and every slice it sends is compared with the C encoder
model (``dv/model/``) and decoded by the separate C decoder (``dv/decoder/``). Expected values never
come from the design.

Where a unit reference and the C model both implement a rule of the Encoder algorithm, we hold
them to each other without the RTL. ``make unit-decide_ref`` runs the Python reference of the
decide unit test on twelve seeds, its two worst-case draws and six draws with MTS and MIP first
candidates over a random table (140 CTUs, with and without dependent quantization) and checks the
model's complexity, DC candidate costs and partition of every CTU against it.

``make unit-model`` also holds the model's first-candidate limit of the second release to the
Encoder algorithm (Tools and releases). On 24 CTUs of directional and flat content it runs the
whole regular search and decide twice. With the limit set, every CU and the chroma take slot 0 of
their lists, also when the lists are turned by one place. With it clear, every CU mode is one of
its block's three candidates and, over the 24 CTUs, CUs take each of the three slots and some
chroma choice takes a later slot. The order of a list is not checked with the limit clear,
because ties go to the lower candidate number.

All checks are run by three make targets, which CI calls in this order:

.. list-table::
   :header-rows: 1

   * - target
     - what it runs
     - passes when
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Werror`` on the design list ``rtl/bly_venc.f`` and the
       simulation list ``rtl/bly_venc_sim.f`` (the design and its bound checkers), top
       ``bly_venc_top``
     - both tools are clean, or a warning is waived in ``dv/common/bly_lint_waivers.vlt`` with its
       reason
   * - ``make elab``
     - Yosys ``read_slang`` on the design list, once for the whole design flattened with no black
       box (``proc``, ``flatten``, ``opt_clean``, ``check -assert``), and once for every top-level
       unit and each transform (``proc``, ``flatten``, ``opt -fast``, ``check -assert``)
     - no latch cell, no combinational loop, no undriven or multiply driven net
   * - ``make test``
     - the top-level tests of ``dv/tests/top_tests.txt``, every ``unit-<unit>`` target of
       ``dv/unit/*/unit.mk``, the register header check and the two model measurements
     - every test prints its pass line and exits with zero, and each measurement meets its target

The register header check (``dv/tools/bly_regs_check.py``) reads the register, ``STATUS``, event and
timing tables of the Interface specification and the definitions of ``sw/bly_venc_regs.h``. It
compares every offset, access type, field position and mask, reset value, field default, event
bit and counter address. It also checks that no reset value sets a bit outside the register's
fields and that no field lies outside 32 bits or overlaps another, and it compiles the header's
slot arithmetic against the worked 4K example, the reset offset and ``W`` of three widths. A table
row, an access type or a bit range of a register that it cannot parse fails the check, and so do a
header line that is not a guard, include, definition, the event enum or one of the slot functions,
and a definition or function that matches nothing.

The checkers (``bly_*_checker.sv``) are only in the simulation list, because Yosys cannot read
concurrent assertions and they are never synthesized. They are compiled in every simulation.
Every checker of the simulation list is bound in the top-level testbench, as the assertion
scopes in ``build/tb/Vbly_tb_top__Syms.h`` show, and the testbench enables assertions from the
fourth edge of every test. The checkers of the trellis engine (``bly_trellis_checker`` and
``bly_trellis_step_checker``) are bound only in ``unit-trellis``, because no stage instantiates
the engine yet.

The binarizer's commit deadline follows from the commit rule of the Bitstream specification
(Bound and commit), which needs the bound, the record count and the context-bin count of the whole
CTU. ``bly_ec_front_checker`` asserts it in ``bly_ec_front`` (``a_binarizer_deadline``), so it
runs in every top-level test and in ``unit-ec``. At count 431 (``COMMIT_COUNT - 1``) the grouper
must have written the CTU's last record, unless the CTU falls back whatever its remaining bins
would add, because its record count has overflowed or its partial bound already exceeds the
margin. Both only grow, so such a CTU falls back in the model as well. A kept CTU that missed the
deadline would fall back in the RTL and not in the model, so the assertion shows the deadline for
the CTUs of the tests and not in general.

The whole-design check (``elab-top``) reads the top with the simulation models of the macros, so
every module is elaborated and nothing is left as a black box. The design is kept hierarchical
through ``proc`` and ``opt_clean``, which then work on one module at a time, and is flattened only
for ``check``. The same passes on a design that ``read_slang`` flattens while reading need more
memory: ``proc`` alone reached 9 GB that way before it was killed. The top-level units are the
modules instanced in ``rtl/bly_venc_top.sv``, which the Makefile reads from the file, so a new unit
is checked without a change to the Makefile. Every unit is also checked on its own after
``opt -fast``, with the transforms inside the stages as black boxes and the two transforms by
themselves. ``ELAB_JOBS`` (2 by default) sets how many checks run at once.

``elab-top`` passes in about 7 minutes on 8 cores once the CTU buffer sits in the stage copies and
the transforms multiply by constants. Its peak memory was not measured. With the CTU buffer in
flops and general multipliers it reached 8.6 GB in ``flatten`` and ``check`` and was killed out of
memory.

Yosys prints "Couldn't topologically sort cells" when a word-level cell loop is found while
optimizing. The one it printed for the top came from two variables declared inside case arms of
the binarizer's state machine. Such a variable keeps its value in every other arm, which
elaborates as a multiplexer feeding itself. Its value was never read outside its own arm, so
``opt`` removed the loop, but ``check`` before ``opt`` reported it. Both variables are now
computed outside the state machine, and the message no longer appears.

Each check is run with a time limit and leaves ``build/results/<check>.result`` and a log beside
it. A check that does not run, times out, crashes or never prints its verdict fails. The closing
line is ``N passed, N failed``. A failure excused by ``dv/tests/known_issues.txt`` (see Known
issues below) is still counted as failed, but it does not fail the make target.

A single top-level test is run with ``make run-top-<test>``, which builds the testbench first.
The test list gives each test its plusargs: ``+test``, ``+seed`` (also the seed of
``+verilator+rand+reset+2``) and, where needed, ``+max_cycles``. Every frame the ISP model sends is
logged with its configuration, frame number, start-of-frame cycle and context entry.

Testbench
---------

The testbench top (``bly_tb_top``) instantiates ``bly_venc_top`` with ``MAX_WIDTH`` = 3840 and
drives every port from a model:

- The ISP (``bly_tb_isp``) sends luma and chroma as the Interface specification describes them:
  two samples per luma beat, one Cb/Cr pair per chroma beat, chroma line ``j`` started with luma
  line ``2j``, and ``tuser[0]`` on the first beat of each stream. Line period, blanking, gaps
  inside a line, short and long lines, truncated and long frames, a chroma line cut in the middle
  and lines without a start of frame are set per frame. From a chosen line on, lines can follow at
  a second, shorter period, which makes rows arrive faster than the encoder takes them. It records the cycle of every accepted
  ``tlast`` and the time sampled with the start of frame, and counts every cycle in which
  ``tready`` was low outside a core reset.
- The serializer (``bly_tb_serializer``) receives slices, can drop ``tready`` at random or on a
  planned beat, and resynchronizes on ``tuser[0]``. It checks that a stalled beat is held
  unchanged, that ``tuser[1]`` comes only with ``tlast``, and that no beat arrives outside a slice.
- The time base (``bly_tb_time_base``) counts nanoseconds at 480 MHz and can jump forward.
- The APB host (``bly_tb_apb_host``) places accesses on exact edges, with an optional strobe and
  ``pprot``, records the edge at which each access completed, and checks ``pslverr`` on every
  access.
- A cycle watchdog ends every test after ``+max_cycles`` (2,000,000 unless the test list says
  otherwise).

Every test starts with both resets, then loads the test MIP weights through the APB window. The
weights are fitted by least squares on the luma of the synthetic images with
``dv/tools/bly_fit_mip.py``, which writes ``dv/tests/cases/mip_weights.txt`` (``make images``
regenerates both). The C side of the testbench reads the same file and hands the table to the
model and the decoder. A monitor on each of the three MIP table copies mirrors every row that the
copy's RAM takes, with the reset warning that blocks the wrapper, and the MIP tests compare the
three mirrors with the table the host has written.

Reference timing
~~~~~~~~~~~~~~~~

The testbench places the slot of every ready row with the row start rule of the Interface
specification (Timing, Row start), from the ready cycles that the ISP model recorded. From the same
placement it predicts when each frame context entry becomes free, and so whether a start of frame
is taken or refused. A slice is matched to its planned slot by the frame number and row in its
header, and then checked for:

- its first beat in exactly the planned cycle,
- exactly ``SLOT_BEATS`` beats with no gap and its last beat in ``slot_end - 1`` when ``tready``
  stayed high,
- the pending beat and one zero closing beat with ``tuser`` = 2'b10 when it was cut,
- every header byte equal to the model's, except the late flag, which the testbench sets from its
  own placement,
- every payload byte equal to the model's,
- a clean decode by the C decoder, whose output must equal the reconstruction the testbench
  rebuilds from the reconstruct stage. The decoder applies its own checks of the slice budget,
  the 768 context-coded bins and ``C_MAX`` coder cycles of a CTU and the commit rule.

The reconstruct stage has no observation port. A testbench monitor (``bly_tb_recon_monitor``)
follows the rebuilt beats of the luma and chroma lanes, the six flat fallback values and the commit
decision at ``COMMIT_COUNT`` inside ``bly_recon_stage``. It rebuilds every committed CTU one cycle
after the commit, and each is compared with the model's reconstruction. The decision record
(``decide_recon_decision``) is taken at count 0 of reconstruct's slot, and for every CTU that the
model codes normally its partition and QP' are compared with the model's decision, so a mismatch
can be told apart as decide's or reconstruct's. The token of each stage
(``seq_<stage>_slot``) is probed to measure the cycles per CTU. The registered start of frame
(``input_ctrl_sof_numbered``, ``input_ctrl_sof_open``, ``input_ctrl_sof_ctx``) and
``reg_ctx_bank_valid`` are probed one edge after the start-of-frame beat to link a frame context
entry to its frame. These are the unit signals of the microarchitecture document.

Measurements
~~~~~~~~~~~~

Every run prints these lines, marked ``BLY_TB MEASURE``:

.. list-table::
   :header-rows: 1

   * - measurement
     - target
   * - cycles per CTU in fetch, search, decide, reconstruct and code (shortest and longest slot)
     - exactly 448
   * - slot start error, the largest difference from the planned cycle
     - 0 cycles
   * - latency from a row's last input pixel to its slice's last beat (``latency_4k``)
     - at most 32 line times at 3840 x 2160 and 30 frames per second
   * - slices checked, cut and dropped, late rows, CTUs observed and fallbacks
     - as the test expects

Error classes
~~~~~~~~~~~~~

Every error line of the testbench names its class, and a failing test ends with the count of
each class, for example
``BLY_TB FAIL tools seed 1: decisions=37 timing=0 budget=0 decoder=0 header=0 stimulus=0 watchdog=0 other=0``.

.. list-table::
   :header-rows: 1

   * - class
     - errors
   * - ``decisions``
     - a payload byte, the payload length or slice QP of a header, a reconstructed sample, or the
       partition or QP' of a CTU that differs from the model's
   * - ``timing``
     - first and last beat, beat count, idle cycles, overlapping slots, cut rules, a planned slot
       without its slice and a slice without a slot
   * - ``budget``
     - a decoder rejection for the budget, the context-coded bins, the coder cycles or the commit
       rule
   * - ``decoder``
     - any other decoder rejection, and decoded samples that differ from the observed
       reconstruction
   * - ``header``
     - a header byte that no decision changes
   * - ``stimulus``
     - a test that did not reach what it forces (its message begins with ``stimulus:``)
   * - ``watchdog``
     - the cycle watchdog
   * - ``other``
     - every other check, among them the stage slot lengths, the serializer's protocol checks,
       counters, registers and interrupts

Decision errors never stop a run, so the frames after a decision mismatch are still timed,
decoded and checked for their budget. The decoder check keeps its meaning when the decisions
differ from the model's, because the decoder decodes the slice that the encoder sent and compares
it with the encoder's own reconstruction. The run stops when the errors of the other classes
reach 20 together, and at once on a failed concurrent assertion, as Verilator does by default.
Nothing after that point is checked, so a test with a known assertion failure is timed and
decoded only up to it.

Known issues
~~~~~~~~~~~~

A line of ``dv/tests/known_issues.txt`` names a check, the class of failure that it excuses, an
optional extended regular expression in double quotes that the failure's message must match, and
the reason::

    top-dq_depths  stimulus  "^stimulus: dq-10-420-top codes no CTU normally at QP' 63$"  with the ...

The fields are separated by spaces and the pattern holds no double quote. A check that fails in
more than one class has one line for each class, and a line without a pattern excuses every
failure of its class in that check.

``dv/tools/bly_summary.sh`` excuses a failed check only when every one of its failures matches a
line of the same check and class. The failures of a top-level test are its error lines and any
failed assertion, which has the class ``assertion`` and is matched on its scope. A measurement or
coverage check fails by its ``missed`` verdict lines, the total and every missed cover point each
counting as one. These always fail CI:

- a check with no result or no log,
- a time-out,
- a run that ended with no verdict and no failed assertion, or that crashed,
- a stop at the error limit,
- a verdict whose counts differ from the error lines of the log,
- an error line or a known-issue line that cannot be parsed.

The class ``weakness`` lists a weakness that no check shows and excuses nothing. A check that
passes while it still has a line is printed as a note, so the line can be removed.

Model measurements
~~~~~~~~~~~~~~~~~~

Two targets of the requirements are measured on the C model, which makes the same decisions as
the stages once they run every tool. ``dv/tools/bly_measure.py`` draws every picture of
``dv/tests/cases/images.txt`` with the image generator at 8, 10 and 12 bits, codes it with every
tool enabled (``-t 15 -M -T -D -I``), a base QP' of ``32 + 6 x (depth - 8)`` and the seeded MIP
table of the testbench, and reads the model's own report.

.. list-table::
   :header-rows: 1

   * - target
     - what it measures
     - goal
   * - ``make measure-rd-cost``
     - the RD cost ``J`` of the decisions against the model's exhaustive search over every mode,
       MTS pair and partition (``-x``), summed per picture, as the mean of the per-picture ratios
     - at most 4% above
   * - ``make measure-slot-fill``
     - payload over budget of every slot at 32 sixteenths per pixel, averaged over all slots, and
       the largest slice of each picture against its budget
     - at least 95%, and no slice over its budget

The per-picture ratio is used because the cost of a 12-bit picture is about 256 times that of the
same picture at 8 bits, so a pooled mean would only show the 12-bit pictures.

Decide and the exhaustive search both choose by the candidate price of the Encoder algorithm, whose
distortion ``Dt`` is taken on the dequantized coefficients. ``Dt`` is only an estimate of the
reconstruction error, so the figure does not compare these prices. Each chosen decision set is
priced again as ``J = 4096 D + lambda x Rt``, summed over its CUs, split flags and chroma, with
``D = sum (O - R)^2`` over the samples of decide's own reconstruction from original references and
the rates of the candidate price. The figure therefore measures the quality that the choices give.
The model also prints the ratio of the two sets' own prices, which is not a target.

The last run of ``make measure-rd-cost`` gave a mean 2.82% above the exhaustive search over the 18
pictures, with the largest picture at 7.78% (the gradient at 8 bits).

Tests
-----

Every test runs on a fixed seed with ``+verilator+rand+reset+2`` and assertions on. Inputs come from
the synthetic images in ``dv/tests/cases/``, cropped and rescaled to each frame's size and depth.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - checks beyond the slice checks
   * - ``smoke``
     - two 128 x 32 frames, ``tready`` high
     - counters of sent slices and released contexts
   * - ``images``
     - every library image at its own size, depths 8 to 12, 4:0:0 once, several rates and offsets
     - none
   * - ``random-<seed>``
     - four frames of random size, depth, format, rate, QP, offset, line period and gaps, with
       random stalls in the last frame
     - drops allowed only behind a stall
   * - ``tools``
     - MIP, MTS and dependent quantization on 12-bit texture at 3 bpp and QP' 50
     - that the model codes some CTU normally
   * - ``dq``, ``dq_tools``
     - dependent quantization alone, and with MIP and MTS, at 8, 10 and 12 bits in 4:2:0 and
       4:0:0
     - none
   * - ``dq_depths``
     - dependent quantization with the stages' DC and DCT-II at 8, 10 and 12 bits in 4:2:0 and
       4:0:0, each frame either at base QP' 0 with 48 sixteenths per pixel or at the highest QP'
       of its depth with 16. The low frames are 72 or 88 wide. The high frames are 72 wide, five
       CTUs, and use a generated pattern whose first three CTUs of each row are noise and whose
       later CTUs carry a two-level 4x4 tile of the largest complexity
     - from the model's decisions, that every low frame reaches QP' 0, that every high frame
       codes a CTU normally at the highest QP' of its depth, and that no frame falls back whole
   * - ``dq_corners``
     - dependent quantization on 104 x 32 12-bit white noise at 48 sixteenths and QP' 65, then
       text at QP' 36 with no row above
     - from the model's decisions, that some noise CTU is coded normally and that a CTU of the
       left column is split to 4x4 everywhere
   * - ``dq_switch``
     - ``dq_en`` set, cleared and set again by a write of ``CFG_FORMAT`` alone and a commit while
       the frame before is still in the stages, then ``rst_n`` alone in mid-slot during a 12-bit
       frame with ``dq_en`` set
     - the open slice discarded, the next frame coded with dependent quantization without a new
       commit
   * - ``mip``
     - MIP at every depth and format with the seeded table loaded before the first frame, then
       MIP with MTS
     - none
   * - ``random_tools-<seed>``
     - three frames with every tool on: one of width 64 to 3840, one whose width is not a multiple
       of 16, random height within a budget of about 240 CTU slots per frame, depth, format, rate,
       QP, offset, line period and prediction from the row above
     - none
   * - ``latency_4k``
     - three 3840-wide rows of 12-bit noise at the 4K30 line time of 6,720 cycles and the smallest
       offset
     - latency target
   * - ``corners``
     - text-like content at QP' 20 and 3 bpp with no row above, so the left CTU has no neighbors,
       then 12-bit noise at 1 bpp and QP' 0, which uses up the reserve
     - at least one normal CTU in the first frame and at least one fallback in the second with
       ``IRQ_STATUS.FALLBACK`` set, every slice equal to the model and within its budget. The test does not check that the left CTU
       was fully split
   * - ``row_period``
     - the same picture at input row periods of ``P``, ``P + 160``, ``P + 48`` and ``P + 592``
     - every slice equal to the model, which sees no timing
   * - ``short_frames``
     - short frames back to back with changed sizes, depths and rates, at offsets 16 cycles below
       the largest. The second frame stops two lines into its second row, so the third start of
       frame comes while the first frame's last slot is still to come
     - a start of frame finds both contexts in use, every slice carries its own frame's number,
       time and settings, frame short and drop counters and their ``IRQ_STATUS`` bits
   * - ``first_row_cut``
     - two frames cut in their first row, the time base jumped by two hours between them, then two
       normal frames
     - both normal frames taken and coded, no frame dropped, four contexts released
   * - ``tuser_midline``
     - three 128 x 64 frames at 10 bits in 4:2:0, each stopped inside a luma line (line 0 after 10
       beats, line 37 after 20, line 63 after 30), with the next frame's luma marker two edges
       after the last beat. Chroma of the stopped frame holds only whole lines, none for line 0
     - the marked beat opens the next frame, the stopped frame keeps the rows ready before the
       marker (0, 2 and 3) and the restarted frame is coded whole and equal to the model, no line
       event for the dropped partial line, ``FRAME_SHORT`` counted at ``t + 3`` with its status bit
       and the interrupt, the entry of a frame closed in its first row released at ``t + 3`` and
       counted in ``FRAME_DONE``, every other error counter at zero
   * - ``core_reset-<seed>``
     - ``rst_n`` alone in mid-slot for 4 to 12 cycles, then an APB read and a start of frame offered
       in the first cycle after release, with no new commit
     - open slice discarded at the next marker, shadow registers, frame number and counters kept,
       next frames coded with the active configuration
   * - ``apb_reset``
     - ``preset_n`` alone in mid-frame, an APB read right after release
     - frame in flight finished with its latched configuration, registers at reset values, the next
       start of frame refused without a number, coding resumes after a new commit
   * - ``apb_reset_sof``
     - ``preset_n`` placed so that it reaches the logic from five cycles before to two cycles after
       the edge that accepts a start of frame
     - the frame is either refused or coded whole with its configuration, and the next frame is
       coded
   * - ``reset_traffic``
     - ``preset_n`` alone with beat 20 of a slice on the bus and a read held through the reset,
       then ``rst_n`` alone with a slice on the bus and an access completing on every second edge
       from the first edge after ``rst_n`` falls to the tenth after it rises, then a frame
     - the slice and the rest of the frame sent unbroken after ``preset_n``, the held read
       completing at the sixth edge after release with the reset value, counters counting only the
       slots after release, ``irq`` low. Through ``rst_n`` no wait state and the written data, ``irq``
       kept, the open slice abandoned with no cut, drop or ``FRAME_DONE`` counted, counters and frame
       number kept, the next frame coded
   * - ``reset_mip_table``
     - MIP frames before and after ``rst_n`` alone and ``preset_n`` alone in mid-frame, a MIP table
       write while the core is in reset
     - the write refused, the table written at the start still used bit-exactly after both resets
   * - ``mip_refused``
     - MIP table writes while a frame runs with ``ENABLE`` set, after ``ENABLE`` is cleared with the
       frame still in flight, and in core reset, then two whole loads while idle
     - ``pslverr`` on every refused write, ``STATUS.BUSY`` while the frame is in flight, every copy
       unchanged by refused writes and equal to each idle load, the frames coded
   * - ``mip_sof``
     - a MIP table write completing from two edges before to two edges after the edge that
       accepts a start of frame, five times with ``ENABLE`` set and five times with it clear
     - enabled, the write refused, the table unchanged and the frame coded. Disabled, the start of
       frame not taken and the write in every copy. At least one write on the start-of-frame edge
       in each case
   * - ``mip_preset``
     - ``preset_n`` for 4 to 12 cycles in the middle of a table load, three times, with the next
       words issued during the reset
     - every word completed before the reset kept, the access held by the reset completing
       without ``pslverr``, every copy equal to the whole load, a frame coded afterwards
   * - ``shadow_commit``
     - configuration A committed, B written from before to after the start of frame, no commit; a
       later commit one edge after a start of frame with another bank pending, one three edges
       before a start of frame and one four edges before
     - the frame gets all of A, the next frame reuses A, a commit one edge after the start of frame
       leaves it the bank pending before and is taken by the frame after it, one three edges before
       it is taken by the frame after it, and one four edges before it by that frame
   * - ``commit_last_cycle``
     - eight 64 x 32 frames on five banks. A shadow write on the last edge of a frame and one on
       the edge after it, each with a commit pending. A commit on the last edge followed by a
       shadow write, and a commit on the edge after the last edge, each with the next start of
       frame exactly ``COMMIT_SETTLE`` edges after the commit. Then ``preset_n`` alone with a bank
       pending and every counter, fill counter and status bit in use
     - every frame coded with the bank the commit rules give it, the written shadow values read
       back and never in a frame, ``COMMIT_PENDING`` through the last edge and clear after the
       start of frame that takes the bank, counters, fallbacks, fill counters and ``LAST_SLICE``
       from the model's slices, fill counters kept by a write without strobes, every register at
       its reset value after ``preset_n``
   * - ``chroma_short``
     - a frame cut after 40 lines whose last chroma line stops after 30 of 96 beats, then two frames
     - the next frames' chroma is not displaced (model and rebuilt reconstruction compare)
   * - ``stall_last_beat``
     - ``tready`` low for 5 cycles on the beat with ``tlast``, then on the beat before it and in the
       middle of a slot
     - no closing beat after a stalled last beat, one after each other stall, cut and last-beat
       counters, their ``IRQ_STATUS`` bits set and ``SLICE_DROP`` clear
   * - ``slot_drop``
     - a stall that lasts past the next slot start
     - the next slot dropped whole, cut and drop counters, their ``IRQ_STATUS`` bits set and
       ``LAST_BEAT_STALL`` clear
   * - ``width_change``
     - a 1024 x 16 frame at 3 bpp followed by a 64 x 64 frame at its smallest offset
     - the narrow frame's first row starts late, and slots never overlap
   * - ``input_errors``
     - a short line, a long line, a long frame followed by lines without a marker, a frame refused
       for an offset one below the smallest
     - the short line coded as replicated, line, extra-line, no-frame-line and configuration error
       counters and their ``IRQ_STATUS`` bits, the refused frame coded nothing
   * - ``registers``
     - reset values, byte strobes, read-only and unmapped addresses, MIP window rules, interrupt
       enable through both resets
     - ``pslverr`` and read data
   * - ``registers_full``
     - every register after both resets, ``rst_n`` alone and ``preset_n`` alone, each byte strobe,
       reserved bits, read-only, unmapped and misaligned addresses, ``pprot``, the MIP window rules,
       the range rules through ``SHADOW_VALID``, masked and enabled events, a shadow write in the
       last input cycle of a frame, commits in the last input cycle and on the last slice beat of a
       frame, accesses on exact edges around both resets, every register read and written back on
       an exact edge, and writes without strobes to read-only and unmapped addresses
     - read data and ``pslverr``, no wait state outside the MIP window, ``STATUS`` whole with
       ``SHADOW_VALID`` and its reserved bits, ``irq`` through each enable bit alone and one cycle
       after an enable or clear, a W1C of one bit leaving the others, an access held by the
       register reset completing at the sixth edge after release, ``CORE_RESET`` from the warning
       cycle to release, counters, fill counters and ``LAST_SLICE`` from the model's slices, every
       frame coded with the bank the commit rules give it
   * - ``registers_edges``
     - shadow writes with reads five, six and seven edges later, ``preset_n`` with an illegal bank
       and a read at the ninth or tenth edge after release, lines without a frame with a read, a
       W1C or a counter clear placed around the edge ``K`` of their event, reads one to four edges
       after a start of frame, ``ENABLE`` cleared and set on a start-of-frame edge, a start of frame
       on each of the first three edges after ``rst_n`` falls, a commit pending through ``rst_n``
       with a start of frame offered from the fourth edge, a start of frame on each of the first five
       edges after ``preset_n`` falls, a frame on the reset bank after ``preset_n``, 12-bit noise at
       1 bpp, and a cut slice whose stall drops the frame's last slot
     - every value on the edge of the Register timing rules of the Interface specification:
       ``SHADOW_VALID``, ``NO_SOF_LINE`` status and counter from ``K + 2``, ``irq`` sampled high at
       ``K + 2``, the status bit kept and the counter at 1 for a W1C or clear at ``K - 1`` and
       ``K`` and removed at ``K + 1``, ``COMMIT_PENDING``, ``BUSY`` and ``CTX0_USED`` unchanged at
       ``t + 2`` and changed at ``t + 4``, ``FRAME_NUMBER`` unchanged at ``t + 1`` and changed at
       ``t + 3``, ``CORE_RESET`` at the second and fourth edges after ``rst_n`` falls and the fourth
       and sixth after it rises, a start of frame on the first two edges after ``rst_n`` falls
       numbered with no slice sent and one on the third refused without a number, one on the first
       three edges after ``preset_n`` falls taken and one on the fourth or fifth refused, the waiting
       start of frame accepted at the sixth edge after release with the pending bank, short lines at
       the reset width, the fallback counter equal to the model, ``LAST_SLICE`` and the fill counters without the
       dropped slot
   * - ``registers_gaps``
     - both resets released together with reads at the sixth, eighth and tenth edges after
       release, refused MIP writes, payload and budget counter clears at ``K - 1``, ``K`` and
       ``K + 1`` of a slot, reads of ``LAST_SLICE`` and ``SLICE_SENT`` one and two edges after
       their change, a luma and a chroma line with no marker that end on the same edge
     - ``STATUS`` 0 until ``SHADOW_VALID`` is seen at the tenth edge, every register at its reset
       value, the wait state and ``pslverr`` of a MIP write refused for its strobes or for
       ``ENABLE``, the fill counters holding the slot's amount after a clear at ``K - 1`` or ``K``
       and zero after one at ``K + 1``, ``LAST_SLICE`` changed at ``slot_start`` and ``SLICE_SENT``
       at ``slot_start + 1``, the second ``EXTRA_LINE`` of one edge counted at ``K + 1``
   * - ``overrun``
     - 128-wide rows at 80 cycles a line, once from the first line in 4:2:0 and once from the third
       row in 4:0:0, each followed by a frame at the normal pace
     - the rows ready before the overrun coded, late and equal to the model, the frame closed short,
       overrun, frame short and late row counters and the interrupt, ``NO_SOF_LINE`` for every luma
       and chroma line whose ``tlast`` follows the overrun (48 and then 16), the next frames equal
       to the model
   * - ``overrun_skew``
     - a 64 x 64 frame in 4:2:0 whose luma line 20 is 3,900 beats too long, so luma line 31 is still
       open when the first beat of chroma line 24 is accepted, then a frame at the normal pace
     - row 0 coded and the frame closed there, overrun, frame short, long line and late row
       counters, ``NO_SOF_LINE`` for every line whose ``tlast`` follows the overrun, the interrupt,
       the next frame equal to the model
   * - ``overrun_chroma``
     - a 64 x 64 frame in 4:2:0 whose chroma line 15 is 3,000 beats too long, so row 1 is not ready
       when the first beat of luma line 48 is accepted, then a frame at the normal pace
     - row 0 coded and the frame closed at that beat, ``OVERRUN`` counted at ``x + 3``, frame
       short, the long chroma line counted as ``NO_SOF_LINE`` and not ``LINE_LONG``, the interrupt,
       the next frame equal to the model
   * - ``corners_tools``
     - with every tool on: 12-bit full-scale detail at QP' 75, text at QP' 30 with no row above,
       12-bit noise at 1 bpp and QP' 65
     - from the model's decisions, that the first frame has a 16x16 CU with DST-VII in either
       direction, that a CTU of the left column is split to 4x4 everywhere, and that a slice
       spends its reserve so that its last CTU falls back while its first does not
   * - ``mip_corner``
     - with every tool on and no row above, 8-bit text at QP' 30 and 48 sixteenths in 4:2:0, then
       in 4:0:0
     - from the model's decisions, that the first CTU of each frame is split to 4x4 everywhere with
       a MIP CU among them
   * - ``mip_sizes``
     - with every tool on, 10-bit texture at QP' 40 and 32 sixteenths with the row above, then
       12-bit edges at QP' 40 without it
     - from the model's decisions, MIP CUs of 4x4, 8x8 and 16x16 between the two frames
   * - ``angular_edges``
     - with every tool on and no row above, 10-bit texture at QP' 40 and 32 sixteenths, four rows
     - from the model's decisions, below the first row: angular CUs of every size, angles of
       every step of the search, and an angular CU in the left column
   * - ``mts_pairs_12``
     - with MIP and MTS on and no row above, 12-bit edges at QP' 40, once 192 x 64 with the scalar
       quantizer and once 64 x 32 with dependent quantization
     - from the model's decisions, each of the five MTS pairs on a luma CU with a nonzero level in
       each frame
   * - ``search_modes-8``, ``-10``, ``-12``
     - with the stages' tool set and MIP and MTS off, two frames at the test's depth built for the
       mode search (``bly_tb_image_modes``), one in 4:2:0 and 48 lines high, one in 4:0:0 and 40
       lines high, at widths of 168, 200 or 232. The row above and dependent quantization are each
       on in one frame. QP' is 32, 44 or 56 by depth, at 32 sixteenths (40 for the 12-bit 4:2:0
       frame). Each target CU is the model's own prediction of its mode from a boundary of random
       lines or noise, so the search finds it at no cost and decide keeps its size. 16x16 targets
       of planar, DC and modes 2 and 18 sit in rows with no row above, 8x8 and 4x4 targets in the
       lower half of a noise CTU, and with the row above three CTU columns carry waves along the
       45 degree diagonal for a 16x16 CU near mode 34. Chroma is random horizontal lines. The seed
       draws the levels, the order of the targets and the period of the waves
     - from the model's decisions over both frames, planar and DC CUs and angular CUs of the
       groups around modes 2, 18 and 34 at each of 4x4, 8x8 and 16x16, an angular CU in a row with
       no row above, and a chroma mode other than DC. The slices and the reconstruction must
       equal the model's, so a search or decide that keeps to DC fails
   * - ``decide_worst``
     - with every tool on (MIP, MTS, dependent quantization, 4:2:0) and the model's decisions with
       every tool, 128 x 32 12-bit white noise at 16 sixteenths with no row above, then at 48
       sixteenths with the row above, QP' 60
     - every slice and CTU equal to the model's, and exactly one slot of 448 cycles for each CTU of
       the frame in each of the five stages (case A1 of the design review)
   * - ``rc_floor``
     - 256 x 32 and 640 x 32 at 12 bits in 4:2:0, 32 sixteenths and QP' 56. Each slice opens with
       three flat CTUs, and uniform noise of up to 6 LSB either way fills the rest
       (``bly_tb_image_flat_noise``)
     - from the model's decisions, that CTU 3 of every slice loads the coder with at least 360
       cycles. No CTU falls back for coder cycles or context-coded bins, at most one CTU of a slice
       falls back, every commit flag equals the model's, so no CTU falls back by time, and the
       ``FALLBACK`` counter equals the model's count
   * - ``chroma_lead``
     - a chroma marker with no luma marker after it, whose first line of two beats ends inside the
       ``CHROMA_LEAD`` window, after a 4:2:0 frame and after a 4:0:0 frame
     - four ``NO_SOF_LINE`` after the 4:2:0 frame and none after the 4:0:0 frame
   * - ``chroma_lead_pair``
     - the same chroma ``CHROMA_LEAD`` cycles ahead of a luma marker that opens a 4:2:0 frame and
       then a 4:0:0 frame
     - one short line and no ``NO_SOF_LINE`` for the 4:2:0 frame, no count for the 4:0:0 frame,
       both frames coded whole
   * - ``chroma_queue_join``
     - 64 x 32 at 8 bits in 4:2:0. Four one-beat chroma lines held from the marker at ``t - 4``,
       then lines 4 to 6 of one, two and one beats that end at ``t``, ``t + 2`` and ``t + 3``, with
       the luma marker at ``t``
     - ``LINE_SHORT`` of line ``k`` at ``t + 4 + k``, read on every second edge from ``t + 6``, seven
       short lines, the frame coded whole and equal to the model
   * - ``chroma_queue_closed``
     - frame A paired at ``t`` with four held one-beat lines, its luma line cut after the marked
       beat by frame B's luma marker at ``t + 1``. B's chroma marker comes at ``t + 1`` on a
       one-beat line
     - A's lines 1 to 3 counted as its own, B's line 0 behind them, ``LINE_SHORT`` at ``t + 4`` to
       ``t + 8``, ``FRAME_SHORT`` for A, no ``OVERRUN`` or ``NO_SOF_LINE``, B coded whole. Whether
       A's lines are written into the half that B takes is not checked, because the specification
       leaves it open and B overwrites them
   * - ``chroma_window_drops``
     - chroma with no luma marker: four one-beat lines held from ``m``, then two two-beat lines
       held from ``m`` and a one-beat line that ends at ``m + 4``. Then two one-beat lines held from
       ``m`` and dropped by a second marker at ``m + 2``, whose three held lines pair with the luma
       marker at ``m + 6``
     - ``NO_SOF_LINE`` one edge apart from ``m + 8`` for the lines of a window that runs out, the
       line at ``m + 4`` behind them, at ``m + 5`` and ``m + 6`` for the lines dropped by the new
       marker, and ``LINE_SHORT`` at ``t + 4`` to ``t + 6`` for the new window's lines. At most three
       chroma ``NO_SOF_LINE`` events are outstanding, because the specification gives no depth for
       more
   * - ``chroma_claim_overrun``
     - a 128 x 32 frame at 80 cycles a line, whose row 1 is ready while row 0 is still in its fetch.
       400 edges later a luma marker at ``t``, led by a chroma marker at ``t - 2`` on a two-beat
       line, then two luma lines, then a frame at the normal pace
     - the marker taken and its frame closed at once, ``OVERRUN``, ``FRAME_SHORT`` and
       ``NO_SOF_LINE`` seen in ``IRQ_STATUS`` at ``t + 5``, no ``LINE_SHORT``, three ``NO_SOF_LINE``
       (the held line and both luma lines), the first frame's two rows and the next frame coded
   * - ``row_start``
     - a one-row 1024-wide frame at its largest offset, then a two-row 256-wide frame at its
       smallest offset with lines at two cycles a beat. Its start of frame is placed halfway between
       the edge after which its second row no longer reaches the half of the wide row before that
       row is fetched, and the edge after which its second row would be ready too late for the
       slice buffer term
     - the last-slot term starts the narrow frame's first row and the slice buffer term its second,
       no overrun or short frame

Registers and resets
~~~~~~~~~~~~~~~~~~~~

Every register and field of the Interface specification is reached from the top through the APB
host. The table lists what each one is checked for and by which test.

.. list-table::
   :header-rows: 1

   * - register or field
     - checked
     - test
   * - ``ID``
     - reset value after both resets and after ``preset_n`` alone, kept by ``rst_n`` alone, write
       refused with ``pslverr``, also without strobes
     - ``registers``, ``registers_full``
   * - ``CTRL.ENABLE``
     - read and write, each strobe, reserved bits 31:2 read zero, cleared by ``preset_n`` alone
       while set, kept by ``rst_n`` alone, a start of frame refused without a number while clear,
       cleared and set on a start-of-frame edge
     - ``registers_full``, ``apb_reset``, ``registers_edges``
   * - ``CTRL.COMMIT``
     - reads as ``COMMIT_PENDING``, ignored without ``pstrb[0]``, a commit in the start-of-frame
       cycle and within ``COMMIT_SETTLE``, on the last edge of a frame and on the edge after it
       with the next start of frame exactly ``COMMIT_SETTLE`` edges later, on the last slice beat
     - ``shadow_commit``, ``registers_full``, ``commit_last_cycle``
   * - ``STATUS.BUSY``
     - set with a frame in flight, clear once every entry is released, unchanged at ``t + 1`` and
       set at ``t + 3``, clear after a start of frame lost in a core reset
     - ``registers_full``, ``mip_refused``, ``commit_last_cycle``, ``registers_edges``
   * - ``STATUS.COMMIT_PENDING``
     - set by a commit, kept through shadow writes on and after the last edge of a frame, cleared
       by the start of frame that takes the bank (still set at ``t`` and ``t + 1``, clear at
       ``t + 3``), kept by ``rst_n`` alone, cleared by ``preset_n`` alone
     - ``registers_full``, ``commit_last_cycle``, ``registers_edges``
   * - ``STATUS.CTX0_USED``, ``CTX1_USED``
     - 0x5 with one frame and 0xD with two frames in flight, clear once released, ``CTX0_USED`` at
       ``t + 3``
     - ``registers_full``, ``commit_last_cycle``, ``registers_edges``
   * - ``STATUS.CORE_RESET``
     - clear at the third edge after ``rst_n`` falls and set from the fourth, set at the fourth edge
       after ``rst_n`` rises and clear from the fifth
     - ``registers_full``, ``registers_edges``
   * - ``STATUS.SHADOW_VALID``
     - each range rule on both sides of its bound, a read at ``w + 6`` returns the new value and
       one at ``w + 5`` the old, after ``preset_n`` set from the tenth edge after release
     - ``registers_full``, ``registers_edges``
   * - ``STATUS`` bits 31:6
     - read zero in every read of the whole register
     - ``registers_full``, ``commit_last_cycle``
   * - ``FRAME_NUMBER``
     - counts starts of frame taken or refused for their configuration, not those refused while
       disabled, numbered on the first two edges of a core reset and not on the third, the old
       number at ``t + 1`` and the next at ``t + 3``, kept by ``rst_n`` alone, cleared by ``preset_n`` alone, write refused.
       The wrap from 0xFFFF_FFFF is checked only in ``unit-ctrl``, which forces the number to
       0xFFFF_FFFE
     - ``registers_full``, ``core_reset``, ``apb_reset``, ``commit_last_cycle``,
       ``registers_edges``
   * - ``CFG_SIZE.WIDTH``, ``CFG_SIZE.HEIGHT``
     - reset value, each strobe, reserved bits 15:12 and 31:28, ``pprot`` ignored, range rules on
       both sides, frames of many sizes compared with the model, whose header carries both fields
     - ``registers_full``, ``images``, ``random-<seed>``, ``commit_last_cycle``
   * - ``CFG_FORMAT.BIT_DEPTH``
     - reset value, strobes, codes 0 to 3 through ``SHADOW_VALID``, frames at 8, 10 and 12 bits
     - ``registers_full``, ``images``, ``commit_last_cycle``
   * - ``CFG_FORMAT.CHROMA_420``
     - reset value, strobes, 4:0:0 frames between 4:2:0 frames
     - ``registers_full``, ``commit_last_cycle``, ``dq_depths``
   * - ``CFG_FORMAT.INTER_ROW_EN``
     - reset value, strobes, frames without the row above
     - ``registers_full``, ``corners``
   * - ``CFG_FORMAT.DQ_EN``
     - strobes, frames with dependent quantization, set and cleared between frames
     - ``registers_full``, ``dq_depths``, ``dq_switch``
   * - ``CFG_FORMAT.MIP_EN``
     - strobes, the header's tool flag in frames with MIP on
     - ``registers_full``, ``reset_mip_table``, and the known issues ``mip`` and ``tools``
   * - ``CFG_FORMAT.MTS_EN``
     - strobes. Frames with MTS on run only in tests of the known issues
     - ``registers_full``, and the known issues ``tools``, ``mip`` and ``mts_pairs_12``
   * - ``CFG_FORMAT`` bits 3:2, 7:5, 31:12
     - read zero after writes of all ones
     - ``registers_full``
   * - ``CFG_RATE.BPP16``
     - reset value, strobes, 15, 16, 48, 49 and 63 through ``SHADOW_VALID``, a refused frame at 49,
       frames from 16 to 48 whose slot length follows it
     - ``registers_full``, ``corners``, ``commit_last_cycle``
   * - ``CFG_RATE.BASE_QP``
     - reset value, strobes, the limit of each bit depth on both sides, the header's base QP
     - ``registers_full``, ``commit_last_cycle``
   * - ``CFG_RATE`` bits 7:6, 31:15
     - read zero after writes of all ones
     - ``registers_full``
   * - ``CFG_OFFSET.SLOT_OFFSET``
     - reset value, strobes, reserved bits 31:20, 0, one below the smallest, the largest, one above
       it and all ones, a frame refused one below the smallest, frames at larger offsets placed to
       the cycle
     - ``registers_full``, ``input_errors``, ``short_frames``, ``commit_last_cycle``
   * - ``IRQ_STATUS``
     - each bit set by its event: 2, 7, 10 and 14 in ``registers_full``, 3, 5 and 6 in
       ``overrun``, 0, 1, 2, 4 and 7 in ``input_errors``, 3 and 8 in ``short_frames``, 9 in
       ``corners``, 11, 12 and 13 in ``stall_last_beat`` and ``slot_drop``. W1C of one bit and by
       byte strobe, bits 31:15 read zero, kept by ``rst_n`` alone, cleared by ``preset_n`` alone
       after traffic, kept by a W1C at ``K - 1`` and ``K`` and cleared by one at ``K + 1``
     - as listed, ``commit_last_cycle``, ``registers_edges``
   * - ``IRQ_ENABLE`` and ``irq``
     - strobes, bits 31:15, ``irq`` one cycle after an enable, a mask or a clear, through each
       enable bit alone, low for a masked event, kept by ``rst_n`` alone, cleared by ``preset_n``
       with ``irq`` low, first sampled high at ``K + 2`` of an event
     - ``registers``, ``registers_full``, ``commit_last_cycle``, ``registers_edges``
   * - ``LAST_SLICE``
     - length and row of the model's last slice, a dropped slot left out, kept by ``rst_n``
       alone, cleared by ``preset_n`` alone after traffic, write refused
     - ``registers_full``, ``commit_last_cycle``, ``registers_edges``
   * - ``CNT_*``
     - every counter against the expected events (below), cleared by a write with any strobe and
       kept without one, kept by ``rst_n`` alone, cleared by ``preset_n`` alone after traffic,
       counted at ``K`` (read at ``K + 1`` and ``K + 2``), 1 after a clear at ``K - 1`` or ``K``
       and 0 after one at ``K + 1``. Saturation is checked only in ``unit-ctrl``, which forces a
       counter to 0xFFFF_FFFE
     - ``registers_full``, ``commit_last_cycle``, ``registers_edges``
   * - ``CNT_PAYLOAD_BYTES``, ``CNT_BUDGET_BYTES``
     - sums of the model's slices, cleared by a write with one strobe, kept by a write without
       strobes, cleared by ``preset_n`` alone after traffic, a dropped slot left out. Saturation is
       checked only in ``unit-ctrl``, which forces both counters close to 0xFFFF_FFFF
     - ``registers_full``, ``commit_last_cycle``, ``registers_edges``
   * - ``MIP_TABLE``
     - wait state, ``pstrb``, refusal while enabled, busy or in core reset, read refused, kept
       through both resets
     - ``registers_full``, ``mip_refused``, ``mip_sof``, ``mip_preset``, ``reset_mip_table``
   * - ``pslverr``
     - unmapped and misaligned addresses, read-only registers, also without strobes, MIP window
       rules, read data zero, no wait state on an error
     - ``registers_full``

The counters are compared with the events each test causes: ``LINE_SHORT`` in ``input_errors``
and ``registers_edges``, ``LINE_LONG`` in ``input_errors`` and ``overrun_skew``, ``NO_SOF_LINE``
in ``input_errors``, ``registers_full``, ``chroma_lead``, ``overrun`` and ``overrun_skew``,
``FRAME_SHORT`` and ``OVERRUN`` in ``overrun`` and ``overrun_skew``, ``EXTRA_LINE`` and
``CONFIG_ERROR`` in ``input_errors``, ``ROW_LATE`` in ``overrun``, ``FRAME_DROP`` in
``short_frames``, ``FALLBACK`` in ``commit_last_cycle`` and ``registers_edges``, the slice counters
in ``stall_last_beat``, ``slot_drop`` and ``registers_edges``, and ``SLICE_SENT`` and
``FRAME_DONE`` in most tests.

The following rules of the Interface specification are not checked from the top, each for its
reason:

- counter and fill counter saturation and the ``FRAME_NUMBER`` wrap, which need 2^32 events or
  frames. ``unit-ctrl`` checks them on forced values,
- two frames closed at one edge and released one edge apart, and a release in the cycle of a start
  of frame, because the testbench cannot yet place a release on a chosen edge. The scoreboard
  accepts either outcome within 8 edges of a release,
- three events of one kind waiting at once, and events lost beyond that,
- a marker inside a chroma line. ``chroma_short`` sends one and checks the next frames, but not
  that the partial chroma line raises no line event,
- ``OVERRUN`` and ``FRAME_SHORT`` on their edge ``K`` when a luma beat overruns (``overrun``
  counts them only), and events of the core that fall inside a ``preset_n`` reset.

The port timing of both resets is checked by a monitor in every test, edge by edge from each
change of the reset input, once the first reset has been released. With ``rst_n`` low,
``s_luma_tready`` and ``s_chroma_tready`` must be high at the first three edges, low from the
fourth edge to the fifth edge after release and high from the sixth, and ``m_slice_tvalid`` must be
low from the fourth edge to the fifth edge after release, so the last transfer on any stream is at
the third edge. With ``preset_n`` low, ``pready`` must be low from the fourth edge to the fourth
edge after release, and at the fifth edge after release in an access phase, and ``irq`` low from the
fifth. The edges are kept in the testbench package as the
edge at which a reset reaches the logic (``RESET_EDGES``) and the first edge of a transfer after
release (``FIRST_TRANSFER_EDGE``).

Cases from the design review
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cases of the design review that reach the ports are covered as follows. The stage schedules
(A1, A8, A9, A12) and the bin limit (A5) are asserted by the units' own checkers and unit tests.

.. list-table::
   :header-rows: 1

   * - case
     - test
   * - A2 line store accesses at drifting slot phases
     - ``row_period``
   * - A3 MIP reconstruction
     - ``tools``
   * - A4 decisions independent of input timing
     - ``row_period``
   * - A6 successive short frames
     - ``short_frames``
   * - A7 width and offset change
     - ``width_change``
   * - A10, D3 shadow writes after a commit
     - ``shadow_commit``
   * - A11 core reset in mid-slot
     - ``core_reset-1``, ``core_reset-2``
   * - D1 frame cut in its first row
     - ``first_row_cut``
   * - D2 reset at an arbitrary cycle
     - ``core_reset-1``, ``core_reset-2``, ``apb_reset``, ``apb_reset_sof``, ``reset_mip_table``
   * - D4 incomplete chroma line at the next start of frame
     - ``chroma_short``
   * - D5 stall on the beat with ``tlast``
     - ``stall_last_beat``
   * - R3-2 rate control at the load floor
     - ``rc_floor``

Cover points
~~~~~~~~~~~~

We count a cover point as hit when the measurement line of some passing test shows it.
``dv/coverage/cover_points.txt`` names the evidence for each point, and ``make coverage`` reports
the points hit and missed.

- a slot of every stage with and without a token, and rows whose width is below ``R_MIN``
- a late row, and a row started by each of the four terms of the row start
- a cut slice, a stall on the last beat, a dropped slot
- a start of frame taken, refused for its configuration and refused for want of a context
- a frame closed in its first row, in a later row, and by its last row
- both resets alone, each in mid-slot and with an access or a beat in the first cycle after
- widths and heights that are not multiples of 16, 4:0:0, every bit depth
- a CTU committed as fallback
- planar, DC and the angles of each of the five groups around modes 2, 10, 18, 26 and 34 as luma
  CUs of 4x4, 8x8 and 16x16, chroma planar, DC, horizontal and vertical, and an angular CU in a
  row with no row above

The testbench records them as follows:

- The stage probes count the slots with a token and the whole slots without one in an idle gap
  shorter than ``R_MIN`` slots, which is the gap a row narrower than ``R_MIN`` CTUs leaves.
- The slot placement notes which term of the row start decided each row (the first term that
  reaches the maximum) and the rows narrower than ``R_MIN``.
- The scoreboard counts starts of frame refused for their configuration and for want of a
  context, frames closed in their first row, in a later row and by their last row, and stalls on
  a last beat that did not cut the slice.
- The reset tasks count resets placed while a stage holds a token, and ``registers_full`` reports
  its accesses in the first cycle after each reset once they have passed their checks.
- After every frame that ``run_and_drain`` sends, the testbench reads the model's decision record
  of each normally coded CTU and prints a ``BLY_TB cover`` line for every CU size, every luma mode
  class at each CU size, every chroma mode, every MTS pair on a luma TU of each size with a nonzero
  level (when MTS is on) and plain and transposed MIP CUs of each size that it finds. The lines come from the model, so they count only
  in a passing test, whose slices equal the model's.

Sign-off checks
---------------

``make signoff`` runs three more checks after lint, elaboration and tests. ``.ci/run`` runs only
``make mutants`` of them until every unit and tool runs at the top level, and ``make formal`` and
``make coverage`` are run before a landing that changes what they check.

.. list-table::
   :header-rows: 1

   * - check
     - what it runs
     - passes when
   * - ``make formal``
     - SymbiYosys proofs in ``dv/formal/`` of the reset synchronizer, the frame contexts with the
       sequencer, the sequencer's slots, the slot scheduler's stream and slot accounting (with the
       cycle of the read half switch, which never meets a payload read) and the APB slave, and each property again as concurrent SVA in two Verilator runs
     - every proof passes. All are unbounded except the slot scheduler's slot accounting, which
       is bounded at depth 19. Each proof and run has 600 s, and one that is undecided or out of time fails
   * - ``make coverage``
     - every top-level test with Verilator line and user coverage, merged, then line and branch
       coverage of ``rtl/`` per unit, and the cover points of the test plan
     - lines and branches at 90% or more and every cover point hit. The two exclusions are in
       ``dv/coverage/exclusions.txt`` with their reasons
   * - ``make mutants``
     - the one-line faults of ``dv/mutants/mutants.tsv``, each applied to a copy of the tree and
       run against the test the table names
     - every row is evaluated, and every fault is killed by a failing check, an assertion or the
       cycle watchdog or is proved equivalent, with at most two waived. A build error or a
       time-out is no kill

These are deliberate test bugs. The rows of ``dv/mutants/mutants.tsv`` come from three draws by
``dv/mutants/draw.sh``, each with a fixed seed, and each fault is the first operator of a fixed list
that fits its line. The first draw (``beauly-mutants-1 15``) took 15 lines of control logic and 15
of datapath logic and was written before any run. The second (``beauly-mutants-2 4``) added eight
rows and the third (``beauly-mutants-3 1``) two. Later draws only add rows, and no fault has been
redrawn. A surviving fault needs a new test or an equivalence proof by a tool, and at most two may
be waived with a reason in ``dv/mutants/waivers.tsv``. A survivor with a configuration in
``dv/mutants/eqy/`` is compared with the original in the same run, and only a completed proof
counts. An ``.eqy`` file is run by eqy, which must report the designs equivalent. A ``.ys`` script
is run by Yosys and counts only when its final ``equiv_status -assert`` passes, so that no
``$equiv`` cell is left unproven. An undecided, failed or timed-out proof leaves it a survivor.

A row follows its line when the line moves, within its file or into the file that a split gave
it. It leaves the table only if it does not build or its line is gone from the design. The table
below lists every row whose file, text or test changed and every row that left. No row that left
was a survivor when it left. Two of them, M02 and M36, had been dropped as line-gone while their
lines were still in the design, so both came back at the end of the table with their original
faults, on the lines that now hold them. The lines of the other rows that left are gone, and the
code that took over their jobs has no row. The row that did not build was dropped before the table
was first committed, and its text is not kept, so it cannot be added back. A build error is no
kill, so it was never counted.

.. list-table::
   :header-rows: 1

   * - row
     - change
     - verdict before the change
   * - M04, M05
     - followed their lines from the binarizer into its TU setup and sequencer when it was split
     - M04 killed, M05 waived
   * - M11, M23
     - followed their lines from the decide stage into ``bly_decide_cost`` when decide was split
     - M11 waived, M23 killed
   * - M32
     - followed its line from the binarizer into its TU head when it was split
     - killed
   * - M24
     - its line came to index the rate table by state group. The fault, the dropped width of the
       first sum term, is the same and was applied to the new text of the line
     - proved equivalent by eqy
   * - M38
     - its test changed from ``unit-input`` to ``run-top-chroma_lead``, a test written for it
       because no earlier test ended a chroma line while its marker waits in the lead window
     - survived ``unit-input``
   * - M02
     - left as line-gone, although its line had only taken an ``else`` in front of it. It came
       back on that line
     - killed
   * - M08
     - left when the CTU buffer moved into the stages and its line went away
     - killed
   * - M21, M25, M28
     - left when the transforms were rebuilt as constant-coefficient passes
     - killed
   * - M20
     - left with its file, the 4x4 forward DCT of the loop, which the 4x4 transform replaced
     - killed
   * - M36
     - left when the search took up its predictor lane, although its line had moved into the
       reference map of ``bly_search_pkg``. It came back on that line
     - killed
   * - M37
     - left when the search took up its predictor lane and its line went away
     - killed
   * - M38
     - left when the chroma lead window became a queue of held lines and its line went away
     - killed by ``run-top-chroma_lead``
   * - M12
     - its line in the bank latch of ``bly_frame_ctx`` was realigned. The fault is the same and was
       applied to the new text of the line
     - killed
   * - M30
     - left when the start of frame was decided in the input unit, so the grant term of
       ``bly_frame_ctx`` went away
     - killed
   * - first draw, one row
     - did not build, so it left before the table was committed
     - not built

M14 is proved equivalent by the Yosys script ``dv/mutants/eqy/M14.ys``, because eqy gives the
upsampler of ``bly_mip`` 256 partitions, which do not finish within the row limit. The script reads
``bly_mip`` with its default parameters and its unpacked arrays kept as named flops, so that
``equiv_make`` pairs the reduced blocks and the products of both designs. The outer clip
multiplexers of lines 244 and 247 are mapped to ``$_MUX_`` gates, and ``equiv_struct`` merges those
gates forward only. A backward merge of them would pair the ``<`` and ``<=`` compares, which differ
at zero, and leave 16 pairs that cannot be proven. The rest merges, the reduced flops and the
upsampler included, and of 62,748 ``$equiv`` cells only the 192 at the clip outputs are left (16
outputs of 12 bits). ``equiv_simple -seq 0`` proves them within one cycle, with the flops as free
inputs, because both clips give zero at zero. The script finds the clip by its source lines and
stops on a wrong count of multiplexers, so it must follow the row when its line moves. A run of
``bash dv/mutants/run.sh M14`` with ``JOBS=1`` took 691 s, of which the proof took 186 s and 330 MB,
and gave the verdict equivalent.

We checked that the proof is not vacuous. On a scratch copy with ``'1`` for ``'0`` in the clip of
line 244 the same script leaves those 192 cells unproven and fails. On a copy with the M14 change
and the rounding bit dropped from the vertical averaging of line 294, it proves the 192 clip cells
and fails on 1,536 cells of the output block (128 samples of 12 bits), so the merged part is
compared as well.

Note that a backward merge of two flops assumes that both designs hold equal values in them, and
the proof then shows that every paired flop and output stays equal from any common state. This is
the same assumption as the missing base case of ``equiv_induct``, which the script does not use.
It does not weaken the result here. ``reduced`` and the output block have no reset, so even two
copies of the original differ until they are written, and no equivalence check of this block can
do without a common start.

Mutant runs
~~~~~~~~~~~

``make mutants`` runs every row of the table through ``dv/mutants/run.sh``, each row as one job and
``MUTANT_PARALLEL`` rows at a time. ``.ci/run`` sets it to two on a machine of up to four cores and
to half the cores above that. A row first needs a passing baseline of its test on the unchanged
tree. We take it from the result that ``make test`` left in ``build/results/`` when that check
passed and the result is newer than every file of the tree that a test reads. Otherwise the test
is run on a copy of the tree. The row then applies its change to a copy of its own and builds and
runs the test there, in that copy's build folder.

A top-level row still builds the whole top-level testbench for its mutant. Verilator writes the
testbench's C++ as one group of files per job of ``JOBS``, and ``.ci/run`` exports
``OBJCACHE=ccache``, so a row built with the ``JOBS`` of ``make test`` recompiles only the groups
that its change touches and takes the others from the cache. For M38, Verilator's output differs
from the original in 2 of 184 C++ files, and of the two fast and two slow groups at ``JOBS=2`` the
row recompiled one of each. A group is still one compiler run, of about 3.7 GB for the larger
fast group. The cold build (``make run-top-chroma_lead JOBS=2``) took 1,565 s on a shared machine,
about 23 minutes of it in the C++ compiler, with the larger fast group last. A top-level row
therefore has a limit of 2,700 s (``MUTANT_TOP_TIMEOUT``) where a unit row has 1,800 s
(``MUTANT_TIMEOUT``). The whole check has 3,600 s.

.. list-table::
   :header-rows: 1

   * - outcome
     - when
     - effect on the check
   * - killed
     - the test fails with a message of the testbench, an assertion or the cycle watchdog
     - none
   * - proved equivalent
     - the test passes and the row's proof in ``dv/mutants/eqy/`` completes
     - none
   * - waived
     - the test passes and the row is listed in ``dv/mutants/waivers.tsv``
     - fails when more than two rows are waived
   * - survived
     - the test passes with no waiver, and with no proof or one that is undecided, fails or runs
       out of time
     - fails
   * - not built
     - the mutant does not build while the baseline of its test passed, so the row must leave the
       table
     - none
   * - failed to evaluate
     - the baseline does not pass, the run times out or crashes, the test fails without a
       failure message, the line is gone, the change does not apply, the table line has not nine
       fields, or the check is stopped before the row ends
     - fails

``make mutants`` prints each row with its outcome, its time and the message that decided it, then
the count of each outcome. On a scratch table with a copy of M01 and a limit of 5 s, the row was
counted as failed to evaluate, once for its mutant's run and once for its baseline's run, and the
check failed. M38 was killed in 610 s in a run of its own (``run.sh M38`` with ``JOBS=2``), with
its baseline taken from ``make run-top-chroma_lead``. The rows of ``ctrl``, ``ec`` and ``sched``, M01,
M09 and M38, run in selections, gave the same verdicts as before. The whole table has not been
run through with this runner. Its one run, on a loaded shared machine, was stopped after 3,146 s, with the
baselines of three unit tests that no ``make test`` had run out of time at 1,800 s.


Known limits
------------

- The fallback kind of a CTU is not seen at the ports. ``rc_floor`` counts a CTU whose commit
  flag is set where the model codes it normally as a time fallback, because the model predicts
  every fallback of the commit rule and none caused by time. The flag is read from
  ``ec_recon_commit`` through the reconstruction monitor, and only its count is seen at the
  ``FALLBACK`` counter.
- The skew overrun is tested only with luma behind chroma. The ISP model keeps a fixed delay
  between the streams, so chroma can fall behind only from its marker on, and a chroma marker that
  late no longer pairs with its frame.
- Of the event edges ``K`` of the Interface specification, only that of ``NO_SOF_LINE`` is
  checked on its exact edge. The other events, ``LAST_SLICE`` and the fill counters are checked
  for their values after the event, not for the edge at which they change.
- ``STATUS`` reads 0x20 in every reset value check, because its reset value of 0 holds only until
  ``SHADOW_VALID`` rises and every check reads it later.
- Two errors of ``registers_edges`` came from the test, not the design. Its reads after a W1C or
  a counter clear placed one edge before the event completed one edge after it, and so returned
  the value from before the event, as the register timing of the Interface specification gives
  it. Those reads are now placed at ``K + 3``, the first edge at which a read sees both the event
  and a write one edge after it.
- Counter saturation at 0xFFFF_FFFF, the same saturation of the fill counters and the wrap of
  ``FRAME_NUMBER`` from 0xFFFF_FFFF to 0 are not tested at the top. No port can preset a counter
  or the frame number, and that many events or frames do not fit in a simulation.
  ``CNT_BUDGET_BYTES`` comes closest, at up to 23,040 bytes a slice, which still needs about
  186,000 slices of 3840 pixels. ``unit-ctrl`` forces each register a step before its limit. An
  event counter forced to 0xFFFF_FFFE stops at 0xFFFF_FFFF. Both fill counters are forced close
  to 0xFFFF_FFFF, and slices that land exactly on the limit, pass it by one byte or pass it by a
  whole slice leave them at 0xFFFF_FFFF. After a clear they count from 0 again. ``FRAME_NUMBER``
  forced to 0xFFFF_FFFE numbers two frames 0xFFFF_FFFE and 0xFFFF_FFFF, wraps to 0 and numbers a
  refused start of frame 0. Only the value after each step is checked, not its edge.
- Each frame names the tool set of the model's decisions. The tests of MIP, MTS and the
  dependent quantizer use every tool and fail until the stages run them. The ``dq_*`` tests use
  the stages' DC and DCT-II with the dependent quantizer (tool set 8), which is what decide and
  reconstruct must match once they run the trellis. The other tests use the tool set of the
  stages, so ``reset_mip_table`` passes without any CU using the table. ``+model_tools=15`` runs
  any test against the full decisions.
- ``mip_corner``, ``mip_sizes``, ``angular_edges`` and ``mts_pairs_12`` fail until the stages run
  every tool. To show that their frames would catch a wrong reconstruction, we planted three faults
  in copies of the C model (outside the repository) and coded each test's frames with the faulty
  copy, taking the decisions of the correct model through ``bly_model_cfg_t.forced``. The faults
  were a matrix product rounding offset of 31 in place of 32 in MIP, an angular interpolation
  offset of 15 in place of 16, and the inverse transform using the horizontal kind in both
  directions, which breaks pairs 2 and 3. Every fault changed the slices or the reconstruction
  of every one of the four tests, and in at least one frame of each test the C decoder then
  disagreed with the faulty copy's own reconstruction. The unchanged copy reproduced the model's slices byte for byte.
- ``search_modes-8``, ``-10`` and ``-12`` were run on the first-release stages, where the model's
  decisions hold DC CUs only. Each failed on exactly its 14 mode checks, with every slice and
  every CTU equal to the model's. With ``+model_tools=25`` the same stages fail ``search_modes-8``
  on the slices, from the second CTU of the first row, as a search or decide that keeps to DC
  must. Under the rate control that settles the QP before search, the directional image that the
  test used before held every class at all three depths only on seeds 3 and 12 of 1 to 30, so the
  test now builds each class into its image. We coded the test's frames with the C model and the
  testbench's image generator on seeds 1 to 320 at each depth, outside the make targets, and every
  seed held every class. Without the row above, a 16x16 target reads a constant top row, so the
  16x16 CU near mode 34 comes only from the frame with the row above. The first two or three
  target CTUs of every row without the row above are 16x16 targets, because later in a slice the
  adapted significance contexts can make the trellis code nonzero levels for a residual of zero
  (see the known issues), and decide then splits the CTU.
- Every test loads the fitted test weights of ``dv/tests/cases`` over APB before its first frame.
  No stage reads its MIP table copy yet, so the MIP table tests check the copies through the
  write monitors and not through MIP predictions.
- The ISP model holds a stalled beat, as AXI4-Stream requires, rather than dropping it.
- Tests run at reduced picture sizes, except ``latency_4k``. No test runs a full 3840 x 2160 frame.
- The row start rule and the context release are predicted by the testbench from the Interface
  specification. A misreading shared by the testbench and the design would not be seen.
