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
| doc/interface.rst | ports, stream protocols, slice header, timing model, resets, errors, register map and register timing |
| doc/bitstream.rst | payload syntax, contexts, arithmetic coder, bound, fallback and commit rule |
| doc/decoding.rst | prediction, MIP, transforms, quantization and reconstruction |
| doc/encoder.rst | search and decide decisions that the C model follows |
| doc/rate_control.rst | QP of every CTU |
| doc/architecture.rst | units, buffers, unit signals, stage schedules, area and timing |
| doc/verification.rst | testbench, test plan and checks |
| doc/design_review.rst | review findings, their fixes and the tests that cover them |

The register header for software is `sw/bly_venc_regs.h`.

## What works

The RTL runs end to end with the third-release tool set, the second release with MIP in search,
which the C model follows in its hardware mode (Encoder algorithm, Tools and releases):

- both input streams with line and frame checks, the ping-pong row buffer, and fetch with edge
  replication into a banked copy of the CTU buffer in each of search, decide and reconstruct,
- the regular search at 64 samples per cycle: planar, DC, the 33 angles with the coarse-then-refine
  angle search and the four chroma modes, three candidates per block,
- the MIP lane of search: every matrix of every block in both transposes from the search stage's
  own table copy, upsampled and measured by a second Hadamard unit into a MIP list that is merged
  with the regular one, so search proposes MIP candidates as the model's third-release mode does
  (`make unit-search`),
- decide's price of the first luma candidate of every block in its own mode, MIP included, at
  counts that hold for a MIP candidate at any block, with the MTS index rate when MTS is on, and the partition
  choice of 16x16, 8x8 and 4x4 CUs, and the first chroma candidate taken unpriced,
- decide's price of every TU from the squared error of its dequantized coefficients, with no
  inverse transform, and the scalar quantizer or, with dependent quantization on, two trellis
  engines,
- reconstruct's TU engine for 8x8, 16x16 and chroma TUs and its 20-cycle 4x4 loop, both with every
  luma mode (planar, DC, 33 angles, MIP) and every MTS pair and with a trellis of their own, the
  fallback beside them and the commit,
- 2-D transforms built from two constant-coefficient passes with a transpose store behind each,
  so no transform multiplies two signals,
- the binarizer, context store, arithmetic coder and byte packer,
- rate control that settles each CTU's QP before search from the buffer with the two CTUs in
  flight, so search and decide rank with the lambda of the CTU's own QP, and holds it above a
  load floor that keeps the CTU's bins within the coder's slot,
- the slot scheduler with cut and dropped slices, the registers with the shadow and pending banks,
  counters and interrupt,
- the MIP table copies of the three stages, loaded over APB.

The C encoder model and the C decoder cover the whole format with every tool.

## Building and testing

The test command is:

```
make -k lint elab test
```

`.ci/run` installs the apt and pip packages the checks need, checks that the simulators, Yosys,
slang and the solvers of the machine are on the path, calls it and then runs `make mutants` over
the whole table, and closes with a line `N passed, N failed`. Every check leaves a log and a
result under `build/results/`. On this version `.ci/run` passed in 46 minutes on an 8-core machine with an
empty HOME, and its two-core time is not known.

