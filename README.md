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
even-odd form and one product set for DST-VII and DCT-VIII. The predictor (planar, 33 angles, MIP),
the DST-VII and DCT-VIII kernels and the dependent dequantizer are built and unit-tested, but the
stages do not use them yet. The C encoder model and the C decoder cover the whole format, every
tool included.

## Building and testing

The test command is:

```
make -k lint elab test
```

`.ci/run` installs what the checks need, calls it and then runs `make mutants` for the units
whose own tests pass. It took 31.5 minutes on 8 cores. Other targets are `make formal`,
`make coverage`, `make synth` and `make pnr`, which stay outside CI until every tool runs at the
top level. Each check leaves a log and a result under `build/results/` and the run closes with a
line `N passed, N failed`.

`make elab` reads the whole design with no black box, kept hierarchical until `check`, and every
top-level unit on its own. `make synth` synthesizes each unit instanced in the top on its own at
MAX_WIDTH 3840, with the transforms first and kept as black boxes in the stages, then the glue of
the top, and times each unit netlist with OpenSTA at the slow corner before placement, on data
pins only. `build/synth/summary.txt` lists cells, area, peak memory and worst setup slack.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per CTU in each stage | exactly 448 | 448 in all five stages, every CTU of every test | `make test` (every top-level test) |
| slot start error against row start plus OFFSET | 0 cycles | 0 cycles over every slice of every test | `make test` (every top-level test) |
| last input pixel to last slice beat at 3840x2160, 30 frames per second | at most 32 line times | 16.71 line times (112,275 cycles), worst of three rows of 12-bit noise | `make run-top-latency_4k` |
| 4x4 reconstruction loop | at most 20 cycles per block | 18 cycles | `make unit-recon` |
| whole-design elaboration with no black box | no latch, loop, undriven or multiply driven net | passes in 443 s on 8 cores, peak memory not measured | `make elab` (`elab-top`) |
| formal proofs | all proved | 7 proofs pass, 6 unbounded and 1 bounded at depth 19, and 2 simulation runs of the same properties | `make formal` |
| line and branch coverage of `rtl/` | 90% | not run since the storage change. Before it: lines 90.7%, branches 88.2%. Cover points: 21 of 22 in the logs of the other passing tests, the last in `row_start` | `make coverage` |
| mutants killed | 30, at most two waived | 32 rows: 25 killed, 1 proved equivalent by eqy (M09), 2 waived (M05, M11), 3 survive (M10, M14, M24). M38 is killed by `chroma_lead` in a run by hand, not yet by `make mutants` | `make mutants` |
| worst setup slack at 480 MHz, slow corner, before placement | 0 ps or more in every unit | see the table below. The stages and transforms miss by nanoseconds on unbuffered nets of thousands of loads | `make synth` (per-unit runs) |
| slot fill at 2 bits per pixel over the synthetic images, C model, every tool | at least 95%, no slice over budget | 48.7% mean over 57 slots (missed), largest slice 99.5% of its budget, none over | `make measure-slot-fill` |
| mean RD cost against the exhaustive search, C model, every tool | within 4% | 2.20% above, mean of 18 pictures at 8, 10 and 12 bits | `make measure-rd-cost` |

Per-unit synthesis at MAX_WIDTH 3840 with `syn/synth.tcl` and `syn/sta.tcl` as `make synth` calls
them. Area is in square micrometres with macros. The runs of the stages, the input unit and the
transforms were made unit by unit with the same scripts while `make synth` as a whole had not
completed, and the decide and reconstruct figures have the transforms and the predictor as black
boxes.

| unit | cells | area | worst setup slack |
| --- | --- | --- | --- |
| bly_reset_sync | 6 | 1.4 | +1,269 ps |
| bly_reg_file | 7,373 | 1,056 | +427 ps |
| bly_frame_ctx | 1,544 | 227 | +572 ps |
| bly_seq | 3,544 | 489 | +709 ps |
| bly_rate_ctrl | 2,176 | 262 | +38 ps |
| bly_slot_sched | 3,544 | 465 | +579 ps |
| bly_slice_buffer | 996 | 26,946 | +1,084 ps |
| bly_line_store | 19,091 | 8,411 | +1,142 ps |
| bly_ec_ctx_store | 56,372 | 7,799 | +47 ps |
| bly_ec_coder | 17,327 | 3,121 | +334 ps |
| bly_ec_front | 92,265 | 11,877 | -9.38 ns |
| bly_input | 17,084 | 2,516 | -2.43 ns |
| bly_search_stage | 176,514 | 25,438 | -14.5 ns |
| bly_decide_stage, without transforms and predictor | 171,215 | 24,842 | -66.9 ns |
| bly_recon_stage, without transforms | 479,204 | 66,417 | -95.5 ns |
| bly_fwd_xform | 387,019 | 53,763 | -187.9 ns |
| bly_inv_xform | 398,159 | 55,113 | -185.9 ns |
| whole design | not run | | |

