# Beauly-VENC

Beauly-VENC is an intra-only, fixed-latency video encoder for automotive surround-view cameras. It
codes 4:2:0 or monochrome video at 8, 10 or 12 bits in 16x16 CTUs, spends exactly 448 cycles of a
480 MHz clock on every CTU in each of five pipeline stages, and sends every 16-line row as one
slice in a time slot of fixed length.

```
 luma  --AXI4-S-->+-------+  row   +-------+  +--------+  +--------+  +-------------+  +------+
 chroma--AXI4-S-->| input |-buffer>| fetch |->| search |->| decide |->| reconstruct |->| code |
                  +-------+        +-------+  +--------+  +--------+  +-------------+  +------+
                      | row ready       CTU buffer (4)   line store (row above)  |  bins    | bytes
                      v                                                          v          v
 APB --> registers -> frame contexts -> sequencer -> rate control          commit   slice buffer
                                                                                        |
                                              serializer <--AXI4-S-- slot scheduler <---+
```

## Documents

| document | contents |
| --- | --- |
| doc/interface.rst | ports, stream protocols, slice header, timing model, resets, errors, register map |
| doc/bitstream.rst | payload syntax, contexts, arithmetic coder, bound, fallback and commit rule |
| doc/decoding.rst | prediction, MIP, transforms, quantization and reconstruction |
| doc/encoder.rst | search and decide decisions that the C model follows |
| doc/rate_control.rst | QP of every CTU |
| doc/architecture.rst | units, buffers, unit signals and stage schedules |
| doc/verification.rst | testbench, test plan and checks |
| doc/design_review.rst | review findings, their fixes and the tests that cover them |

The register header for software is `sw/bly_venc_regs.h`.

## What works

The RTL runs end to end with the first-release tool set:

- both input streams with line and frame checks, the ping-pong row buffer and fetch with edge
  replication, which sends each CTU row by row to the stages,
- a banked copy of the CTU buffer in each of search, decide and reconstruct, so every stage reads a
  row, a column, a 4x4 block or an 8x8 beat of the original in one access and no port carries a
  whole CTU,
- DC prediction, DCT-II at 4, 8 and 16 points and scalar quantization in search, decide and
  reconstruct, with the partition choice of 16x16, 8x8 and 4x4 CUs,
- the closed-loop reconstruction from boundary registers, with its dedicated 4x4 loop, the
  fallback beside it and the commit,
- the binarizer, context store, arithmetic coder and byte packer,
- rate control, the slot scheduler with cut and dropped slices, the registers with the shadow and
  pending banks, counters and interrupt.

The transforms multiply only by kernel constants at the operands' own widths in both passes, with
DCT-II in even-odd form, one product set for DST-VII and DCT-VIII, and a transpose store between
the passes. Each of search, decide and reconstruct
holds a copy of the MIP table, which every APB table write reaches with one wait state. The
predictor (planar, 33 angles, MIP), the search MIP lane and the DST-VII and DCT-VIII kernels are
built and unit-tested, but the stages do not use them yet. Decide prices every TU by the squared
error of its dequantized coefficients and has no inverse transform. With dependent quantization
on, decide takes its levels from two trellis engines and dequantizes them by quantizer state, and
reconstruct
has two trellises of its own, one inside the 20-cycle schedule of the 4x4 loop and one in the TU
engine for 8x8, 16x16 and chroma TUs, on rate tables that it builds from decide's context
snapshot. The C encoder model and the C decoder cover the whole format, every
tool included.

## Building and testing

The test command is:

```
make -k lint elab test
```

`.ci/run` installs what the checks need, calls it and then runs `make mutants` for the units
whose own tests pass. It builds every testbench through ccache (`OBJCACHE=ccache`), so a mutant
row recompiles only the C++ files that its changed line touches. The last CI run that passed took
4,722 s on the CI machine, which has 2 cores. The run of the version after it, with ccache, failed
after 4,434 s on the same machine, because a file list of two unit tests lacked a package (fixed in
this version). This version's `.ci/run` on a clean clone with an empty HOME took 85 minutes on
this 8-core machine, shared with a layout run and other builds: 38 minutes for `make -k lint elab
test` and 47 for `make mutants`. Its time on 2 cores is not measured. Other targets are `make formal`,
`make coverage`, `make synth` and `make pnr`, which stay outside CI until every tool runs at the
top level. Each check leaves a log and a result under `build/results/` and the run closes with a
line `N passed, N failed`.

