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

The transforms multiply only by kernel constants at the operands' own widths, with DCT-II in
even-odd form and one product set for DST-VII and DCT-VIII. Each of search, decide and reconstruct
holds a copy of the MIP table, which every APB table write reaches with one wait state. The
predictor (planar, 33 angles, MIP), the search MIP lane, the DST-VII and DCT-VIII kernels, the
dependent dequantizer and the trellis engines are built and unit-tested, but the stages do not use
them yet. Reconstruct has two trellises of its own, one inside the 20-cycle schedule of the 4x4
loop and one in the TU engine for 8x8 and 16x16 TUs, on rate tables that it builds from decide's
context snapshot. The C encoder model and the C decoder cover the whole format, every
tool included.

## Building and testing

The test command is:

```
make -k lint elab test
```

`.ci/run` installs what the checks need, calls it and then runs `make mutants` for the units
whose own tests pass. In the last run before this version, `make -k lint elab test` took 25 minutes
on 8 cores shared with a synthesis run, and `make mutants` had finished 11 of its 32 rows after
20 minutes, so the whole run was not timed. It has not been timed on 2 cores. Other targets are `make formal`,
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
| 4x4 reconstruction loop | at most 20 cycles per block | 20 cycles with the trellis in the schedule, 1,873 blocks over both quantizers; the trellis alone equals the model on 20,000 TUs | `make unit-recon`, `make unit-trellis4` |
| whole-design elaboration with no black box | no latch, loop, undriven or multiply driven net | passes in 308 s on 8 shared cores, peak memory not measured | `make elab` (`elab-top`) |
| formal proofs | all proved | 7 proofs pass, 6 unbounded and 1 bounded at depth 19, and 2 simulation runs of the same properties | `make formal` |
| line and branch coverage of `rtl/` | 90% | not run since the storage change. Before it: lines 90.7%, branches 88.2%. Cover points: 21 of 22 in the logs of the other passing tests, the last in `row_start` | `make coverage` |
| mutants killed | 30, at most two waived | 32 rows. In the last complete run, 25 killed, M09 proved equivalent by eqy, M05 and M11 waived. Since then M10 and M24 were proved equivalent by eqy with the committed configurations and M38 was killed by `chroma_lead`, each in a run by hand, and M14 still survives. The run before this version had finished 11 rows at the landing | `make mutants` |
| worst setup slack at 480 MHz, slow corner, before placement | 0 ps or more in every unit | see the table below. The transforms, the search stage and the input unit meet it. The decide stage misses by 38 ps, the entropy front end by 119 ps, and reconstruct by 95.5 ns in a run on an earlier RTL | `make synth` (per-unit runs) |
| slot fill at 2 bits per pixel over the synthetic images, C model, every tool | at least 95%, no slice over budget | 48.7% mean over 57 slots (missed), largest slice 99.5% of its budget, none over | `make measure-slot-fill` |
| mean RD cost against the exhaustive search, C model, every tool | within 4% | 2.20% above, mean of 18 pictures at 8, 10 and 12 bits | `make measure-rd-cost` |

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
| bly_rate_ctrl | 2,176 | 262 | +38 ps |
| bly_slot_sched | 3,544 | 465 | +579 ps |
| bly_slice_buffer | 996 | 26,946 | +1,084 ps |
| bly_line_store | 19,091 | 8,411 | +1,142 ps |
| bly_ec_ctx_store | 56,372 | 7,799 | +47 ps |
| bly_ec_coder | 17,327 | 3,121 | +334 ps |
| bly_ec_front | 139,718 | 16,308 | -119 ps |
| bly_ec_group_bins, with bly_ec_group_prep, on its own | 63,334 | 6,661 | -726 ps, port to port |
| bly_ec_cu_syntax, on its own | 2,442 | 283 | -667 ps, port to port |
| bly_ec_bin_output, on its own | 3,259 | 377 | +272 ps |
| bly_ec_tu_head, on its own | 1,415 | 149 | +53 ps |
| bly_input | 20,021 | 103,356 | +26 ps |
| bly_search_stage | 206,862 | 27,946 | +439 ps |
| bly_decide_stage, without transforms and predictor | 258,061 | 37,273 | -38 ps |
| bly_recon_stage, without transforms | 479,204 | 66,417 | -95.5 ns |
| bly_xform_tree (each of 32) | 3,522 | 494 | +249 ps |
| bly_xform_column (each of 32) | 22,075 | 2,815 | +149 ps |
| bly_fwd_xform | 522,759 | 67,307 | +523 ps |
| bly_inv_xform | 538,098 | 68,963 | +432 ps |
| whole design | not run | | |

The input unit was about 157,600 cells before its CTU buffer moved into the stages. Its area is
nearly all the 30 row buffer macros (fakeram7_2048x39). Its worst path runs from the frame
context input, with the 30% input delay of the constraints, to the frame close queue of
`bly_input_frame`. The worst path of the search stage runs inside the predictor, from the
registered reference of the gather to the DC group sums (`group_sum_s3`). The read of the search
copy from the slot count comes next, at +468 ps including the input delay, and ends at the bank
registers of the copy. The same path is the worst of the decide stage, from the slot count
through the read address of its CTU copy to the bank registers, and misses by 38 ps (total
negative slack 538 ps) because its copy has four entries and 96 words per bank.

