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
make lint test elab formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both builds. `make test` runs
the reference checks, the unit tests, the top-level suite and the accuracy
targets. `make elab` elaborates both builds in Yosys and checks for latches,
loops and undriven or multiply driven nets. `make formal` runs the SymbiYosys
proofs and `make mutants` the mutant table. `make synth` synthesizes for IHP
SG13G2 and checks setup timing, and `make help` lists the other targets. CI
runs `.ci/run`, which installs SciPy and then runs the command above.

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