The input unit was about 157,600 cells before its CTU buffer moved into the stages.

## Known issues

The same list, for the checks that fail, is in `dv/tests/known_issues.txt`, which keeps them from
failing CI while they are still counted as failed.

- Planar, angular, MIP, MTS, the dependent quantizer and the full rough search are not used by the
  stages. The predictor, MIP engine, every transform kernel and the dependent dequantizer are built
  and unit-tested, but frames with MIP, MTS or dependent quantization enabled do not match the
  model's decisions with every tool. The tests `tools`, `dq`, `dq_tools`, `mip`,
  `random_tools-1`, `random_tools-2` and `corners_tools` fail for that reason.
- The trellis engine is not built. With it, the 4x4 reconstruction loop needs 22 cycles against
  its 20-cycle window.
- The MIP table copies are not instanced in the stages, so MIP window writes reach no RAM.
- Timing at 480 MHz is not closed. The control, scheduling, line store and coder units meet it
  before placement. The input unit, the entropy front end, the three stages and the transforms
  miss by 2 to 190 ns, and every worst path read so far starts at a valid, count or read-address
  flop whose net drives thousands of loads, which the synthesis flow does not buffer. In the
  search stage the read address of the copy and of the prediction store comes through a gate with
  7.4 ns on such a net, in reconstruct a net of 9,225 loads starts at the decision record, and in
  the transforms the valid, readout and shift-amount flops drive up to 10,723 loads. The fix is to
  register each read request one cycle earlier and duplicate the wide enables, which has not been
  made. These figures are the second attempt for the control units and the first for the stages.
- `make synth` has not completed on the whole design. Each transform maps to about 390,000 cells
  with 439 constant products and 256 narrow 16 x 8 multipliers, and its run takes more than 40
  minutes, so the whole-design area is not measured.
- `make pnr` has not been run on the whole design. The flow with `syn/config.mk` on the arithmetic
  coder alone at 1280 wide (not a make target) passed placement, clock tree and global route with
  18,657 cells and +51 ps of setup slack, and detailed routing was killed out of memory at 10%
  while other builds shared the machine. The earlier run on the line store stopped in detailed
  routing after one hour. The gate-level check from X in Icarus has not been run.
- The stage copies of the CTU buffer are flop register files of about 57 kbit in all, against
  18 kbit for the single buffer they replace, because every bank holds fewer than 4,096 bits.
- Coverage has not been measured since the storage change. Before it, branch coverage was 88.2%
  against 90%. Every cover point of the test plan now has a recording, and the logs of the
  other passing top-level tests show 21 of the 22. The last one, a row started by each term of the
  row start, is shown only by `row_start`. `make coverage` itself has not been run since.
- Three mutants survive (`make mutants`). M10, M14 and M24 are equivalent by reasoning, but eqy
  has not completed on them: on `bly_decide_rate` it needs 6.4 GB per run and was stopped, and the
  configuration for M14 hits a partition conflict, so neither is committed. M38 now runs against
  `chroma_lead`, which ends a chroma line while its marker waits in the lead window. Applied to a
  copy as `dv/mutants/run.sh` applies it, it reads 3 `NO_SOF_LINE` where 4 are expected, so the
  test fails. `make mutants` has not been rerun, and it builds the whole testbench for that row.
  M05 and M11 are waived with their reasons in
  `dv/mutants/waivers.tsv`, and M09 is proved equivalent by eqy in the mutant run.
- The slot fill target is missed on the C model: 48.7% against 95% at 2 bits per pixel. Smooth
  pictures (gradient 8%, flat 27%) stay far below their budget even at the lowest QP that the
  buffer term reaches, and 12-bit noise fills 11% because every CTU falls back. A fallback CTU is
  committed at its small bound, so the spend never runs ahead of the target and the buffer term
  never raises the QP out of the fallback. Both figures are taken on the model, whose decisions
  the stages will make once they run every tool, not on the RTL.
- The rough search runs its predictor at 16 samples per cycle, not 64.
- The commit deadline of the binarizer is shown only for the CTUs of the unit tests.
- The overrun margin at 4K30 is about 400 cycles, so a row start delayed by more than that closes
  the frame as short.
- Building the top-level testbench takes about 7 minutes on an idle 8-core machine and more than
  30 minutes on a loaded one, most of it one generated C++ file of the test sequences and the
  row-pass products.