The entropy front end measured 122,982 cells, 14,422 square micrometres and -599 ps with the same
scripts before its binarizer got the registers described in the Microarchitecture document and its
grouper a stage for the bound lookup. Its remaining failing paths run from the slot input
(`seq_recon_slot`, which the constraints give 30% of the period) through the push gate of the
bypass accumulator into the accumulator, at -119 ps on 121 endpoints. The worst path between its
own registers has +135 ps, from the first scan position of the group through the preparation into
the prepared group register. The binarizer's modules on their own spend the 30% input and output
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
| bly_rate_ctrl | plain abc | 1,479 | 197 | +14 ps | 5 s |
| bly_rate_ctrl | layout flow script | 2,176 | 262 | +38 ps | 15 s |
| bly_ec_coder | plain abc | 13,112 | 2,740 | -3.76 ns | 20 s |
| bly_ec_coder | layout flow script | 17,327 | 3,121 | +334 ps | 123 s |

## Known issues

The same list, for the checks that fail, is in `dv/tests/known_issues.txt`, which keeps them from
failing CI while they are still counted as failed.

- Planar, angular, MIP, MTS, the dependent quantizer and the full rough search are not used by the
  stages. The predictor, MIP engine, every transform kernel and the dependent dequantizer are built
  and unit-tested, but frames with MIP, MTS or dependent quantization enabled do not match the
  model's decisions with every tool. The tests `tools`, `dq`, `dq_tools`, `mip`,
  `random_tools-1`, `random_tools-2` and `corners_tools` fail for that reason.
- The trellis engines are built and match the C model's trellis (`make unit-trellis`), but
  decide does not use them. Decide's worst case needs a 64-lane datapath that is not yet specified, and a
  trellis TU takes longer than the 20-cycle window of the 4x4 reconstruction loop (design review,
  cases T2 and T4). The 4x4 loop of reconstruct has its own 16-position trellis, which equals the
  model's trellis on its own (`make unit-trellis4`). The TU engine of reconstruct quantizes its 8x8
  and 16x16 TUs with a trellis of its own (`make unit-trellis_tu`). The 4x4 loop has no 20-cycle
  schedule yet for planar, angular, MIP, DST-VII or DCT-VIII.
- The MIP table copies in search, decide and reconstruct are loaded over APB, but no stage reads
  its copy yet. The search MIP lane (`bly_search_mip`) is built and unit-tested and is not
  instanced in search. Decide's schedule does not yet count the MIP table reads of its predictor.
- Timing at 480 MHz is not closed. The control, scheduling, line store and coder units, the input
  unit, the search stage and both transforms meet it before placement. The decide stage misses by
  38 ps on the read address of its CTU copy, which comes from the slot count in the same cycle as
  the bank read. Registering the bank word of each read inside `bly_plane_ram`, with the lanes put
  in order after the bank outputs, would take that path off and keep the read latency at two. It
  is not in the RTL because it has been neither synthesized nor run at the top level. The entropy
  front end misses by 119 ps on the paths from its slot input through the push gate of the bypass
  accumulator. The reconstruct figure (-95.5 ns) is from an earlier RTL and a mapping without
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
  synthesis. The earlier run on the line store stopped in detailed
  routing after one hour. The gate-level check from X in Icarus has not been run.
- The stage copies of the CTU buffer are flop register files of about 57 kbit in all, against
  18 kbit for the single buffer they replace, because every bank holds fewer than 4,096 bits.
- Coverage has not been measured since the storage change. Before it, branch coverage was 88.2%
  against 90%. Every cover point of the test plan now has a recording, and the logs of the
  other passing top-level tests show 21 of the 22. The last one, a row started by each term of the
  row start, is shown only by `row_start`. `make coverage` itself has not been run since.
- M14 survives (`make mutants`). It is equivalent by reasoning, but its eqy configuration stops
  with a partition conflict, so none is committed. M10 and M24 are proved equivalent by eqy in
  about two minutes each since the rate unit of decide no longer divides by the TU width. M38 runs
  against `chroma_lead`, which kills it. M05 and M11 are waived with their reasons in
  `dv/mutants/waivers.tsv`, and M09 is proved equivalent by eqy in the mutant run. A whole
  `make mutants` has not completed since these changes.
- The time of `.ci/run` on a 2-core machine is not measured. Each mutant row rebuilds its unit
  testbench (up to 6 minutes for decide on a shared machine) and M38 the top-level testbench, so
  `make mutants` run one row at a time may come close to the 120-minute limit.
- The slot fill target is missed on the C model: 48.7% against 95% at 2 bits per pixel. Smooth
  pictures (gradient 8%, flat 27%) stay far below their budget even at the lowest QP that the
  buffer term reaches, and 12-bit noise fills 11% because every CTU falls back. A fallback CTU is
  committed at its small bound, so the spend never runs ahead of the target and the buffer term
  never raises the QP out of the fallback. Both figures are taken on the model, whose decisions
  the stages will make once they run every tool, not on the RTL.
- The rough search runs its predictor at 16 samples per cycle, not 64.
- The binarizer's commit deadline is asserted by the front end checker in every unit and
  top-level test, so it is shown for the CTUs of those tests and not in general.
- The overrun margin at 4K30 is about 400 cycles, so a row start delayed by more than that closes
  the frame as short.
- Building the top-level testbench takes about 7 minutes on an idle 8-core machine and more than
  30 minutes on a loaded one, most of it one generated C++ file of the test sequences and the
  row-pass products.