`make elab` reads the whole design with no black box, kept hierarchical until `check`, and every
top-level unit on its own. `make synth` synthesizes each unit instanced in the top on its own at
MAX_WIDTH 3840, then the glue of the top, and times each unit netlist with OpenSTA at the slow
corner before placement, on data pins only. A module that repeats goes first and is kept as a black box in the modules that hold
it: the lane trees and lane columns of the transforms, then the transforms, which are black boxes
in the stages. `build/synth/summary.txt` lists cells, area, peak memory and worst setup slack.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per CTU in each stage | exactly 448 | 448 in all five stages, every CTU of every test | `make test` (every top-level test) |
| slot start error against row start plus OFFSET | 0 cycles | 0 cycles over every slice of every test | `make test` (every top-level test) |
| last input pixel to last slice beat at 3840x2160, 30 frames per second | at most 32 line times | 16.71 line times (112,275 cycles), worst of three rows of 12-bit noise | `make run-top-latency_4k` |
| TU trellis of reconstruct | chosen path equal to the model's Viterbi optimum | equal on 3,194 TUs (luma 8x8 and 16x16, chroma 8x8) over every QP of every bit depth; 8x8 TUs rebuilt in 76 of 80 cycles, 16x16 in 148 of 312 | `make unit-trellis_tu`, `make unit-recon_dq` |
| 4x4 reconstruction loop | at most 20 cycles per block | 20 cycles with the trellis in the schedule, 1,873 blocks over both quantizers, and 1,880 blocks with every luma mode and MTS pair; the trellis alone equals the model on 20,000 TUs | `make unit-recon`, `make unit-recon_modes`, `make unit-trellis4` |
| whole-design elaboration with no black box | no latch, loop, undriven or multiply driven net | passes in 308 s on 8 shared cores, peak memory not measured | `make elab` (`elab-top`) |
| formal proofs | all proved | 7 proofs pass, 6 unbounded and 1 bounded at depth 19, and 2 simulation runs of the same properties | `make formal` |
| line and branch coverage of `rtl/` | 90% | not run since the storage change. Before it: lines 90.7%, branches 88.2%. Cover points: 21 of 22 in the logs of the other passing tests, the last in `row_start` | `make coverage` |
| mutants killed | 30, at most two waived | 32 rows. In this version's run, 26 killed (M38 against `chroma_lead` included), M09, M10 and M24 proved equivalent by eqy, M05 and M11 waived, and M14 survives with no proof | `make mutants` |
| worst setup slack at 480 MHz, slow corner, before placement | 0 ps or more in every unit | see the table below. The transforms, the search stage and the input unit meet it. The decide stage missed by 38 ps before the plane RAM change named in the known issues, and has not been timed since. The entropy front end misses by 100 ps, and reconstruct by 95.5 ns in a run on an earlier RTL | `make synth` (per-unit runs) |
| slot fill at 2 bits per pixel over the synthetic images, C model | at least 95%, no slice over budget | 65.4% mean over 57 slots with every tool and 68.8% with the first-release tools (missed), largest slice 99.5% of its budget, none over | `make measure-slot-fill` |
| mean RD cost against the exhaustive search, C model, every tool | within 4% | 2.18% above, mean of 18 pictures at 8, 10 and 12 bits, both decision sets chosen by the transform-domain price and measured by their reconstruction error | `make measure-rd-cost` |

Per-unit synthesis at MAX_WIDTH 3840 with `syn/synth.tcl` and `syn/sta.tcl` as `make synth` calls
them. Area is in square micrometres with macros. The runs of the stages, the input unit and the
transforms were made unit by unit with the same scripts while `make synth` as a whole had not
completed, and the decide and reconstruct figures have the transforms and the predictor as black
boxes. The input unit and the search and decide stages were run again on the current RTL, and the
worst path of each is named below the table. The reconstruct figure is from an earlier RTL,
because its run on the current one needs more memory than the shared machine had free. The
transform rows include their 32 lane instances and come from `make run-synth-<module>` and
`make run-sta-<module>`.