`make formal`, `make coverage`, `make synth` and `make pnr` stay outside CI until every tool runs
at the top level. `make synth` synthesizes every unit of the top at MAX_WIDTH 3840 and times it at
the slow corner for setup and the fast corner for hold before placement, each unit alone and the
top with every unit linked under it. `make pnr` lays out the units of the top one by one at 1280
pixels (`PNR_UNITS`), because the whole design is far past the 40,000 cells that the flow routes
on one machine.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per CTU in each stage | exactly 448 | 448 in all five stages, every CTU of every top-level test, the frames with decision mismatches run to their end, in the top-level tests of `.ci/run` on this version | `make test` |
| slot start error against row start plus OFFSET | 0 cycles | 0 cycles over every slice of every top-level test, in the same runs | `make test` |
| last input pixel to last slice beat at 3840x2160, 30 frames per second | at most 32 line times | 16.71 line times (112,275 cycles) at OFFSET_MIN, worst of three rows of 12-bit noise. 215,039 cycles, one cycle under 32 line times, at OFFSET_MAX, which the specification bounds by this target | `make run-top-latency_4k`, `make run-top-latency_offset_max` |
| 4x4 reconstruction loop | at most 20 cycles per block | 20 cycles, 1,880 blocks with every luma mode and MTS pair | `make unit-recon_modes` |
| trellis paths | equal to the model's Viterbi optimum | equal on every TU of the engine, TU and loop trellis tests | `make unit-trellis`, `make unit-trellis_tu`, `make unit-trellis4` |
| reconstruct's 8x8 and 16x16 TUs with the trellis | within their windows | 75 of 80 cycles and 171 of 312 | `make unit-recon_dq` |
| decide's last TU price | before its cost count | count 347 with dependent quantization and 163 without, with or without MIP first candidates, cost count 362 | `make unit-decide` |
| mean RD cost against the exhaustive search, C model | within 4% | 2.31% above, 18 pictures at 8, 10 and 12 bits, gradient at 8 bits 8.07% | `make measure-rd-cost` |
| slot fill at 2 bits per pixel, C model | at least 95%, no slice over budget | 82.3% with every tool and 88.4% with the first-release tools (missed), largest slice 99.4% of its budget, none over | `make measure-slot-fill` |
| slot fill at 2 bits per pixel in 4:0:0, C model | at least 95%, no slice over budget | 74.8% with every tool and 82.3% with the first-release tools (missed), largest slice 99.0% of its budget, none over | `make measure-slot-fill-400` |
| fallback CTUs in a slice of `rc_floor` | at most one, none for coder cycles or bins | none in the four slices at 256 and 640 wide, QP' 14 or 15 at CTU 3, kept CTUs up to 401 coder cycles, slices equal to the model | `make run-top-rc_floor` |
| worst setup and hold slack at 480 MHz, before placement | 0 ps or more in every unit at the slow (setup) and fast (hold) corner, with port budgets that compose and the synchronized resets timed | met in every unit timed on this version, and no unit has a path from an input port to an output port: `bly_reset_sync` (+429.2 ps, +13.3 ps), `bly_reg_file` (+247.5 ps, +7.6 ps), `bly_frame_ctx` (+391.8 ps, +7.6 ps), `bly_input` (+94.9 ps, +6.6 ps), `bly_slot_sched` (+431.0 ps, +6.6 ps), `bly_slice_buffer` (+251.2 ps, +13.7 ps). The transforms, timed between their registers with the lane trees and transpose stores linked: `bly_fwd_xform` (+269.9 ps, +29.0 ps), `bly_inv_xform` (+732.0 ps, +29.0 ps), `bly_decide_residual` (+269.9 ps, +25.5 ps). The search, decide and reconstruct stage units and the linked top were not timed on this version | `make run-synth-<unit> run-sta-<unit>`, `make synth` |
| whole-design synthesis | completes in one run | not completed after seven attempts. The seventh completed the transform leaves and parts and was stopped in the level of the stage blocks after 3 hours 15 minutes | `make synth` |
| mutants killed | 30, at most two waived | 31 rows on this version (M30 left with its line): 25 killed, M09, M10 and M24 proved equivalent by eqy and M14 by a Yosys equiv script, M05 and M11 waived, none survived or failed to evaluate, in `.ci/run` of this version | `make mutants` |
| formal proofs | all proved | all nine checks pass on this version: the proofs of the frame contexts (unbounded), register file, reset synchronizer, both sequencer proofs and the slot scheduler stream (k-induction), the slot scheduler slots bounded at depth 19, and two simulation seeds of the same properties | `make formal` |
| layout at 1280, slow and fast corners | every net routed, no router violation, no negative setup, hold, recovery or removal slack | met by eight of the nine units on this version's RTL: `bly_reset_sync`, `bly_frame_ctx`, `bly_seq`, `bly_rate_ctrl`, `bly_slot_sched`, `bly_reg_file`, `bly_slice_buffer` and `bly_ec_coder` (worst setup +56.4 ps in `bly_slice_buffer`, worst hold +8.0 ps in `bly_frame_ctx`, figures per unit in the architecture document, Units laid out). `bly_line_store` misses hold at the fast corner by 15.6 ps (missed after two attempts) | `make pnr PNR_UNITS=<unit>` |
| line and branch coverage | 90% | not run since the storage change. Before it, lines 90.7% and branches 88.2% | `make coverage` |

## Known issues

