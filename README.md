# Ningbo-GFB

Ningbo-GFB is a fingerprint ridge-enhancement accelerator in SystemVerilog. It
takes one 8-bit frame of up to 256 x 400 pixels per job, estimates a 16-bin
orientation field and an 8-bin ridge frequency for every 16 x 16 block,
segments the print from the background, and filters every foreground pixel
with one of 128 Gabor kernels (15 x 15) chosen by its block. It writes the
enhanced image and a 32-bit record per block over AXI4. In thin mode it also
binarizes the enhanced image and thins it to ridges one pixel wide for a
minutiae extractor.

Not every unit has a layout that meets 64 MHz on its present RTL yet. The
thinning unit has none, and the write master, the register block, the
sequencer and the Gabor filter changed after theirs. `doc/known_issues.rst`
lists these misses with the other known weaknesses, and no known issue
corrupts data or hangs the block.

```
            APB4 ──► ngb_csr ◄──► ngb_ctl (sequencer, abort, clock enables, Q-channel)
                        │              │ phase, start, abort
 AXI4 rd / AXIS ──► ngb_fill ──► ngb_fbuf (16 banks) ──► tile port ──► ngb_grad ──► ngb_orient ─┐
                        │              │                     │            └──────► ngb_segm ──┤
                        │              └──► gather port ──► ngb_freq ◄────────────────────────┤
                        ▼                                    │                               ▼
                    ngb_kbank ──► coefficient files ──► ngb_gabor ◄── tile port        ngb_bmap (block records)
                                                             │ bytes, foreground bit
                                                             ├──────────► ngb_thin (binarizer, 2-bank store, thinning passes)
                                                             ▼                 │ bit-image words
                                                         ngb_wdma ◄────────────┘
                                                             │
                                                             ▼ AXI4 write
```

## Features

- Two builds around one engine: `ngb_top_mem` fills its frame buffer and loads
  kernels through an AXI4 64-bit read master, `ngb_top_stream` takes a 16-bit
  AXI4-Stream and loads kernels through an APB window.
- APB4 register block with shadowed job registers, interrupt, error log with
  the first failing address and cause, and cycle and clock-enable counters.
- Pass 1 Sobel gradients at 4 pixels per cycle, 5 x 5 smoothing of the
  doubled-angle field and a serial CORDIC into 16 orientation bins.
- Segmentation by variance and coherence with a 3 x 3 close and open, and a
  per-block gain from a reciprocal square-root table and one Newton step.
- Frame buffer of 16 SRAM banks whose tile port registers the bank words and
  turns them into row order with a rotator of four 2:1 levels, two cycles
  from request to tile.
- Pass 2 ridge frequency from a 32-point signature sampled along the ridge
  normal through a 4-sample gather port, with neighbour fill-in.
- Pass 3 normalization with 8 multipliers, which writes each normalized pixel
  back to the frame buffer once in the bank cycles the filter strips leave
  free, a 113-tap folded MAC tree at one output pixel per cycle, kernels loaded
  through 8 dihedral transforms, and per-stage clock gating of background
  blocks.
- AXI4 read master that counts the beats of every burst and reports an RLAST
  mismatch or a stray beat as a protocol error.
- AXI4 write master with 16-beat bursts, 4 outstanding, and abort on SLVERR or
  DECERR.
- Blend mode, selected per job by `MODE.BLEND`, in which every foreground
  pixel mixes the kernels of the four blocks around it with bilinear weights,
  so the filter no longer changes abruptly at block edges. A pool of six
  coefficient files holds the kernels of neighbouring blocks, and a column
  step with K distinct kernels takes 2K cycles.
- Quad mode, selected per job by `MODE.QUAD`, which also writes the odd
  (sine-phase) Gabor response as a second signed image from `ODD_BASE`, in
  plain and in blend mode, for ridge phase. The odd kernel set is loaded with
  the command KLOAD_ODD. With `MODE.QUAD` clear the block writes the same
  bytes and records in the same cycles as without the mode.
