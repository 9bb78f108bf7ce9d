Search and decide with every tool
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With every tool enabled, search evaluates up to 15 regular modes and every MIP matrix for each of
the 21 blocks, and decide prices three candidates per block with five MTS pairs and the trellis.
We give search a predictor lane of four 16-lane predictors and keep its MIP lane. Decide gets two
lanes. A large lane carries the 16x16, 8x8 and chroma TUs through a 16-lane forward transform that
forms all five pairs of a beat at once. A 4x4 lane carries the 48 luma 4x4 TUs through 4-point
transforms of one TU per cycle. Both lanes share the eight trellis engines of ``bly_trellis_engine``
with the four-position step.

Every count below belongs to the worst case: 4:2:0, MIP, MTS and dependent quantization on, three
candidates for every block and for chroma, 12-bit samples. No count depends on a sample value, a
QP or a candidate's mode. The search stage runs the predictor lane, the MIP lane and the lists of
this chapter, and the Search and decide stages chapter gives its schedule as built. Decide keeps the schedule of
the first release, on the first candidate of each block.

Search predictor lane
"""""""""""""""""""""

The lane holds four ``bly_pred`` instances at 16 samples per cycle (I0 to I3) without their MIP
path, so it predicts 64 samples per cycle at every block size. How the four instances share the
work depends on the level:

.. list-table::
   :header-rows: 1

   * - level
     - instance ``i`` predicts
     - requests
     - Hadamard job
   * - 4x4
     - block ``4q + i``, all instances in the same mode
     - one per cycle, quadrant ``q`` after quadrant
     - the four blocks of quadrant ``q``, one job per request
   * - 8x8
     - block ``16 + i``, all instances in the same mode
     - every four cycles, instance ``i`` one cycle after instance ``i - 1``
     - the 8x8 block, gathered from four beats
   * - 16x16
     - block 20 in its own mode
     - every 16 cycles, instance ``i`` two cycles after instance ``i - 1``
     - an 8x8 quadrant, gathered from eight rows
   * - chroma
     - one chroma mode, on Cb and then Cr
     - every four cycles
     - the 8x8 block

Each instance writes its predicted beats into four gather registers of 64 samples, laid out as
the four 4x4 quadrants of an 8x8 region in the ``PLANE_BEAT8`` order. A 4x4 beat takes a gather of
its own and fills its first quadrant, an 8x8 or chroma block fills one gather, and a 16x16
instance fills two gathers at row 7 and two at row 15. A 4x4 job takes the first quadrant of one
gather from each instance. The instance takes its next gather in turn at the first beat of each of
these units, so the gather of every beat is a constant. A job takes its gathers in the cycle in
which it is issued. The gathered prediction is registered in that cycle, and the 64 originals of
its 8x8 region are read from the original store. The lane subtracts one from the other in the next
cycle. A beat written into a gather in its issue cycle lands after the read, so a gather is free
for its instance's next unit in the cycle of its job. The Hadamard unit (``bly_satd``)
takes one job per cycle in the order of the lane's constant table. Within a level the stagger
keeps the jobs apart. Where windows overlap, two jobs can complete in one cycle. The table then
serves the 16x16 jobs first and the others oldest first. From 198 to 219 the 16x16 jobs of step 2
meet the chroma jobs and step 3 at 4x4, so a chroma job waits up to four cycles and a 4x4 job up
to two. An instance then holds at most three full gathers, and no 16x16 job waits, so ``a2`` is
in the list by 218. A gather is always taken before its instance writes it again, which the
checker asserts at the issue cycle.

Originals and references
''''''''''''''''''''''''

At counts 0 to 5 search reads the four luma quadrants and the Cb and Cr blocks from its copy in the
``PLANE_BEAT8`` shape into an original store (one ``bly_sram_1r1w`` of 4 words of 768 bits for
luma and one of 2 words for chroma, both flops). Every Hadamard job reads its 64 originals from
there, so the copy's port is free after count 11. The complexity for rate control comes from the
four luma words through the lane's Hadamard unit at counts 3 to 6, as they land.

Inside the CTU every reference run lies on row or column 3, 7 or 11. Search reads these six runs
at counts 6 to 11 (``PLANE_ROW`` at ``y`` 0, 4, 8 and ``PLANE_COLUMN`` at ``x`` 0, 4, 8) and holds
them with the left column and the row above from the line store, as decide already does. The
reference of every request is selected from these registers by a constant map, so references cost
no read after count 11.

Schedule
''''''''

Step 2 of a block needs ``a1`` and step 3 needs ``a2``. A result is known about 16 cycles after
its request at 4x4 and 8x8, and 32 cycles after its request at 16x16 (16 rows, the second
quadrant of the last row pair, five Hadamard stages, the quadrant sum, the mode bits and the list
update). The order of the windows below keeps every step behind the result it needs.

.. list-table::
   :header-rows: 1

   * - requests at counts
     - instances
     - work
   * - 24 to 67
     - all
     - step 1 at 4x4, 11 modes of four quadrants
   * - 68 to 111
     - all, staggered by one
     - step 1 at 8x8, 11 modes
   * - 112 to 148
     - all, staggered by two
     - step 1 at 16x16, three rounds of four, four and three modes
   * - 164 to 171
     - all
     - step 2 at 4x4, two modes per block, each instance on its own block's angles
   * - 172 to 179
     - all, staggered by one
     - step 2 at 8x8
   * - 183 and 185
     - I0, I1
     - step 2 at 16x16, ``a1`` known at 181
   * - 183 to 196
     - I2, I3
     - the four chroma modes on Cb, then on Cr
   * - 202 to 209
     - all
     - step 3 at 4x4
   * - 210 to 217
     - all, staggered by one
     - step 3 at 8x8
   * - 220 and 222
     - I0, I1
     - step 3 at 16x16, ``a2`` known at 218
   * - 255
     -
     - last regular result in the lists (block 20, step 3)

Within a window the lane's constant table places the requests as follows. At 4x4, mode ``m`` of
quadrant ``q`` is requested at ``24 + 4m + q`` in step 1 and step ``s`` sends its two modes ``k``
at ``164 + 4k + q`` and ``202 + 4k + q``. At 8x8, instance ``i`` sends mode ``m`` at
``68 + 4m + i``, and its two modes of steps 2 and 3 at ``172 + 4k + i`` and ``210 + 4k + i``. At
16x16, round ``r`` sends mode ``4r + i`` on instance ``i`` at ``112 + 16r + 2i``. The 11 modes of
step 1 are planar, DC and the angles 2, 6, ... 34 in this order. Step 2 sends ``a1 - 2`` and then
``a1 + 2``, and step 3 sends ``a2 - 1`` and then ``a2 + 1``. Chroma request ``n`` (0 to 7) is mode
``n mod 4`` on Cb for ``n`` below 4 and on Cr above. With ``n = 2k + j`` it is sent at
``183 + 4k + j``, by I2 for ``j = 0`` and by I3 for ``j = 1``.

A step 2 or step 3 angle outside 2 to 34 is still requested, so the counts do not change, but it
is marked empty and its result never reaches a list. The model skips these angles in the same way.
A 4x4 job carries four blocks with their own angles, so it has an empty flag per block.

The lane reads its table two counts ahead. For a request at count ``c`` it reads the best angle
at ``c - 2``, forms the mode and the empty flag at ``c - 1`` and sends the request at ``c``. A job
issued at ``t`` reaches ``bly_satd`` at ``t + 2`` and its sums at ``t + 7``. The lists unit
normalizes them at ``t + 8`` and makes the cost at ``t + 9``. Block 20 inserts its cost at
``t + 9``. A bank word is read at ``t + 9``, updated at ``t + 10`` and written at ``t + 11``. The
last step 1 job of block 20 issues at 172, so ``a1`` is written at 181. The register of block 20 is
read directly at ``c - 1``, so the request at 183 sees it at 182. In the same way ``a2`` is
written at 218 and seen at 219 for the request at 220. Both have no cycle to spare, and the lists
checker asserts both counts.

The lane does 188 jobs, exactly the 12,032 samples of 15 modes at three levels and four chroma
modes on two components, divided by 64.

Against the first-release search, the lane adds three ``bly_pred`` instances, the gathers (about
13 kbit of flops) and the list set, and the MIP lane adds ``bly_search_mip``, its
``bly_search_mip_cost``, a second ``bly_satd`` and the second list set. The first-release stage
measured 206,862 cells with one predictor and one Hadamard unit
(``make run-synth-bly_search_stage``). The stage with the lane has
not been synthesized.

Search MIP lane
"""""""""""""""