The checks that fail are listed in `dv/tests/known_issues.txt`, each line with the class of failure
it excuses, so a failure of any other class still fails CI. A listed failure is still counted as
failed.

- MTS and decide's pricing of three candidates are not in decide, so frames checked against the
  model's every-tool decisions do not match it: `tools`, `dq`, `dq_tools`, `mip`,
  `random_tools-1`, `random_tools-2`, `corners_tools`, `mip_corner`, `mip_sizes`,
  `angular_edges`, `mts_pairs_12`, `decide_worst`. Their decision mismatches are counted apart and
  the frames run to their end with the timing, budget and decoder checks fatal. Search proposes
  MIP candidates, and MIP frames with and without dependent quantization match the third-release
  model (`search_mip`, `search_mip_schedule`, `reset_mip_table`, `mip_refused`,
  `mip_preset`, `mip_sof`). Reconstruct builds every tool and matches the model in
  `make unit-recon_modes`.
- Modules built for the every-tool decide and not instanced yet: `bly_mts_former` (with its
  `bly_xform_sines` and `bly_mts_group_store`), `bly_mts_former4`, `bly_mts_select`,
  `bly_inv_xform4`, `bly_trellis_feed`, `bly_level_path`.
- `measure-slot-fill` misses 95% on the C model after three attempts, and `measure-slot-fill-400`
  misses it in 4:0:0. With every tool the images fill flat 39% to 41%, gradient 80% to 93%, edges
  90% to 93%, texture 96% to 98%, text 65% to 66% and noise 90% to 94%; with the first-release tools
  flat 65% to 67%, gradient 92% to 96%, edges 93% to 94%, texture 96% to 97%, text 71% to 79% and
  noise 93% to 94%. The load floor of rate control costs 3.6 points with every tool and 1.7 with the
  first-release tools, because the complexity overstates the bins of gradients and edges until the
  relief of CTU k - 3 lowers the line. The blank third row of the text image alone caps the mean near
  94.9%, and the 4-CTU flat image stays near 40% with every tool.
- The load floor relieves a CTU by what CTU k - 3 showed, so where the content changes within three
  CTUs from something that prediction removes to noise, up to three CTUs can still fall back for
  coder cycles (Rate control, section Fallback bound). The fit set of `dv/tools/bly_fit_floor.py`
  has 2 such CTUs of 22,986. A CTU close to the coder's 432 records can still miss the binarizer's
  deadline, which the model does not predict.
- The search, decide and reconstruct stage units and the linked top are not timed on this RTL, so
  a path between units inside them or across the top has no figure yet.
- `make synth` has not completed on the whole design after seven attempts, and none was made on
  this version. The seventh was stopped in the level of the stage blocks after 3 hours 15 minutes.
- `make pnr PNR_UNITS=bly_input` did not finish after two attempts (`pnr-bly_input`). The first
  stopped in the power grid (PDN-0179) on the channels between the unit's 18 row-buffer macros.
  The second, with halos of 6 um for that unit, passed global route with a clock slack of +14.1 ps
  and was stopped after 1 hour 51 minutes of detailed route at 50% of its first iteration, with
  3,465 violations, on a machine shared with seven testbench builds.
- `pnr-bly_line_store` misses hold at the fast corner by 15.6 ps at 212 endpoints on the write
  data of its 256x256 line RAM macros, after two attempts. The hold repair met them to its 5 ps
  margin after global routing, and the clock reaches the macros 22 ps after the launching flops
  after detailed routing. The gate-level check from X has not been run.
- The depth of waiting NO_SOF_LINE events and whether a closed frame's queued line is written into
  the freed half are open in the Interface specification, so no test expects either.
- The two simulation runs of `make formal` (sim-seed-1, sim-seed-2) do not catch an opened frame
  context entry with its MTS flag forced to zero, which the frame context proof catches. Why their
  random register writes miss it was not traced.
- `mutants`: M05 and M11 are waived in `dv/mutants/waivers.tsv`. A top-level mutant row rebuilds
  the top-level testbench through ccache, so top-level rows have their own limit of 2,700 s.
- `signoff-coverage`: coverage has not been measured since the storage change.
- The transpose stores are flop register files of 16 banks, 7,155 square micrometres each by the
  store's own synthesis, and the five transforms hold ten of them.
- The overrun margin at 4K30 is about 400 cycles, so a row start delayed by more than that closes
  the frame as short.
