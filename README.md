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
  replication,
- DC prediction, DCT-II at 4, 8 and 16 points and scalar quantization in search, decide and
  reconstruct, with the partition choice of 16x16, 8x8 and 4x4 CUs,
- the closed-loop reconstruction with its dedicated 4x4 loop, the fallback beside it and the commit,
- the binarizer, context store, arithmetic coder and byte packer,
- rate control, the slot scheduler with cut and dropped slices, the registers with the shadow and
  pending banks, counters and interrupt.

The predictor (planar, 33 angles, MIP), the DST-VII and DCT-VIII kernels and the dependent
dequantizer are built and unit-tested, but the stages do not use them yet. The C encoder model and
the C decoder cover the whole format, every tool included.

## Building and testing

The test command is:

```
make -k lint elab test
```

`.ci/run` installs what the checks need and calls it. Other targets are `make formal`,
`make coverage`, `make mutants`, `make synth` and `make pnr`. Each check leaves a log and a result
under `build/results/` and the run closes with a line `N passed, N failed`.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| cycles per CTU in each stage | exactly 448 | 448 in all five stages, every CTU of every test | `make test` (every top-level test) |
| slot start error against row start plus OFFSET | 0 cycles | 0 cycles over every slice of every test | `make test` (every top-level test) |
| last input pixel to last slice beat at 3840x2160, 30 frames per second | at most 32 line times | 16.71 line times (112,275 cycles), worst of three rows of 12-bit noise | `make run-top-latency_4k` |
| 4x4 reconstruction loop | at most 20 cycles per block | 18 cycles | `make unit-recon` |
| formal proofs | all proved | 7 proofs pass, 6 unbounded and 1 bounded at depth 19, and 2 simulation runs of the same properties | `make formal` |
| line and branch coverage of `rtl/` | 90% | lines 90.7%, branches 88.2%, 11 of 22 cover points hit | `make coverage` |
| mutants killed | 30, at most two waived | 23 of 29 killed, 6 survive | `make mutants` |
| slot fill at 2 bits per pixel over the synthetic images | at least 95% | not measured | none yet |
| mean RD cost against exhaustive search | within 4% | not measured on the RTL | none yet |

## Known issues

The same list, for the checks that fail, is in `dv/tests/known_issues.txt`, which keeps them from
failing CI while they are still counted as failed.

- Planar, angular, MIP, MTS, the dependent quantizer and the full rough search are not used by the
  stages. The predictor, MIP engine, every transform kernel and the dependent dequantizer are built
  and unit-tested, but frames with MIP, MTS or dependent quantization enabled do not match the
  model (`make run-top-tools` fails).
- The trellis engine is not built. With it, the 4x4 reconstruction loop needs 22 cycles against
  its 20-cycle window.
- The MIP table copies are not instanced in the stages, so MIP window writes reach no RAM.
- `make synth` has not completed on the full design. Yosys was killed out of memory. The input
  unit alone synthesizes to about 162,000 cells at 3840 wide (`BLY_TOP=bly_input make synth`),
  most of it the CTU buffer held in flops, and each transform is built from 512 general
  multipliers.
- `make pnr` has not been run on the whole design. The flow with `syn/config.mk` on the line store
  alone at 1280 wide (not a make target) passed placement, clock tree and global route with +776 ps
  of setup slack, and detailed routing was stopped after one hour. That was the second layout
  attempt, so the miss stands with this figure.
  Timing at 480 MHz is closed nowhere, and the gate-level check from X in Icarus has not been run.
- `make elab` checks each unit on its own and the top with the units as black boxes, because the
  whole flattened design needs more than 13 GB in Yosys. A combinational path through two units is
  not checked by Yosys. An unfinished flattened run printed "Couldn't topologically sort cells" for
  the top, which has not been traced.
- Branch coverage is 88.2% against 90%, mostly in the predictor, search and transforms, whose
  unused modes the stages never reach, and 11 of the 22 cover points of the test plan have no
  recording in the testbench yet (`make coverage`).
- Six mutants survive (`make mutants`). M09, M10 and M24 were shown equivalent by eqy in a run
  whose configuration is not committed yet, M14 is equivalent by reasoning and its eqy run did not
  finish, and M05 and M11 change reset values that are overwritten before any read.
- Slot fill and the RD cost against exhaustive search are not measured on the RTL, and no make
  target measures them yet. A first look with the C model's front end (`-x`) showed its coarse
  angle search missing the angles that the exhaustive search picks on a gradient image, so the RD
  target is at risk once angular prediction is in.
- The rough search runs its predictor at 16 samples per cycle, not 64.
- The testbench does not overrun the row buffer. Every test paces its input at one row period or
  slower.
- The commit deadline of the binarizer is shown only for the CTUs of the unit tests.
- The overrun margin at 4K30 is about 400 cycles, so a row start delayed by more than that closes
  the frame as short.