``bly_search_mip`` reads the byte-order table copy as before (80 reads, 368 cycles), but the pass
starts at count 28 instead of 24. The boundary of block 20 needs the row above, which the line
store gives at count 24. It is substituted by a ``bly_ref_gather`` at 25, averaged at 26 and loaded
at 27. The other 20 boundaries load at counts 28 to 47, before the 8x8 matrices are first used at
76. The table reads are:

.. list-table::
   :header-rows: 1

   * - counts
     - table rows
     - predictions completed
   * - 28 to 75
     - 16x16 matrices, one row a cycle
     - two every 8 cycles (one matrix, both transposes)
   * - 76 to 139
     - 8x8 matrices, one row every four cycles
     - eight every 8 cycles
   * - 140 to 395
     - 4x4 matrices, one row every 16 cycles
     - 32 every 16 cycles
   * - 401
     -
     - last reduced sample (373 cycles after the start)

Behind the lane, ``bly_search_mip_cost`` collects the reduced samples of one read group, upsamples
16x16 and 8x8 predictions with the block's own boundary, and presents four 4x4 predictions or one
8x8 block per cycle to its own ``bly_satd``. Every read group yields 512 samples, so the unit makes
one job per cycle at 16x16 and 8x8 and one every two cycles at 4x4. The reduced samples wait in
16 banks (one per position in a 4x4 reduced block) of two 384-bit words, one word per read group,
written 32 samples per cycle and read for four predictions per cycle. A transposed mode is put back
in sample order by the read address.

