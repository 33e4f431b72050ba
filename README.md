# Ningbo-GFB

Ningbo-GFB is a fingerprint ridge-enhancement accelerator in SystemVerilog. It
takes one 8-bit frame of up to 256 x 400 pixels per job, estimates a 16-bin
orientation field and an 8-bin ridge frequency for every 16 x 16 block,
segments the print from the background, and filters every foreground pixel
with one of 128 Gabor kernels (15 x 15) chosen by its block. It writes the
enhanced image and a 32-bit record per block over AXI4.

```
            APB4 ──► ngb_csr ◄──► ngb_ctl (sequencer, abort, clock enables, Q-channel)
                        │              │ phase, start, abort
 AXI4 rd / AXIS ──► ngb_fill ──► ngb_fbuf (16 banks) ──► tile port ──► ngb_grad ──► ngb_orient ─┐
                        │              │                     │            └──────► ngb_segm ──┤
                        │              └──► gather port ──► ngb_freq ◄────────────────────────┤
                        ▼                                    │                               ▼
                    ngb_kbank ──► coefficient files ──► ngb_gabor ◄── tile port        ngb_bmap (block records)
                                                             │
                                                             ▼
                                                         ngb_wdma ──► AXI4 write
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
- Pass 2 ridge frequency from a 32-point signature sampled along the ridge
  normal through a 4-sample gather port, with neighbour fill-in.
- Pass 3 normalization with 8 multipliers in a pre-pass that writes each
  normalized pixel back to the frame buffer once, a 113-tap folded MAC tree at
  one output pixel per cycle, kernels loaded through 8 dihedral transforms, and
  per-stage clock gating of background blocks.
- AXI4 write master with 16-beat bursts, 4 outstanding, and abort on SLVERR or
  DECERR.
- AMBA LPI Q-channel for power-down between captures.

The register header for software is `sw/ngb_regs.h`. The ports, registers and
the algorithm are specified in `doc/interface.rst`, and `doc/design.rst`
describes how the units work together.

## Running

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds. `make test` runs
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
fails if any target failed.

A whole `.ci/run` on this 8-core machine took 1,844 s, over the half-hour aim
of the requirements. Other jobs shared the machine during that run (load
average 30 to 45), and the two top-level builds alone took 800 s each, against
120 to 200 s in single runs of `dv/tb/run_top.sh`. The coverage build serves
both `make test` and `make coverage`, so no suite runs twice. The processes of
the run held at most 7.2 GB.

| Target | Time | Result in that run |
|---|---|---|
| `make lint` | 156 s | pass |
| `make elab` | 418 s | pass |
| `make test` | 1,823 s | pass |
| `make coverage` | 8 s | pass |
| `make formal` | 846 s | fail, four proofs ran out of the 330 s limit |
| `make mutants` | 1,688 s | fail, row 32 survived |

After that run, `.ci/run` was changed to run the test and mutant lanes at
lower priority and to give each proof 990 s. No whole run has been made since.

## Measured results

Every figure was read from the run of the make target named beside it, on the
committed design. The targets are the customer's.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Job start to last write response, 256 x 400 all foreground, fill excluded | at most 210,000 cycles | 201,043 cycles | `make test` (`top/budget_256x400`) |
| Pass 1, pass 2, pass 3 of that job | about 25,600, 51,200, 108,000 | 25,612, 51,796, 121,696 | `make test` (`top/budget_256x400`) |
| Adder-tree clock enable, 40% background print (one region) | at most 65% of pass 3 | 53.2% | `make test` (`top/gating_partial`) |
| Normalization clock enable, same print | at most 65% of pass 3 | 7.3% | `make test` (`top/gating_partial`) |
| Tree and normalization enables, 39% background print split by a gap | at most 65% of pass 3 | 54.5% and 7.6% | `make test` (`top/gating_split`) |
| Coherent foreground blocks in the same or an adjacent bin as the double-precision NumPy version, 23 synthetic prints | at least 98% | 100.00% | `make targets` |
| Foreground blocks within one bin of the analytic orientation, 23 synthetic prints | at least 95% | 97.18% | `make targets` |
| Filter error against `scipy.ndimage.correlate` with unquantized kernels, foreground pixels | at most 4 LSB, mean at most 0.5 LSB | 1 LSB, mean 0.060 LSB | `make targets` |
| Setup slack at 64 MHz, slow corner, before placement | at least 0 | +4.065 ns | `make synth` |
| RTL lines and branches covered, both builds, exclusions in `dv/coverage/exclusions.txt` | at least 90% each | 99.9% and 99.8% | `make coverage` |
| Cells and flops of `ngb_top_mem`, SRAM macros excluded | none | 257,023 cells, 28,749 flops | `make synth` |

Pass 3 runs longer than the customer's estimate of about 108,000 cycles
because it starts with a normalization pre-pass, which keeps the normalization
multipliers off for most of pass 3. No layout was run, so the timing figure has no wire
load or clock tree. Two prints miss the analytic orientation figure on their
own. These and the other known weaknesses are listed in
`doc/known_issues.rst`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL and the file lists `ngb_top_mem.f` and `ngb_top_stream.f` |
| `syn/` | synthesis views of the RAM and clock-gate wrappers, elaboration checks |
| `dv/model/` | bit-exact C model with DPI-C and Python bindings |
| `dv/py/` | print and kernel generators, double-precision reference, target checks |
| `dv/tb/` | top-level testbench and tests |
| `dv/unit/` | unit testbenches |
| `dv/mutants/` | mutant table and its runner |
| `formal/` | SymbiYosys harnesses and proofs |
| `dv/tests/cases/` | generated frames and kernels |
| `doc/` | specification, design review, formal proofs, known issues |
| `sw/` | register header |