- Thin mode, selected per job by `MODE.THIN` in any combination with blend
  and quad mode, which binarizes each enhanced pixel of a foreground block
  against `THIN_CTRL.THRESHOLD` in pass 3 and then, in pass 4, thins the
  binary image with the two-subiteration rule of Zhang and Suen at one 64-pixel
  word per cycle, up to `THIN_CTRL.MAX_ITER` iterations. It writes the binary
  image from `BIN_BASE` and the skeleton from `SKEL_BASE`, 1 bit per pixel,
  and reports the iterations and convergence in `THIN_STATUS`. With `MODE.THIN`
  clear the block writes the same bytes and records in the same cycles as
  without the mode, and with it set the image, odd image, map and pass 3
  cycles are those of the job with THIN clear.
- AMBA LPI Q-channel for power-down between captures.

The register header for software is `sw/ngb_regs.h`. The ports, registers and
the algorithm are specified in `doc/interface.rst`, and `doc/design.rst`
describes how the units work together.

## Running

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds and checks the
register header against the RTL. `make test` runs
the reference checks, the unit tests, the top-level suite and the accuracy
targets, with every unit and top-level build compiled for line, branch and
cover-group coverage. `make coverage` merges the coverage data that
`make test` left, running a suite again only if its data is missing or older
than its sources, and fails if the RTL's lines or branches fall under 90% or a
cover point of the top-level testbench was never hit. `make elab` elaborates
both builds in Yosys and checks for latches, loops and undriven or multiply
driven nets. `make formal` runs the SymbiYosys proofs side by side and
`make mutants` the mutant table. `make synth` synthesizes for IHP SG13G2 and
checks setup timing, and `make help` lists the other targets.
`dv/README.rst` describes each target and what the coverage figures count.

CI runs `.ci/run`. It installs the Debian and Python packages that it uses
(ccache and SciPy among them), then runs the six targets in four lanes side by
side on all cores of the machine: test then coverage, formal, mutants, and
lint then elab. It ends with a line `N passed, N failed` over the targets and
fails if any target failed. The coverage build serves both `make test` and
`make coverage`, so no suite runs twice.

The last whole `.ci/run` was on a fresh clone of `62a4388`, with an empty
HOME and an empty compiler cache, on an 8-core machine, with nothing else
running. It took 2,479 s, over the half-hour aim, and all six targets passed.
The miss is listed in `doc/known_issues.rst`. A run with 2 cores
(`taskset -c 0,1`) was not measured. After that commit only documents changed.

| Target | Time in that run | Result |
|---|---|---|
| `make lint` | 23 s | pass |
| `make elab` | 34 s | pass |
| `make test` | 2,435 s | pass, 323 passed: 4 reference checks, 21 unit tests, 297 top-level runs and the accuracy targets, and 5 more top-level runs failing as listed known issues |
| `make coverage` | 40 s | pass, 99.9% of lines and branches |
| `make formal` | 1,705 s | pass, 29 proofs and 9 Verilator runs |
| `make mutants` | 2,310 s | pass, 58 killed, 2 waived |

Outside CI, `make synth` synthesizes both builds with the OpenROAD flow
scripts and times them at the slow corner, `make pnr` lays out each unit on
its own (see `syn/README.rst`), and `make gates` synthesizes both builds,
checks in Icarus that each netlist leaves reset from X with every control
output known, and runs `job_64x64` on the `ngb_top_mem` netlist in Verilator
(see `dv/gates/README.rst`). After `make synth`,
`make gates GATES_FLAGS=--from-synth` takes its netlists instead of
synthesizing again. It last passed, in 23.6 minutes, on the netlists of
`make synth` from the sources of `d57d85d`, with quad and thin mode
(`dv/gates/README.rst`).

## Measured results