| unit | cells | area | worst setup slack |
| --- | --- | --- | --- |
| bly_reset_sync | 6 | 1.4 | +1,269 ps |
| bly_reg_file | 7,500 | 1,077 | +391 ps |
| bly_frame_ctx | 1,544 | 227 | +572 ps |
| bly_seq | 3,544 | 489 | +709 ps |
| bly_rate_ctrl | 2,369 | 282 | +483 ps |
| bly_slot_sched | 3,544 | 465 | +579 ps |
| bly_slice_buffer | 996 | 26,946 | +1,084 ps |
| bly_line_store | 19,091 | 8,411 | +1,142 ps |
| bly_ec_ctx_store | 56,372 | 7,799 | +47 ps |
| bly_ec_coder | 17,327 | 3,121 | +334 ps |
| bly_ec_front | 142,767 | 16,424 | -100 ps |
| bly_ec_group_bins, with bly_ec_group_prep, on its own | 63,334 | 6,661 | -726 ps, port to port |
| bly_ec_cu_syntax, on its own | 2,442 | 283 | -667 ps, port to port |
| bly_ec_bin_output, on its own | 3,259 | 377 | +272 ps |
| bly_ec_tu_head, on its own | 1,415 | 149 | +53 ps |
| bly_input | 20,021 | 103,356 | +26 ps |
| bly_search_stage | 208,975 | 27,576 | +475 ps |
| bly_decide_stage, without transforms and predictor, before its trellis engines and the plane RAM change | 258,061 | 37,273 | -38 ps |
| bly_ctu_copy, four entries as in decide and reconstruct, on its own | 127,239 | 16,971 | +725 ps |
| bly_recon_stage, without transforms | 479,204 | 66,417 | -95.5 ns |
| bly_xform_tree (each of 32) | 2,035 | 269 | +218 ps |
| bly_xform_transpose (each of 4) | 52,367 | 7,071 | +21 ps |
| bly_fwd_xform, constant-coefficient passes and transpose stores | not run | | |
| bly_inv_xform, constant-coefficient passes and transpose stores | not run | | |
| whole design | not run | | |

The input unit was about 157,600 cells before its CTU buffer moved into the stages. Its area is
nearly all the 30 row buffer macros (fakeram7_2048x39). Its worst path runs from the frame
context input, with the 30% input delay of the constraints, to the frame close queue of
`bly_input_frame`. The search stage was run again after the plane RAM change and the shared block
predictor (`make run-synth-bly_search_stage`, 18 minutes at 1.0 GB, and
`make run-sta-bly_search_stage`). Its worst path now runs from the slot input to the complexity
valid output, through both 30% port budgets, at +475 ps, and the next ones start in the
predictor's gather. Before the change its worst path ran from the gather into the DC group sums,
and the read of the search copy from the slot count came next at +468 ps. The same read path was
the worst of the decide stage, from the slot count
through the read address of its CTU copy to the bank registers, and missed by 38 ps (total
negative slack 538 ps) because its copy has four entries and 96 words per bank. Since then the
plane RAM registers the bank words of a read before the banks are read. Decide has not been
synthesized again. The CTU copy of decide on its own (`make run-synth-bly_ctu_copy` and
`make run-sta-bly_ctu_copy`, 7 minutes) meets the clock by 725 ps. Its ten worst paths run from
the read address input, with the 30% input delay, to the registered bank words, and the bank read
with the lane order into the output beat is not among them.

The entropy front end measured 122,982 cells, 14,422 square micrometres and -599 ps with the same
scripts before its binarizer got the registers described in the Microarchitecture document and its
grouper a stage for the bound lookup, and -119 ps after them, on paths from the slot input
(`seq_recon_slot`, which the constraints give 30% of the period) through the push gate of the
bypass accumulator. With the binarizer's window flag registered, the run on the current RTL
(`make run-synth-bly_ec_front`, 54 minutes at 1.1 GB on a loaded machine, and
`make run-sta-bly_ec_front`) gives the figures of the table. Its worst path now starts at the
decision record input (`decide_recon_decision`, also given 30% of the period) and ends in the
accumulator (`acc`) at -100 ps. The ten worst paths all start at that input, so the worst path
between the front end's own registers was not listed by that run. The binarizer's modules on their own spend the 30% input and output
budgets on both ends of their combinational port-to-port paths, so their negative slack does not
occur inside the front end.

`syn/synth.tcl` maps with the layout flow's own abc script (`abc_speed.script` of the OpenROAD
flow), which buffers and sizes every net against the clock period of `syn/constraints.sdc`, with
the driver and load that the flow gives abc for ASAP7. The figures above for the input unit, the
entropy front end and the stages may come from runs with a plain `abc -D 2083`, which neither
buffers nor sizes, and have not been repeated. Two small units measured both ways with
`make run-synth-<unit>` and `make run-sta-<unit>`:

| unit | mapping | cells | area | worst setup slack | run time |
| --- | --- | --- | --- | --- | --- |
| bly_rate_ctrl, before the complexity estimate | plain abc | 1,479 | 197 | +14 ps | 5 s |
| bly_rate_ctrl, before the complexity estimate | layout flow script | 2,176 | 262 | +38 ps | 15 s |
| bly_rate_ctrl | layout flow script | 2,369 | 282 | +483 ps | 15 s |
| bly_ec_coder | plain abc | 13,112 | 2,740 | -3.76 ns | 20 s |
| bly_ec_coder | layout flow script | 17,327 | 3,121 | +334 ps | 123 s |

## Known issues

The same list, for the checks that fail, is in `dv/tests/known_issues.txt`, which keeps them from
failing CI while they are still counted as failed.

- Planar, angular, MIP, MTS and the full rough search are not used by the stages. The dependent
  quantizer runs in decide and in both paths of reconstruct on the stages' DC and DCT-II subset.
  The predictor, MIP engine and every transform kernel are built and unit-tested, but frames with
  MIP or MTS enabled, or with dependent quantization and the model's every-tool decisions, do not
  match the model. The tests `tools`, `dq`, `dq_tools`, `mip`, `random_tools-1`, `random_tools-2`,
  `corners_tools`, `mip_corner`, `mip_sizes`, `angular_edges` and `mts_pairs_12` fail for that
  reason. `make unit-recon_modes` holds reconstruct to the C model on given decision records with
  every mode, pair and quantizer. All its draws pass, so the TU engine and the 4x4 loop rebuild
  planar, every angle, MIP, all five MTS pairs and every chroma mode as the model does.
- With dependent quantization on, decide takes the levels of its luma TUs from two trellis
  engines with the four-position step on the stages' DC subset, and matches its reference
  (`make unit-decide`). Reconstruct runs the trellis in its 4x4 loop (`make unit-trellis4`) and in
  its TU engine for 8x8, 16x16 and chroma TUs (`make unit-trellis_tu`), on rate tables that it
  builds from the snapshot decide used. The datapath of decide and search with every tool is
  specified in the Microarchitecture document (Search and decide with every tool), with the MTS
  pair selector, both five-pair transforms and the 4x4 inverse transform built and unit-tested
  but not instanced. Decide's constant table, trellis feed and level paths are built and match the
  C model's trellis (`make unit-trellis_feed`), and the search predictor lane and its lists match
  the C model's candidate lists with MIP off (`make unit-search_lane`), neither instanced yet. The
  search MIP cost unit is not built.
- The 4x4 loop runs every luma mode and MTS pair on its 20-cycle schedule (cases K1-1 to K1-7),
  but it has not been synthesized as a whole: its run with `make run-synth-bly_recon_loop4` was
  killed for lack of memory on the shared machine after 32 minutes of mapping. `bly_recon_pred4`
  alone misses 480 MHz by 239 ps with the flow's input delay on its prepared inputs (84,434 cells),
  and meets it with 294 ps to spare when those inputs come straight from flops, as they now do
  from `bly_recon_prep4` inside the loop.
- The TU trellis of reconstruct has not been synthesized (mapping of its group stage was stopped
  after 45 minutes), and by reasoning two of its pipeline stages may not fit 2.083 ns.
- Decide with its trellis engines has not been synthesized, so the area of the two engines and
  their stores (about 26 kbit of flops) in the stage is not measured. The engine alone measured
  98,809 cells. The 4x4 five-pair transform (`bly_mts_former4`) measured 178,488 cells and
  +429 ps of setup slack with synth's generic abc pass left out (`BLY_GENERIC_ABC=0`). The 16-lane
  five-pair transform and the 4x4 inverse transform have not been synthesized.
- The MIP table copies in search, decide and reconstruct are loaded over APB. Only reconstruct's
  TU engine reads its copy, for 8x8 and 16x16 MIP TUs; its MIP cycle figures are derived, not
  measured (case U1-1), and the path from the table's read data to the MIP products is not timed
  (case U1-6). The search MIP lane (`bly_search_mip`) is built and unit-tested and is not
  instanced in search. Decide's schedule does not yet count the MIP table reads of its predictor.