A group's eight jobs are issued in the eight cycles after its last reduced sample, the plain
transpose first and then the transposed one, each over the four quadrants or 8x8 blocks in order.
A job reads all 16 banks (the group's word) in its issue cycle and registers the selected reduced
samples with the block's boundary. It is upsampled in the next cycle, and the originals are read
from the unit's own store in the same cycle. The residual is registered in the third cycle, so a
job issued at ``t`` reaches ``bly_satd`` at ``t + 3`` and its list word is written at ``t + 12``.

The last group's eight jobs are issued at counts 402 to 409 and reach ``bly_satd`` at 405 to 412,
with the two transposes of a quadrant four jobs apart. Block 0 is final in the MIP list at 418 and
block 15 at 421, so the readout of block 0 at 421 has three cycles to spare. The first 16x16
group's jobs are issued at 42 to 49. With MIP off in the frame context the pass and the jobs run at
the same counts, and every job is marked empty, so the MIP list stays empty.

The boundaries come from one ``bly_ref_gather`` that substitutes one block per count from 24 in
the work order 20, 16 to 19, 0 to 15, from the reference runs, the original left column and the
row above. The stage averages each side two cycles later and loads ``bly_search_mip`` one cycle
after that, so block 20 loads at 27 and block 15 at 47. The cost unit keeps the substituted sides
of blocks 16 to 20 (the first ``N`` samples of each) for the upsampling.

Search lists
""""""""""""

Each lane keeps its own list of three per block, because both write in the same cycles. A list
entry holds the three best modes and costs, ranked by cost and then by mode code. Blocks
``4q + p`` and ``16 + p`` sit in bank ``p`` (a ``bly_sram_1r1w`` of 5 words of 120 bits, flops). An
update reads the block's word, inserts the new cost by ``JS`` and mode code and writes it back two
cycles later, so a block in a bank must not be updated again within three cycles. The job orders
keep this:

- at 4x4 the quadrant changes with every job (step 1 sends mode ``m`` of quadrant ``q`` at
  ``24 + 4m + q``),
- at 8x8 block ``16 + i`` gets one job every four cycles,
- the MIP lane takes the blocks of one transpose before the other.

Block 20 is updated every two cycles by the staggered 16x16 instances, so it has its own register,
which inserts a cost in one cycle.

The regular list has only two modes that are not angles, so from step 1 on it always holds an
angle, and its best angle is ``a1`` after step 1 and ``a2`` after step 2. Beside each regular bank
the lists unit keeps an angle store (a ``bly_sram_1r1w`` of 5 words of 6 bits, flops), and block
20 keeps its angle in a register. Each is loaded from the first angle of the updated list word
whenever that word is written, never from a running compare, so a value left from an earlier CTU
or from before a reset is overwritten by step 1 before step 2 reads it. Instance ``i`` reads the
store of bank ``i`` at every level, because its 4x4 and 8x8 blocks all sit in bank ``i``. Equal
costs go to the lower angle, as in the model, because the list ranks equal costs by mode code.

At count ``421 + b`` both lists of block ``b`` are read and merged into the three best of six, so
the list leaves at ``424 + b`` as today. The four chroma costs are kept in registers and sorted at
count 240.

Decide lanes
""""""""""""

Decide's work in the worst case is 168 beats of 16 samples (144 luma, 24 chroma), each
transformed with five pairs in the luma case, then quantized and dequantized once. Decide prices
a TU by its distortion in the transform domain (Encoder algorithm, section Candidate price), so it
has no inverse transform. We compared the datapaths on the measured cells of the 16-lane forward
transform (``make run-synth-bly_fwd_xform``). A forward transform is
169,559 cells of row pass (16 adder trees of 3,522 and shared products) and 353,200 of column pass
(16 lanes of 22,075). Forming five pairs needs three row outputs (DCT-II, DST-VII, DCT-VIII) and
five column passes, which is about 2.05 million cells at 16 lanes if DCT-VIII shares the sine
products of DST-VII. The first ``bly_mts_former``, with three full row passes and five
accumulating column passes, came to about 2.28 million (three row passes of 169,559 and five
column passes of 353,200). The former as now built has no accumulating pass and is far smaller
(section Verification plan), so the figures below are upper bounds and the choice stands.

.. list-table::
   :header-rows: 1

   * - datapath
     - forward transforms, cells
     - 16x16 chain ends at
     - note
   * - one 16-lane lane for everything
     - 2.05 million
     - not counted
     - the 48 4x4 TUs queue behind the larger TUs and the ready rule of the forward transform
   * - a 16-lane large lane and a 4x4 lane (chosen)
     - 2.05 million plus 0.18 million (``bly_mts_former4``)
     - 358
     - the 4x4 lane runs its 48 TUs beside the large lane
   * - two 16-lane lanes
     - 4.10 million
     - about 358
     - no gain on the chain, which is set by the trellis
   * - one 64-lane lane
     - about 8.2 million
     - not counted
     - four times the column passes and adder trees

The 16x16 chain is set by the trellis (128 cycles of quads and 53 of traceback) and not by the
width, so wider lanes buy little. The 4x4 lane needs no column accumulation, because a 16-lane beat
holds a whole 4x4 TU, and its passes are constant-multiplier networks. A 16-lane inverse
transform, which decide no longer needs, is about 0.54 million cells, and leaving it out does not
change the choice.

MTS pairs
'''''''''

The forward transform runs rows first, so the row pass needs only the three horizontal kernels and
the column pass forms the five pairs from them:

.. list-table::
   :header-rows: 1

   * - pair
     - horizontal kernel (row pass)
     - vertical kernel (column pass)
     - column pass input
   * - 0
     - DCT-II
     - DCT-II
     - DCT-II rows
   * - 1
     - DST-VII
     - DST-VII
     - DST-VII rows
   * - 2
     - DCT-VIII
     - DST-VII
     - DCT-VIII rows
   * - 3
     - DST-VII
     - DCT-VIII
     - DST-VII rows
   * - 4
     - DCT-VIII
     - DCT-VIII
     - DCT-VIII rows

``bly_mts_former`` is built like ``bly_fwd_xform`` from passes of constant products and
transpose stores, and it forms no product of two signals. Its row pass is three ``bly_xform_rows``
instances on the same beat, one per horizontal kernel, each with its kernel input tied to a
constant, so synthesis keeps only that kernel's products. The DCT-VIII instance is the DST-VII
network on the mirrored row with its odd outputs negated. Each row pass writes its own
``bly_xform_transpose``, and the three stores drain in step into the column passes:

- the DCT-II rows go through a ``bly_xform_rows`` with the DCT-II kernel tied, which gives pair 0,
- the DST-VII rows and the DCT-VIII rows each go through one ``bly_xform_sines``, which gives the
  DST-VII columns (pairs 1 and 2) and the DCT-VIII columns (pairs 3 and 4) of its input.

``bly_xform_sines`` has the five stages of a forward ``bly_xform_rows`` and two sets of 16 lane
trees. Its DCT-VIII output is the DST-VII network applied to the mirrored column, with the sign of
the odd outputs folded into the terms, so both sets multiply the same input lane by the same kernel
magnitudes. Synthesis builds each such product once, which gives 372 constant multipliers per
network against 327 for DST-VII alone. The rounding and the count of inverted terms enter each
tree as in ``bly_xform_rows``.

The columns leave the passes in the beats of ``bly_fwd_xform``'s column pass (lane ``l`` of beat
``j`` holds vertical frequency ``l mod N`` of horizontal frequency ``j x (16 / N) + l / N``). The
consumers take 4x4 groups from the last of the scan down to group 0, and the last group needs the
last column, so ``bly_mts_group_store`` holds the whole TU. It has 16 banks of one
``bly_sram_1r1w`` each, 32 words of 80 bits (one position of all five pairs) read directly, and a
TU takes the half that the previous TU did not use. Every column beat and every group touches each
bank once:

.. list-table::
   :header-rows: 1

   * - size
     - bank of coefficient (``x``, ``y``)
     - word in the half
   * - 16x16
     - ``(y + 4 x) mod 16``
     - ``x``
   * - 8x8
     - ``8 (x mod 2) + (y + 4 ((x / 2) mod 2)) mod 8``
     - ``x / 2``
   * - 4x4
     - ``4 x + y``
     - 0

The readout starts in the cycle after the last column and gives one group of all five pairs per
cycle. Its bank addresses and position order come from constant tables indexed by registers only.
The TU record follows the beats through two ``bly_xform_delay`` lines of five stages and waits in a
register while its TU drains from the transpose stores.

``bly_mts_former4`` does the same for one 4x4 TU per cycle. Its row pass makes three 4-point
outputs per row and its column pass five per column, all from constant multipliers, in five
register stages (input, row sums, first shift and clip, column sums, second shift and clip). It
gives the group in scan order.

``bly_inv_xform4`` is built for a 4x4 reconstruction with every pair, and decide does not use
it. It takes one group in scan order with its chosen pair and gives the residual in raster
order. It forms the column sums of all three kernels and keeps the vertical kernel of the
pair, then the row sums of all three and keeps the horizontal kernel, because constant products
are smaller than products with a selected kernel entry. It has six register stages (input, column
sums, first shift and clip, row sums, second shift, residual clip). The second rounding offset is
added in its own stage, because it depends on the bit depth.

The first group of a TU of ``B`` beats leaves ``11 + B`` cycles after its last residual beat
(12, 15 and 27 cycles at 4x4, 8x8 and 16x16). The 11 are the five stages of the row pass, the
five of the column pass, the group store write and the output register, and the ``B`` cycles are
spent in the transpose stores. ``bly_tools_pkg`` holds the 11 as ``MTS_FORMER_LEAD`` and the
latency as ``mts_former_latency``, which the unit test and the generator of
``bly_decide_table_pkg`` both read. The groups of a TU leave over ``B`` cycles, so the input
applies the spacing rule of ``bly_xform_framer`` at ``2 B - B'``, as ``bly_fwd_xform`` does without
``FEEDS_INVERSE``. A TU's first group then leaves after the last group of the TU before it, and
the TU after next writes a half no earlier than the cycle after the last read of that half.
``bly_mts_former_checker`` asserts that the columns of a TU arrive back to back, that a TU
completes no earlier than the last read of the previous one and that no column is written into
the half being read.

``bly_mts_select`` sums ``|C_p|`` of every group for each pair, adds
``(LS x mb(p)) >> (bd + n - 5)`` after the last group and returns the pair of lowest ``M(p)``,
ties to the lower pair, six cycles after the last group. With ``mts_en`` clear or for a chroma TU
it returns pair 0. Decide has one selector per lane.

Predictors and MIP table reads
''''''''''''''''''''''''''''''

``bly_pred`` holds the request after a MIP block one cycle per table row plus one, and cannot wait
for the table. Decide therefore has two predictors, each with its own part of the table:

.. list-table::
   :header-rows: 1

   * - predictor
     - requests
     - spacing, worst case
     - table copy
     - reads per CTU
   * - P0 (large lane)
     - 16x16 candidates at 24, 49, 74, 8x8 candidates ``j`` at ``99 + 7j``
     - 25 at 16x16, 7 at 8x8 (MIP)
     - rows 16 to 79, ``bly_mip_table`` of 64 rows
     - at most 48
   * - P1 (4x4 lane)
     - chroma ``m`` (``2c`` plus 1 for Cr) at ``24 + 4m``, 4x4 candidates ``i`` at ``48 + 3i``
     - 4 at chroma, 3 at 4x4 (MIP)
     - rows 0 to 15, ``bly_mip_table`` of 16 rows
     - at most 48

Candidate ``j`` of P0 is block ``16 + j / 3``, candidate ``j mod 3``, and candidate ``i`` of P1 is
block ``i / 3``, candidate ``i mod 3``. The candidate buffer has one read port, so the predictors
read it at counts apart. P0 loads the lists of blocks 20 and 16 to 19 into registers at counts 1
to 5, and P1 reads the list of block ``b`` at ``47 + 9b``, a cycle before its first candidate, and
holds it for all three. Every request sits at the count of a MIP request, whatever its mode. A
regular mode returns its rows earlier (7 cycles instead of 9, 10 or 16), and its beats wait in
P0's prediction store or in P1's four-entry 4x4 register, so the transforms take every beat at a
constant count. Both copies take every APB table write and keep the rows in their range. This
replaces the single 80-row copy of decide and gives each predictor a port of its own.

Coefficient feed and engines
''''''''''''''''''''''''''''

Until its pair is chosen a TU exists in five versions, and only the chosen one reaches an engine.

- 16x16 TUs are written group by group into the 16x16 pair store (48 words of 1,280 bits, five pairs
  of a group). A 16x16 slot reads one group every eight cycles, from the chosen pair, into its
  group register.
- 8x8 and chroma TUs pass through a delay line of ten groups, whose exit meets the choice. The
  chosen pair's four groups go into the TU register (1,024 bits) of the TU's slot.
- A 4x4 TU is one group. It passes through a delay line of seven groups into its slot's group
  register.

Every slot feeds its engine one quad per turn from its register. As the slot takes a group, a
``bly_quant`` on the same group writes the scalar levels and the 16 signs (256 bits) at word
``k x G + g`` of the path's level RAM, ``k`` being the TU's place in its path in the order of
``bly_decide_table_pkg``, ``G`` the groups of a TU of the path (16, 4 or 1) and ``g`` the group. The
same word holds the chosen pair's 16 coefficients of the group (256 bits more), which the
distortion needs beside the dequantized levels.

.. list-table::
   :header-rows: 1

   * - engine
     - slot 0
     - slot 1
   * - 0
     - 16x16 candidate 0
     - 16x16 candidate 1
   * - 1
     - 16x16 candidate 2
     - 4x4 TUs ``i`` with ``i mod 5 = 4``
   * - 2 to 5
     - chroma and 8x8 TUs ``k`` with ``k mod 8 = 2(e - 2)``
     - the same with ``k mod 8 = 2(e - 2) + 1``
   * - 6, 7
     - 4x4 TUs ``i`` with ``i mod 5 = 2(e - 6)``
     - 4x4 TUs ``i`` with ``i mod 5 = 2(e - 6) + 1``

``k`` numbers the six chroma TUs first and then the twelve 8x8 TUs. A slot starts an 8x8 TU at
least 34 cycles after its previous one (32 needed) and a 4x4 TU at least 14 cycles after its
previous one (12 needed). The turn is aligned at count 0, so slot 0 presents quads at even counts,
and every first quad below is rounded up to the turn of its slot.

.. list-table::
   :header-rows: 1

   * - TUs
     - slot cycles each
     - slot cycles in all
   * - 16x16 luma, 3
     - 128
     - 384
   * - 8x8 luma, 12
     - 32
     - 384
   * - 4x4 luma, 48
     - 8
     - 384
   * - 8x8 chroma, 6
     - 32
     - 192
   * - all
     -
     - 1,344 of 7,168 (19%)

Level paths
'''''''''''

An engine returns at most one group per cycle, and a slot returns one every second cycle at counts
of its own parity. Decide has three level paths, each taking at most one group per cycle:

- the 16x16 path takes engine 0 and slot 0 of engine 1. Candidates 0 and 1 share engine 0, and
  candidate 2 traces back at counts 309 to 339, after candidate 0 has ended at 303.
- the 8x8 path takes engines 2 to 5. TUs ``k`` and ``k + 2`` share a turn and start at least eight
  cycles apart, so their four groups do not overlap.
- the 4x4 path takes engines 6 and 7 and slot 1 of engine 1, one group per TU.

A path reads the level RAM at the group's count, applies the sign to every nonzero level, adds the
group's rate terms to the TU's rate and dequantizes the group with ``bly_dequant``. With dependent
quantization off the path takes the scalar levels of the level RAM at the same counts, with every
state 0, and ignores the engine. Each path then adds the group's ``(C - C')^2`` to the TU's
``Dt``, with ``C`` from the same level RAM word, in the registers of the DC subset's distortion
(Search and decide stages, section Distortion). Every path takes at most one group per cycle, so
one distortion unit per path is enough.

The feed and level path are built as follows:

- TUs are numbered in the order of ``bly_decide_table_pkg``: chroma 0 to 5, 16x16 candidates 6 to
  8, 8x8 TUs 9 to 20 and 4x4 TUs 21 to 68. The former, the selectors and both units carry this
  number in ``bly_mts_tu_t``.
- The feed asserts ``stage_trellis_align`` at count 1, which puts turn 0 on the even counts.
- A 16x16 slot reads the pair store three cycles before the first quad of each group. An 8x8 or
  4x4 group is taken from the delay line exit into its slot register and its ``bly_quant``.
- Each level path keeps one list of TUs for the groups that leave the engines at odd counts and
  one for those at even counts. It reads the level RAM one cycle before a group leaves its engine,
  gives the ``bly_level_group_t`` one cycle after it and the dequantized group, in raster order of
  the 4x4 block with its TU number and group, six cycles after it.
- The TU rate is not built yet. The path gives the level record to the rate unit instead.

Decide schedule
"""""""""""""""

The latencies are those of Predictor, transforms and quantizer, plus the new units: five-pair
forward transform (first group ``11 + B`` cycles after the last beat), selection 6,
from choice to the first quad 3, level path and dequantizer 6, distortion 8, ``J`` 4 and
``bly_mts_former4`` 5. From its last quad an engine returns group 0 of a TU 23 cycles later and
one group every second cycle after it, so a 16x16 TU drains in 53 cycles, an 8x8 TU in 29 and a
4x4 TU in 23. The 47 cycles that ``make unit-trellis`` measures for a 4x4 TU include a wait behind
the traceback of a 16x16 TU on the same slot, and no slot of this schedule holds both sizes. The
generator of ``bly_decide_table_pkg`` fails unless, on every engine slot, each TU's first quad
comes after the last quad of every TU that started before it, its group 0 leaves after the last
group of every such TU, and at most two of them are still busy (first quad to last group) at its
first quad. The feed checker asserts every first quad at its count and the level path checker
every group at its count, so the 23 cycles are checked on every TU that ``unit-trellis_feed`` runs.

The generator reads the former latencies from ``bly_tools_pkg`` and derives the former's counts
below from the last beat of each TU. It also checks the ready rule of ``bly_mts_former`` on the
beats of the large lane.

Large lane
''''''''''

.. list-table::
   :header-rows: 1

   * - TU
     - beats into the forward transform
     - last group
     - first quad
     - last group out of the engine
     - ``J``
   * - chroma ``m`` (0 to 5)
     - ``34 + 4m`` to ``37 + 4m``
     - ``55 + 4m``
     - ``64 + 4m``, plus 1 for odd ``m``
     - 123, 128, 131, 136, 139, 144
     - 141, 146, 149, 154, 157, 162
   * - 16x16 candidate 0
     - 58 to 73
     - 115
     - 124
     - 303
     - 321
   * - 16x16 candidate 1
     - 74 to 89
     - 131
     - 141
     - 320
     - 338
   * - 16x16 candidate 2
     - 93 to 108
     - 150
     - 160
     - 339
     - 357
   * - 8x8 ``j`` (0 to 7)
     - ``133 + 4j`` to ``136 + 4j``
     - ``154 + 4j``
     - ``163 + 4j``, plus 1 for even ``j``
     - ``222 + 4j``, plus 1 for even ``j``
     - ``240 + 4j``, plus 1 for even ``j``
   * - 8x8 ``j`` (8 to 11)
     - 168, 175, 182, 189, four each
     - 189, 196, 203, 210
     - 198, 205, 212, 219
     - 257, 264, 271, 278
     - 275, 282, 289, 296

The 8x8 TUs start at 133 because the former waits 24 cycles after a 16x16 TU. That rule also
puts the first group of 8x8 TU 0 at 151, right after the last group of 16x16 candidate 2. From
``j = 8`` they wait for P0, which delivers an 8x8 MIP block every seven cycles. ``J`` of a TU is
18 counts after its last group leaves the engine: 6 for the level path and dequantizer, 8 for the
distortion and 4 for the cost. No TU waits on another after the engines.

The 16x16 chain
'''''''''''''''

.. list-table::
   :header-rows: 1

   * - step of 16x16 candidate 2
     - cycles
     - ends at count
   * - request to P0
     -
     - 74
   * - MIP latency and 16 rows
     - 16 + 15
     - 105
   * - store read, original and residual
     - 3
     - 108
   * - five-pair forward transform, last group
     - 27 + 15
     - 150
   * - pair choice
     - 6
     - 156
   * - store read and first quad, on the turn of slot 0
     - 4
     - 160
   * - 64 quads
     - 126
     - 286
   * - step latency, end state and traceback of 16 groups
     - 53
     - 339
   * - level path and dequantizer, last group
     - 6
     - 345
   * - coefficient error, square, group sum, ``Dt``
     - 8
     - 353
   * - shift of ``Dt``, ``lambda x Rt``, ``J``
     - 4
     - 357
   * - block cost, partition, chroma choice, decision record
     - 15
     - 372

The decision buffer loads at 447, which leaves 75 cycles.

4x4 lane
''''''''

.. list-table::
   :header-rows: 1

   * - step of 4x4 candidate ``i`` (0 to 47)
     - ends at count
   * - request to P1
     - ``48 + 3i``
   * - MIP beat, 4x4 register
     - ``58 + 3i``
   * - ``bly_mts_former4``, five-pair group
     - ``63 + 3i``
   * - pair choice
     - ``69 + 3i``
   * - first quad, rounded up to the turn of the slot
     - ``72 + 3i`` or ``73 + 3i``
   * - last group out of the engine
     - ``101 + 3i`` or ``102 + 3i``
   * - level path and dequantizer, dequantized group
     - ``107 + 3i`` or ``108 + 3i``
   * - coefficient error, square, group sum, ``Dt`` and ``J``
     - ``118 + 3i`` or ``119 + 3i`` (260 for the last)

Modes other than the worst case
'''''''''''''''''''''''''''''''

Every mode runs these counts. An empty candidate keeps its slot idle and gets a cost of all ones.
In 4:0:0 the chroma TUs are not requested. With MTS off both selectors return pair 0, with MIP off
the requests keep their MIP counts, and with dependent quantization off the levels come from the
level RAMs. A frame whose tool switches change at a start of frame changes nothing but these
choices, because each stage reads the switches from the frame context of its token.

Storage
"""""""

Every array read by index sits behind ``bly_sram_1r1w``. The macro counts follow the wrapper's
choice of the fewest register-file macros.

.. list-table::
   :header-rows: 1

   * - array
     - words x bits
     - built as
     - written, per cycle
     - read, per cycle
   * - search original stores, lane and MIP cost unit
     - 4 x 768 and 2 x 768 in the lane, 4 x 768 in the cost unit
     - flops
     - one quadrant or chroma block at counts 2 to 7, the luma words into both
     - one Hadamard job of its own unit
   * - search list banks, regular and MIP
     - 8 banks of 5 x 120
     - flops
     - one update per bank
     - one update per bank, and one block at ``421 + b``
   * - search reduced sample buffer
     - 16 banks of 2 x 384
     - flops
     - one position of 32 predictions
     - 16 positions of four predictions
   * - decide P0 prediction store
     - 96 x 192
     - 3 macros of 128 x 64
     - one beat from P0
     - one beat for the forward transform
   * - decide 4x4 original store
     - 16 x 192
     - flops
     - one 4x4 block from the copy at counts 6 to 21
     - one block for the 4x4 lane
   * - five-pair transpose stores, one per row kernel
     - 16 banks of 32 x 16 each
     - flops
     - one row beat
     - one column beat
   * - five-pair group store
     - 16 banks of 32 x 80
     - flops
     - one column beat of five pairs
     - one group of five pairs
   * - 16x16 pair store
     - 48 x 1,280
     - 20 macros of 64 x 64
     - one group of five pairs
     - one group, the chosen pair's 256 bits used
   * - level RAMs, 16x16, 8x8 and 4x4 paths
     - 48, 72 and 48 x 512, levels, signs and the chosen coefficients
     - 8 macros each
     - one group at the feed
     - one group at its traceback count
   * - decide MIP table copies
     - 64 x 512 and 16 x 512
     - ``bly_sram_sp``, two macros of 64 x 256 each
     - one APB word merged into its row
     - one row per cycle by P0 or P1

The delay lines (10 and 7 groups of 1,280 bits) and the slot registers (about 11 kbit) are flops
that nothing indexes. The prediction store and coefficient park of today's decide are replaced by
the arrays above. Without the parks and the coefficient queues, and with the coefficients in the
level RAM words, decide's new arrays hold 47 register-file macros and about 39 kbit of flops. The
former's three transpose stores and its group store add 64 kbit of flops (24,576 and 40,960 bits),
in place of the 34,560 bits of hold registers of its first version.

New units
"""""""""

Shared records go into a new package ``bly_tools_pkg``:

.. list-table::
   :header-rows: 1

   * - type
     - fields
   * - ``bly_coef_group_t``
     - 16 signed coefficients of ``COEF_W`` bits, scan position ``16g`` at index 0
   * - ``bly_pair_group_t``
     - ``bly_coef_group_t`` of each of the ``MTS_PAIRS`` (5) pairs, pair 0 at index 0
   * - ``bly_mts_tu_t``
     - TU number (7 bits, 0 to 68), size code, bit depth, chroma flag, MTS enable
   * - ``bly_level_group_t``
     - 16 level magnitudes of 15 bits, 16 signs, 16 quantizer states
   * - ``bly_search_job_t``
     - level, block, mode code, tag of one Hadamard job

``bly_decide_table_pkg`` holds the constant table of decide (request, feed, slot and traceback
counts of every TU) and is generated with its generator, which checks the slot spacing, one
read per cycle on the pair store and one group per cycle on each level path.

.. list-table::
   :header-rows: 1

   * - module
     - function
     - main ports
   * - ``bly_mts_select``
     - pair choice of one TU
     - ``stage_select_valid``, ``stage_select_first``, ``stage_select_last``, ``stage_select_tu``
       (``bly_mts_tu_t``), ``stage_select_lambda`` (``LS``, 21 bits), ``stage_select_coef``
       (``bly_pair_group_t``) in. ``select_stage_valid``, ``select_stage_tu``,
       ``select_stage_pair`` (``bly_mts_t``), ``select_stage_cost`` (five ``M(p)`` of 25 bits) out
   * - ``bly_mts_former``
     - five-pair forward transform, 16 lanes
     - ``stage_former_valid``, ``stage_former_first``, ``stage_former_tu``,
       ``stage_former_residual`` (16 lanes of ``RESID_W``) in, ``former_stage_ready`` out.
       ``former_stage_valid``, ``former_stage_first``, ``former_stage_last``,
       ``former_stage_group`` (4 bits), ``former_stage_tu``, ``former_stage_coef``
       (``bly_pair_group_t``) out
   * - ``bly_mts_former4``
     - five-pair forward transform of one 4x4 TU per cycle
     - ``stage_former4_valid``, ``stage_former4_tu``, ``stage_former4_residual`` (16 lanes of
       ``RESID_W``, raster order) in. ``former4_stage_valid``, ``former4_stage_tu``,
       ``former4_stage_coef`` (``bly_pair_group_t`` in scan order) out, five cycles later
   * - ``bly_xform_sines``
     - DST-VII and DCT-VIII column passes of ``bly_mts_former`` on one input
     - one beat in, as ``bly_xform_rows`` takes it, and one beat of each kernel out five cycles
       later
   * - ``bly_mts_group_store``
     - group store of ``bly_mts_former``
     - column beats of the five pairs with the TU record in, one group of the five pairs per cycle
       out, from the cycle after the last column
   * - ``bly_inv_xform4``
     - 4x4 inverse transform of any pair, one TU per cycle
     - ``stage_inv4_valid``, ``stage_inv4_tu``, ``stage_inv4_pair``, ``stage_inv4_coef`` (scan
       order) in. ``inv4_stage_valid``, ``inv4_stage_tu``, ``inv4_stage_residual`` (16 lanes of
       ``RESID_W``, raster order) out, six cycles later
   * - ``bly_trellis_feed``
     - delay line or pair store, slot registers, scalar levels of one path
     - former groups and choice in, the engine's pair inputs, ``stage_trellis_align`` and the
       level RAM write out, the TU schedule from ``bly_decide_table_pkg``. Every ``feed_trellis_*``
       output but ``feed_trellis_align`` has one index per slot of the path (``SLOTS`` is 3, 8 or
       5 for the 16x16, 8x8 and 4x4 paths), and index ``j`` carries the path's TUs ``k`` with
       ``k mod SLOTS = j``
   * - ``bly_level_path``
     - sign, rate and dequantization of one path
     - engine groups and level RAM read in, ``bly_level_group_t`` to the rate unit, dequantized
       group and TU rate out. As built it names its dequantized group a queue port, and its level
       word does not yet carry the coefficients
   * - ``bly_search_lane``
     - four ``bly_pred``, gathers and the job issue
     - request per instance and references in, ``bly_search_job_t`` and 64 residual samples out
   * - ``bly_search_lists``
     - list banks of both lanes, update and readout
     - Hadamard results of both lanes and the CTU's QP (``stage_lists_qp``, read for the search
       lambda at count 21) in, ``bly_cand_list_t`` at ``421 + b`` out
   * - ``bly_search_mip_cost``
     - reduced sample buffer, upsampling and job issue of the MIP lane
     - ``mip_search_*`` of ``bly_search_mip``, the block boundaries and the original words in, a
       job to ``bly_satd`` out. It keeps its own original store, because the lane reads the other
       one in every cycle in which a job issues

``bly_mip_table`` gets the parameters ``ROW_FIRST`` and ``ROWS`` for the two decide copies.

Checkers
""""""""

The stage checkers assert the counts of the tables above:

- every request finds its predictor ready and every beat of a TU is stored before the transform
  reads it,
- every pair choice, first quad and traceback group arrives at its count from
  ``bly_decide_table_pkg``, and ``trellis_stage_ready`` is high at every first quad,
- each level path takes at most one group per cycle, and every coefficient error of its
  distortion lies between ``-2^15`` and ``2^15``,
- each search gather is taken before its instance writes it again, no list word in a bank is
  updated twice within three cycles, and the angle register of block 20 holds ``a1`` from 182
  and ``a2`` from 219,
- the candidate buffer is read at most once per cycle,
- the search MIP table is read at exactly the counts of the Search MIP lane table, the last
  reduced sample is at 401, MIP jobs reach their ``bly_satd`` from 45 to 412 and the last MIP
  Hadamard result is at 417, so the MIP list of block 0 is final by 418 and of block 15 by 421,
- the decision record is final by 447.

Verification plan
"""""""""""""""""

.. list-table::
   :header-rows: 1

   * - test
     - checks
     - status
   * - ``unit-mts_select``
     - ``bly_mts_select`` against a Python model of ``M(p)`` written from the Encoder algorithm:
       1,500 TUs of every size and bit depth, ``LS`` from the lowest to the highest base QP,
       full-scale, sparse and zero groups, ties made on purpose, MTS off and chroma TUs, input
       gaps, scrambled TU records after the first group, and a reset in the middle of a TU
     - pass: 1,499 choices and costs equal, 188 of them with tied costs, every choice six cycles
       after the last group. A copy with ties given to the higher pair fails it
   * - ``unit-mts_former4``
     - ``bly_mts_former4`` against ``xform_model.py``: 3,000 TUs at 8, 10 and 12 bits with
       random, small, full-scale, zero and 13-bit residuals and the full-scale sign patterns of
       every pair's basis functions, back to back and with 30% gaps, and a reset with three TUs
       in flight
     - pass: 2,997 TUs equal in all five pairs, each five cycles after its input. A copy with the
       kernels of pairs 2 and 3 swapped fails it
   * - ``unit-mts_former``
     - ``bly_mts_former`` against ``xform_model.py``: 1,500 TUs at 4, 8 and 16 points and 8, 10
       and 12 bits with random, small, full-scale, single-sample, zero and 13-bit residuals and the
       full-scale sign patterns of every pair's basis functions. TUs follow at the ready rule, back
       to back and then with 30% gaps between beats. A reset falls with one TU in the column pass
       and the first beat of the next in the row pass, and the next TU starts in the first cycle
       after it
     - pass: 1,498 TUs (515 at 4x4, 477 at 8x8, 506 at 16x16) and 10,519 groups equal in all five
       pairs, with the group number and the first and last flags, the first group
       ``mts_former_latency`` cycles after the last beat and the others back to back, and the
       store and group store checkers quiet. Six expected coefficients are at the clip limits. A
       copy of the first version with the two middle groups of an 8x8 TU swapped failed it, and
       no planted copy has been run on this version
   * - ``unit-inv_xform4``
     - ``bly_inv_xform4`` against ``xform_model.py``: 3,000 TUs at 8, 10 and 12 bits in random
       pairs, with random, small, full-scale, sparse and zero coefficients and the forward
       coefficients of random and full-scale residuals, back to back and with 30% gaps, and a
       reset with three TUs in flight followed by a TU in the first cycle after it
     - pass: 2,997 TUs equal (637, 614, 601, 550 and 595 in pairs 0 to 4), each six cycles after
       its input, with 5,185 residual samples at the clip limits. A copy that takes the vertical kernel from the horizontal one of the pair fails it
   * - ``unit-trellis_feed``
     - the three feeds, eight engines and three level paths against the C model's trellis, scalar
       quantizer and dequantizer, with every former group and choice at its count of the constant
       table: one CTU of 69 TUs at every QP of 8, 10 and 12 bits with dependent quantization on
       (random and initial snapshots by turns), one in three of those QPs again with it off,
       choices of every pair or of pair 0 only, 5% zero and 7% full-scale coefficient sets, 20
       random CTUs and four resets in traffic
     - pass on seeds 1 and 2: 19,458 TUs in 282 CTUs each, levels, signs, states and dequantized
       coefficients equal, every group of the level paths and every dequantized group at its count
       of the table, and the feed, level path and engine checkers quiet. The TU rate is not built
   * - ``unit-search_lane``
     - ``bly_search_lane``, ``bly_satd`` and ``bly_search_lists`` against the C model's full search
       with MIP off: three seeds of six frames of 4 x 3 CTUs at 8, 10 and 12 bits, QP over the
       whole range, the row above on and off, picture edges, gaps between CTUs, a reset in
       mid-slot in three frames, random initial state, and the lane and lists checkers on
     - pass: 216 CTUs, 4,536 lists equal to the model in mode and cost, and the chroma lists
       equal. Every seed has mixed 4x4 jobs and ``a1`` and ``a2`` at 2 and at 34. The last regular
       update is at 255, a gather waits at most 2 cycles at 4x4 and 4 at chroma, and an instance
       holds at most three full gathers. This test runs with MIP off
   * - ``unit-search``
     - the search stage with both lanes against the C model's search with MIP on: seeds 1 to 4 of
       5 x 3 CTUs at 8, 10 and 12 bits with random weights, and two directed 12-bit frames (seeds 5
       and 6) of full-scale checkerboards with weights of -128 and 127. Every fifth CTU takes a
       frame context with MIP off. The MIP list of every block is also compared before the merge
       with the model's three best MIP modes
     - pass: 90 CTUs, 1,890 merged lists and 1,890 MIP lists equal to the model in mode and cost.
       Every run lists plain and transposed MIP modes at all three sizes, and MIP modes reach the
       merged lists in every run

``bly_mts_select`` was synthesized alone with ``syn/synth.tcl`` and timed with ``syn/sta.tcl`` at
the slow corner (``make run-synth-bly_mts_select`` and ``make run-sta-bly_mts_select``, with a file
list of its own four sources). It has 19,252 cells, 2,344 of them flops, in 2,684 square
micrometres, and its worst setup slack at 480 MHz is +781 ps, on the 24-bit TU sum.

The same run of ``bly_mts_former4`` stopped after an hour in the generic abc pass of ``synth``,
whose fraig step is slow on constant-multiplier networks. With ``BLY_GENERIC_ABC=0`` that pass is
left out and the cell mapping is unchanged. The run then took 41 minutes on the shared machine
(``make run-synth-bly_mts_former4`` and ``make run-sta-bly_mts_former4`` with its own file list).

``bly_trellis_feed`` and ``bly_level_path`` were synthesized the same way at their default path,
the 8x8 path (``make run-synth-bly_trellis_feed``, ``make run-synth-bly_level_path`` and the
``run-sta`` targets, with a file list of their own sources), and ``bly_search_lists`` with
``make run-synth-bly_search_lists`` and ``make run-sta-bly_search_lists``. ``bly_search_mip`` and
``bly_search_mip_cost`` were synthesized with ``make run-synth-bly_search_mip`` and
``make run-synth-bly_search_mip_cost`` and the ``run-sta`` targets on the design's file list. Both
are among the blocks that ``make synth`` maps before the stages and reads as black boxes. The
reduced-sample buffer and the cost unit's original store are most of its flops (12,288 and 3,072
bits).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - area, square micrometres
     - worst setup slack at 480 MHz
   * - ``bly_mts_select``
     - 19,252
     - 2,344
     - 2,684
     - +781 ps, TU sum
   * - ``bly_mts_former4``
     - 178,488
     - 4,802
     - 21,277
     - +429 ps, column sums
   * - ``bly_trellis_feed``, 8x8 path
     - 123,538
     - 22,814
     - 17,723
     - +492 ps, magnitude times scale product of its ``bly_quant``
   * - ``bly_level_path``, 8x8 path
     - 31,282
     - 1,976
     - 3,692
     - +562 ps, level times scale product of its ``bly_dequant``
   * - ``bly_search_lists``
     - 51,529
     - 8,984
     - 7,294
     - +169 ps, Hadamard sums into the 8x8 normalization
   * - ``bly_search_mip``
     - 135,184
     - 10,075
     - 17,400
     - +424 ps, boundary input into the 8x8 input vectors
   * - ``bly_search_mip_cost``
     - 107,670
     - 19,882
     - 15,146
     - +948 ps, size input into the reduced-sample bank write

The feed's flops are mostly its delay line of ten five-pair groups (12,920 bits) and the TU
registers of its eight slots (8,192 bits). The 16x16 and 4x4 paths, the level RAMs and the pair
store were not synthesized, and neither was ``bly_inv_xform4``. ``bly_mts_former`` is
synthesized with ``bly_xform_tree`` and ``bly_xform_transpose`` synthesized first and read as
black boxes (``make run-synth-bly_mts_former run-sta-bly_mts_former BLY_GENERIC_ABC=0``). Its
first run on this version had not left the generic optimization after 33 minutes on a shared
machine out of free memory, so no cell count or slack of the former is known yet. The area
figures above for the former and the units not yet built are estimates from the measured
transforms.