Every figure was read from the run of the make target named beside it. The
targets are the specification's. The simulation figures come from the `.ci/run`
above, on the committed design.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Job start to last write response, 256 x 400 all foreground, fill excluded, plain mode | at most 210,000 cycles | 188,011 cycles | `make test` (`top/budget_256x400`) |
| Pass 1, pass 2, pass 3 of that job | about 25,600, 51,200, 108,000 | 25,613, 51,796, 108,663 | `make test` (`top/budget_256x400`) |
| Adder-tree clock enable, 40% background print (one region), plain mode | at most 65% of pass 3 | 57.6% | `make test` (`top/gating_partial`) |
| Normalization clock enable, same print, plain mode | at most 65% of pass 3 | 8.3% | `make test` (`top/gating_partial`) |
| Tree and normalization enables, 39% background print split by a gap, plain mode | at most 65% of pass 3 | 59.1% and 8.7% | `make test` (`top/gating_split`) |
| Coherent foreground blocks in the same or an adjacent bin as the double-precision NumPy version, 23 synthetic prints | at least 98% | 100.00% | `make test` (accuracy targets) |
| Foreground blocks within one bin of the analytic orientation, 23 synthetic prints | at least 95% | 96.02% (2,919 of 3,040 blocks) | `make test` (accuracy targets) |
| Filter error against `scipy.ndimage.correlate` with unquantized kernels, foreground pixels | at most 4 LSB, mean at most 0.5 LSB | 1 LSB, mean 0.060 LSB | `make test` (accuracy targets) |
| Blend mode, pass 3 of the 256 x 400 all-foreground print against 28 + the sum of 2K over the column steps of each strip, from the written map | within 2% | 111,481 against 111,479, plain mode 108,663 | `make test` (`top/blend_budget_256x400`) |
| Blend mode, pass 3 of the 256 x 400 whorl print, same formula | within 2% | 310,265 against 310,263, plain mode 108,663 | `make test` (`top/blend_budget_whorl`) |
| Blend mode, job minus fill of those two prints | none, reported | 190,829 and 389,137 cycles, plain mode 188,011 and 187,535 | `make test` (`top/blend_budget_256x400`, `top/blend_budget_whorl`) |
| Blend mode, `LOAD_WAITS` | none, reported | 0 on both prints above and on `mixed_256x400` and `split_256x400`, which waited 24 cycles before the planner's lead counted foreground half blocks only | `make test` (`top/blend_budget_*`, `top/blend_job_256x400`, `top/blend_print_split_256x400`) |
| Blend mode, tree and normalization enables of those two prints | none, reported | 95.1% and 12.2%, 98.2% and 4.4% of pass 3 | `make test` (`top/blend_budget_256x400`, `top/blend_budget_whorl`) |
| Blend-mode filter error against `scipy.ndimage.correlate` with unquantized kernels blended with the same weights, foreground pixels of 4 prints | at most 4 LSB, mean at most 0.5 LSB | 1 LSB, mean 0.051 LSB | `make test` (accuracy targets) |
| RTL lines and branches covered, both builds, exclusions in `dv/coverage/exclusions.txt` | at least 90% each | 99.9% (3,331 of 3,332 lines) and 99.9% (1,409 of 1,410 branches). The one hole is the default branch of the pass state machine of `ngb_thin_pass` | `make coverage` |
| Cover points of the test plan | every point | 324 covered, 15 waived with reasons | `make coverage` |
| Mutants killed or waived | every row, at most 2 waivers | 58 killed, 2 waived with eqy proofs | `make mutants` |
| Units laid out with every net routed, no router DRC and no negative slack at 64 MHz, slow and fast corners | every unit | 15 of the 16 flow tops of `make pnr`: `ngb_ctl`, `ngb_csr`, `ngb_bmap`, `ngb_fill_axi`, `ngb_fill_stream`, `ngb_freq_walk`, `ngb_freq_sequencer`, `ngb_freq_peaks`, `ngb_freq_fill`, `ngb_segm`, `ngb_wdma`, `ngb_orient`, `ngb_grad`, `ngb_kbank` and `ngb_gabor` with 8 of its 112 tree pairs. `ngb_freq_fill` met in its seventh run (+1.126 ns setup, +0.192 ns hold, sources of `a087544`), with padded cells and Metal2 reserved in global route. The four units that quad mode changed met with it: `ngb_kbank` (+0.947 ns setup, +0.162 ns hold) and `ngb_gabor` (+1.707 ns, +0.158 ns) on the sources of `e4bcfff`, `ngb_wdma` (+3.089 ns, +0.189 ns) and `ngb_csr` (+1.270 ns, +0.149 ns) on their RTL before thin mode. The layouts of `ngb_ctl`, `ngb_fill_axi`, `ngb_fill_stream`, `ngb_orient` and `ngb_segm` are of RTL that changed after them, and thin mode then changed `ngb_wdma`, `ngb_csr`, `ngb_ctl` and `ngb_gabor` and added `ngb_thin`, which has no layout yet. `ngb_fbuf` routes with no router DRC violation and a passing power-grid check, but its best run, the seventh on the sources of `4c78287`, missed setup at the slow corner by 0.267 ns on the path from the gather inputs to `o_gather_ready` and kept 1 antenna net. These misses are listed in `doc/known_issues.rst` | `make pnr-<unit>` |
| Kernel bank before placement, slow corner, coefficient-file halves written through clock gates from a staging register, mapped without wire loads | none, layout carries the slack target | +4.610 ns, 38,390 cells, 16,044 flops, against 123,690 cells and 14,964 flops with enable muxes and wire loads. Its layout is in the row above | `make synth-ngb_kbank` |
| Setup slack at 64 MHz before placement, slow corner, with quad and thin mode, mapped without the Liberty wire loads | none, layout carries the slack target | +3.780 ns (`ngb_top_mem`), +4.120 ns (`ngb_top_stream`), sources of `d57d85d`, one sequencer line before the present RTL (the thinning clock in the first abort drain cycle) | `make synth` |
| Cells and flops, SRAM macros excluded, same sources | none | 356,687 and 54,498 (`ngb_top_mem`), 354,656 and 54,033 (`ngb_top_stream`), 22,229 and 21,479 of the cells buffers. The thinning unit takes 13,628 and 13,041 cells, 2,086 flops and 2 macros | `make synth` |
| Thinning unit alone before placement, slow corner | none, layout carries the slack target | +7.440 ns, 13,212 cells, 2,086 flops, 2 macros of 1024 x 64 bits, sources of `d57d85d` | `make synth-ngb_thin` |
| Setup slack of the full-size Gabor filter alone before placement, slow corner, with quad mode | none | +2.000 ns, 225,284 cells and 9,265 flops (before quad mode +2.080 ns, 224,700 and 9,037). Mapped without the Liberty wire loads, +3.430 ns, 131,939 cells and 9,265 flops, sources of `baf40ee`, against +2.290 ns and 224,198 cells with them on the same RTL | `make synth-ngb_gabor` |
| Gate-level reset from X with every control output known, both builds, and `job_64x64` bit-exact on the `ngb_top_mem` netlist | pass | pass, 13 of 13 steps in 23.6 minutes, on the netlists of `make synth` from the sources of `d57d85d`, with quad and thin mode, `job_64x64` in 10,523 cycles as on the RTL. No quad or thin test ran on these netlists (five quad tests passed on those of `cf3de7e`) | `make gates GATES_FLAGS=--from-synth` |
| Quad mode: plain quad pass 3 of the 256 x 400 all-foreground print against 28 + the sum of P(c) per strip from the written map, plus the 663-cycle pre-pass overhead of plain mode | within 2% | 211,063 against 211,063, job 303,247 cycles, job minus fill 290,441, `LOAD_WAITS` 0, tree and normalization enables 97.4% and 6.4% | `make test` (`top/quad_budget_256x400`) |
| Quad mode: blend quad pass 3 of the whorl print, same formula | within 2% | 614,265 against 614,263, job 705,973 cycles, job minus fill 693,167, `LOAD_WAITS` 0, enables 99.1% and 2.2% | `make test` (`top/quad_budget_whorl`) |
| Quad mode: `LOAD_WAITS` of a blend job whose block rows start with six background blocks under a foreground row, QUAD clear and set | 0 | 0 and 0 | `make test` (`top/quad_lead`) |
| Thin mode: pass 4 of the 256 x 400 budget print, write channel always ready, against P passes of H * (ceil(W / 64) + 1) + 32 = 2,032 cycles plus W | within the bound | `MAX_ITER` 15: 3 iterations, converged, 9 passes, 14,522 cycles against 18,544, job 215,325 cycles. `MAX_ITER` 0, 1: 3,231 and 4,844 against 4,320 and 6,352. Block-mask job at 15 iterations (31 passes): 50,008 against 63,248. With QUAD set 25 cycles more | `make test` (`top/thin_budget_256x400`) |
| Thin mode: pass 4 of the whorl print, same bound | within the bound | 5 iterations, converged, 13 passes, 20,974 cycles against 26,672, the binary-image pass 1,630 and the read-out pass 1,612 cycles, job 221,301 cycles, job minus fill 208,495 | `make test` (`top/thin_budget_whorl`) |
| Thin mode: pass 3 cycles and the image, odd image and map against the same job with THIN clear | equal | equal in every thin job of the suite, plain, blend and quad at 64 x 64, 80 x 80, 144 x 64 and 256 x 400 | `make test` (`top/thin_job_*`) |
| Thin mode: C model skeleton against a NumPy thinning written from the specification, 23 synthetic prints, threshold 128, `MAX_ITER` 15 | bit-exact | bit-exact on all 23 | `make test` (reference check `thin`) |
| Thin mode: agreement of `skimage.morphology.skeletonize(method='zhang')` with the C model's skeleton, same prints | none, reported | 98.69% of pixels and 87.15% of ridge pixels equal (63.6% to 98.1% per print). scikit-image also removes the corners of 4-connected staircases that the specified rule keeps | `make test` (reference check `thin`) |
| Quad mode: odd-image error against `scipy.ndimage.correlate` with unquantized odd kernels built from each bin's own direction, foreground pixels, plain on 23 prints and blend on 4 | at most 4 LSB, mean at most 0.5 LSB | 1 LSB, mean 0.059 LSB (plain), 1 LSB, mean 0.050 LSB (blend) | `make test` (accuracy targets) |