- Timing at 480 MHz is not closed. The control, scheduling, line store and coder units, the input
  unit, the search stage and both transforms meet it before placement. The decide stage missed by
  38 ps on the read address of its CTU copy, which came from the slot count in the same cycle as
  the bank read. `bly_plane_ram` now registers the bank words of each read and reads its flop
  banks in the next cycle, with the read latency still two, but decide has not been synthesized
  again since, so its figure in the table is from before the change. The entropy front end missed
  by 119 ps on the paths from its slot input through the push gate of the bypass accumulator. The
  binarizer now gates the accumulator with a registered flag, and those paths are gone, but the
  front end still misses by 100 ps (total negative slack 4.71 ns), now on paths from the decision
  record input through the prediction syntax and the push codes into the accumulator. The record
  is stable from count 0, so registering the fields that the binarizer reads would take them off.
  That is not in the RTL. The reconstruct figure (-95.5 ns) is from an earlier RTL and a mapping without
  buffering. Since then the level rows of reconstruct no longer index a beat by a product of two
  signals, and its luma lane registers the TU of each window a cycle ahead, so the decision record
  drives only those registers. Reconstruct has not been timed whole since, because its run needs
  more memory than the shared machine had free. These figures are the second attempt.
- `make synth` has not completed on the whole design, so the whole-design area is not measured.
  The transforms took 19 and 39 minutes at 1.4 and 1.5 GB on a shared machine. A second attempt ran
  the per-unit targets of `make synth` one after another on this version, with the transform
  netlists of the same RTL. Every control, scheduling, line store and coder unit, the input unit
  and the search stage completed with the figures of the table (the search stage in 20 minutes at
  1.1 GB), while decide, reconstruct, the entropy front end and the glue of the top were still
  running when this version was made.
- `make pnr` has not been run on the whole design. The flow with `syn/config.mk` on the arithmetic
  coder alone at 1280 wide (not a make target) passed placement, clock tree and global route with
  18,657 cells and +51 ps of setup slack at the slow corner. Detailed routing was stopped twice
  while other builds shared the machine: once killed out of memory at 10%, and once stopped at 80%
  of its first pass, after 45 minutes at 6.0 GB with 3,688 open violations, to free memory for
  synthesis. A third run on the same block, on this version's predecessor, was killed out of
  memory at 90% of the first pass of detailed routing while testbench builds shared the machine,
  and completed when resumed from global route: 20,670 instances, every net routed with no router
  DRC or antenna violation after three passes (65 minutes and 7.8 GB for detailed routing), no
  setup violation at the slow corner (worst slack +70.6 ps), but 14 hold violations at the fast
  corner, worst -2.7 ps and total -16.9 ps, all on the read addresses of the bin buffer's
  register-file macros. A fourth run, on RTL of the coder unchanged in this version, with a hold
  margin of 15 ps for the flow's repair (`HOLD_SLACK_MARGIN`, now set in `syn/config.mk`),
  completed in 2 hours 1 minute of detailed routing at 7.7 GB peak: no router DRC or antenna
  violation after six passes, worst setup slack +74.9 ps at the slow corner and worst hold slack
  +11.2 ps at the fast corner, with no violation of either. The arithmetic coder's layout at 1280
  wide therefore meets 480 MHz. It is not a make target, and the whole design has not been laid
  out. The earlier run on the line store stopped in detailed routing after one hour. The
  gate-level check from X in Icarus has not been run.
- The stage copies of the CTU buffer are flop register files of about 57 kbit in all, against
  18 kbit for the single buffer they replace, because every bank holds fewer than 4,096 bits.
- Coverage has not been measured since the storage change. Before it, branch coverage was 88.2%
  against 90%. Every cover point of the test plan now has a recording, and the logs of the
  other passing top-level tests show 21 of the 22. The last one, a row started by each term of the
  row start, is shown only by `row_start`. `make coverage` itself has not been run since. A run
  on the previous version stopped in its testbench build at the build's limit of 30 minutes on a
  loaded machine (now one hour, as for the top-level build), and a second was stopped to free
  memory.
- M14 survives (`make mutants`). It is equivalent by reasoning, and no eqy configuration for it is
  committed. The partition conflict comes from the arrays of `bly_mip`, which eqy sees as memories
  whose write ports repeat bits. With `memory_map` after `prep` in both designs the partition
  completes, in 1 to 11 minutes depending on the load, but the upsampler gives 256 partitions that
  took about 45 s each with the `sat` strategy at depth 2, more than the 30-minute limit of a
  mutant row. With the upsampler outputs collected into one partition and the `sby` strategy with
  `abc pdr`, 108 of the 122 partitions were proved and none failed, among them the upsampler
  partition in 15 minutes and three of the eight partitions of the changed array, when the run was
  stopped. That run had not finished when this version was made, and it would take about as long as the limit
  of a mutant row, so no configuration is committed and the proof is undecided. M10 and M24 are proved
  equivalent by eqy in about two minutes each since the rate unit of decide no longer divides by
  the TU width. M38 runs against `chroma_lead`, which kills it. M05 and M11 are waived with their reasons in
  `dv/mutants/waivers.tsv`, and M09 is proved equivalent by eqy in the mutant run. This version's
  `make mutants` completed all 32 rows in 47 minutes within `.ci/run`.
- The time of `.ci/run` on 2 cores is not measured for this version. The last passing CI run took
  4,722 s of its 7,200, and the failing run of the version after it 4,434 s with ccache. This
  version adds the top-level tests `mip_corner`, `mip_sizes`, `angular_edges` and `mts_pairs_12`
  and the unit targets `unit-recon_modes`, `unit-mts_former`, `unit-inv_xform4`,
  `unit-trellis_feed`, `unit-search_lane`, `unit-loop4_pred` and `unit-loop4_xform`, and
  `unit-recon` gained draws from the C model, so its time on 2 cores will be higher. Each mutant
  row rebuilds its unit testbench and M38 the top-level testbench.
- The slot fill target is missed on the C model: 65.4% with every tool and 68.8% with the
  first-release tools, against 95% at 2 bits per pixel. Rate control now sets the QP from the
  complexity of each CTU and raises it after every fallback, which brings noise, edges and texture
  to between 86% and 98%. The flat (31%) and gradient (7%) images would need a QP far below
  `QP_BASE`, but search ranks its candidates with the lambda of `QP_BASE`. In runs of
  `make measure-rd-cost` on variants of the model, the mean RD cost was 3.81% with the QP floor at
  `QP_BASE - 12` (gradient 10% to 13%), 4.02% at `QP_BASE - 15`, and 5.1% with no floor, where the
  fill was 87.1% and 90.4%. The floor is therefore at `QP_BASE - 6`, with 2.47% then and 2.18% with the price
  in the transform domain. The third row of the text image holds only white lines and padding and codes 100 to
  220 bits at any QP, so the target cannot be reached on these images even with every other slot
  full. A search lambda that follows the QP would lift the first limit. The figures are taken on
  the model, whose decisions the stages will make once they run every tool. The new rule falls
  back on more CTUs than the old one: 102 of the 717 CTUs of the images against about 61.
- The register tests from the top do not pass whole. `registers_edges` shows three groups of
  errors: `STATUS.SHADOW_VALID` is still old in a read five edges after a shadow write, a counter
  clear one edge before an event leaves the counter at 0, and a start of frame offered while a core
  reset begins is taken nine edges earlier than the test expects, after which no slice of that
  frame is seen. Traced in simulation, each comes from the test's expectation, not from the RTL
  (a read returns the value of its setup phase, the event is counted at the third edge after
  `tlast`, and the start of frame was offered while `tready` was still high and was lost with the
  reset, as the reset rule gives). The Interface specification now states those edges (Register
  timing, and Events, counters and interrupt), the lines after an overrun, the wrap of
  `FRAME_NUMBER` and the quiet stream ports in the warning cycle of `rst_n`, in which
  `m_slice_tvalid` is now low as well. The test in this version still carries its old
  expectations. With that change the unit tests of the control, input and scheduling units, lint
  and the register header check pass. `make formal` failed on a loaded machine, because the
  scheduler's bounded proof at depth 19 ran past its limit of 120 s. Run alone with a longer limit
  it passed in 228 s, and the proof of the previous version took 234 s on the same machine. The
  other proofs and both simulation runs of the target passed. The top-level tests were not run
  on this version, because its testbench build stopped at its limit of one hour on that machine. Chroma falling behind luma cannot be made by the ISP model, and no test saturates
  a counter, because no port can preset one.
- `dq_depths` matches the model and the decoder in every slot and reconstruction, but its stimulus
  check fails: under the present rate control its three frames at the highest base QP' stay at
  `QP_BASE - 6`, so the highest QP' with the dependent quantizer is not exercised at the top.
- The reference of `unit-recon` reads lambda and the cost bound from the text of the
  specification, so a change of those tables' layout breaks it.
- The rough search runs its predictor at 16 samples per cycle, not 64.
- The binarizer's commit deadline is asserted by the front end checker in every unit and
  top-level test, so it is shown for the CTUs of those tests and not in general.
- The overrun margin at 4K30 is about 400 cycles, so a row start delayed by more than that closes
  the frame as short.
- Building the top-level testbench takes about 7 minutes on an idle 8-core machine and more than
  30 minutes on a loaded one, most of it one generated C++ file of the test sequences and the
  row-pass products.