Pass 3 stays 663 cycles over the specification's figure of about 108,000, within
the 2% limit that `top/budget_256x400` checks, because block row 0 is
normalized before the first strip, one cycle more per tile since the tile
port takes two cycles. Fifteen of the 16 unit layouts of `make pnr` meet
64 MHz, eight of them on RTL that changed after them, the frame buffer
misses it by 0.267 ns, and the thinning unit is not laid out yet. `syn/README.rst` gives the figures of each. Four prints miss the analytic
orientation figure on their own. These and the other known weaknesses are
listed in `doc/known_issues.rst`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL and the file lists `ngb_top_mem.f` and `ngb_top_stream.f` |
| `syn/` | flow configuration, constraints and report reader, synthesis views of the RAM and clock-gate wrappers, elaboration checks |
| `dv/model/` | bit-exact C model with DPI-C and Python bindings |
| `dv/py/` | print and kernel generators, double-precision reference, target checks |
| `dv/tb/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | mutant table, its runner and the equivalence proof of the waived row |
| `dv/coverage/` | coverage reader and exclusions |
| `dv/gates/` | gate-level runs |
| `formal/` | SymbiYosys harnesses and proofs |
| `dv/tests/cases/` | generated frames and kernels |
| `doc/` | specification, design guide, design review, test plan, formal proofs, known issues |
| `sw/` | register header |
