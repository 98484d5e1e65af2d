# Hakea-RSP

Hakea-RSP is a super-resolution DSP block for a 4D automotive imaging radar,
written in SystemVerilog for one 400 MHz clock on ASAP7. It corrects
quadrature imbalance blindly on 16 receive channels, and an eight-lane
binary16 complex fused multiply-add array turns 48-element virtual-array rows
into Capon angle spectra with bit-reproducible covariance.

```
            APB4                                  AXI4 (AR/R)          AXI4 (AW/W/B)
              |                                        |                     ^
         +----v-----+  queue   +---------+  rows  +----v----+               |
         |  hk_ctl  |--------->| hk_snap |<-------| memory  |               |
         | regs,    |          | fetch,  |        +---------+               |
         | queue,   |          | calib.  |                                  |
         | writer   |          +----+----+                                  |
         +-^--+--^--+               | window                                |
   records |  |  | credits     +----v----+  ops   +---------+               |
           |  |  +-------------| hk_cov  |------->| hk_cfma |  8 lanes      |
           |  |                | R, FB,  |<-------| 6 stages|               |
           |  |                | loading |  res   +--^---+--+               |
           |  |                +----+----+           |   |                  |
           |  |                     | store     ops  |   | res              |
           |  |                +----v----+-----------+   |                  |
           |  |                | hk_chol |<--------------+                  |
           |  |                | factor, |---- rsqrt ---> +--------+        |
           |  |                | subst.  |                | hk_sfu |        |
           |  |                +----+----+  recip ------> +---^----+        |
           |  |                     | denominators             | solver     |
           |  |                +----v----+                 +---+----+       |
           +--|----------------| hk_spec |                 | hk_iqc |--> AXI4-Stream
              |                +---------+                 +---^----+
              +-------------- corrector registers ------------+ |
                                                          ADC ingest
```

## Features

- APB4 register block with a 32-entry request queue, 16-bit tags and a host
  result ring written over AXI4, with interrupts.
- Row fetch over a 128-bit AXI4 read master, per-element calibration with
  exact products and one binary16 rounding.
- Covariance of 33 snapshots in a fixed summation order, forward-backward
  averaging in mirror-pair steps, diagonal loading and power-of-two scaling.
- Eight complex lanes, `RNE32(s1*a*b + s2*c*d + e)` per real part with
  binary16 subnormals, one rounding and a fixed six-cycle latency.
- Cholesky factorization and forward substitution over 128 steering vectors,
  and up to four Capon peaks per request.
- Correctly rounded binary32 reciprocal and reciprocal square root.
- Quadrature-imbalance corrector with exact moment windows, a coefficient
  solver and swaps at chirp boundaries only.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | design sources and the file list `hk_rsp.f` |
| `dv/model/` | Python transaction model and float64 Capon reference |
| `dv/tb/` | unit and top-level testbenches, `tests.list` |
| `dv/tests/cases/` | inputs written by the project |
| `dv/mutants/` | mutant table, equivalence proof and waivers |
| `dv/formal/` | SymbiYosys proofs and their harnesses |
| `doc/` | specification, interface, microarchitecture, verification, review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header, generated from `doc/interface.rst` |

## Running

The checks need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
eqy, and Python 3 with NumPy and `softfloatpy`. The test command, which CI
runs, is

```
make lint elab test coverage formal mutants
```

`CORES` (all cores by default) and `THREADS` (2) set how many tests run at
once, `CORES / THREADS`, and how many threads build each one.

- `make lint` runs Verilator `-Wall` and slang on the production and
  proof-size builds, and checks the register header against the interface
  document. Waivers and their reasons are in `rtl/lint_waivers.vlt`.
- `make elab` reads the design into Yosys and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.
- `make test` generates the vector files from the model and runs every test
  of `dv/tb/tests.list` from random initial state with assertions on, longest
  first, each built with coverage counters. It ends with the line
  `N passed, N failed`.
- `make coverage` merges the coverage data of the passing tests (running any
  test whose data is missing or out of date), prints line and branch
  coverage per unit and over `rtl/` and every cover point with its hit
  count. It fails below 90 % of lines or of branches, and on a cover point
  without hits unless a known issue below begins with `Cover point` and names
  it. Exclusions and their reasons are in `dv/coverage/exclusions.tsv`.
- `make formal` runs the SymbiYosys proofs of `dv/formal/` at proof size.
- `make mutants` runs the mutant table of `dv/mutants/` against the tests and
  the equivalence proof of the survivor listed there.
- `make model` runs the 500-trial precision study of the bit-exact model,
  and `make synth` synthesizes and times the production-size design with
  the OpenROAD flow.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| peak match over 500 trials, two targets half a beamwidth apart, 20 dB SNR | 95 % within 0.5 dB | 500 of 500, worst 0.057 dB | `make test` (`top_accept`), `make model` |
| latency, last row beat to record WLAST | 4,600 cycles | 3,777 to 3,846 cycles, bound 3,974 | `make test` (`top_accept`, `top`) |
| request period, full queue, 64-cycle memory, four reads | 4,800 cycles | 3,630 cycles | `make test` (`top_accept`) |
| records bit-exact against the model | all | 500 trials and the directed set, also under random backpressure | `make test` (`top_accept`, `top`, `top_stress`) |
| image rejection after correction, 2^16-sample windows | 45 dB | 53.6 to 63.7 dB on 16 channels, 1.528 and 30 degrees and a sweep to 35 degrees | `make test` (`iqc_top`) |
| lane results against SoftFloat `mulAdd` where one product is zero | all match | 1,000,000 of 1,000,000 | `make test` (`cfma`) |
| reciprocal and rsqrt correctly rounded | all | 25.3 million results, three full significand sweeps | `make test` (`sfu`) |
| line and branch coverage over `rtl/` | 90 % each | 99.8 % of lines, 99.9 % of branches | `make coverage` |
| setup slack at 2,500 ps, slow corner, after synthesis and pre-placement fanout buffering | 0 ps or more | 409 ps worst (solver in `hk_sfu`), 628,357 cells at production size | `make synth` |

The precision study uses a loading factor of 0.01. With less loading the
bit-exact model still meets 95 %, with 499 of 500 hits and a worst power
error of 0.40 dB at 0.001, and 490 of 500 and 0.80 dB at 0.0001
(`dv/model/precision.py --lam`, the script behind `make model`).

## Known issues

Each line is a check that is not met or not built, with its reason.

- Seventeen cover points of the test plan in `doc/verification.rst` are not
  yet in the design or the top-level testbench, and five cover points of
  `hk_iqc` carry labels outside the plan, so `make coverage` fails on them.
- Verilator does not count an `if` arm that ends in `return`, and leaves
  other arms of such functions without counters, so the binary16 and
  binary32 conversion functions of `hk_pkg` are measured only in part.
- `make pnr` is not built. No layout, hold check at the fast corner, or
  gate-level test of the synthesized netlist from unknown state in Icarus has
  been run. The full design is 628,357 cells, well past the 40,000
  cells at which layout has to go unit by unit or at reduced size.
- `make synth` times data pins before placement with ideal clocks and wire
  load models, so its slack does not include placement, wires or the clock
  tree. The 409 ps figure is taken after `repair_design -pre_placement`
  buffers the nets that synthesis left unbuffered. Without that step one
  net, the row select `build_row_q[0]` in `hk_chol_subst` that fans out to
  the `wmask_in` pins of the eight z register files, shows -12,817 ps, so
  the result depends on layout buffering that net. Hold is not checked
  (236 input endpoints show up to 49 ps of hold violation with ideal
  clocks). Timed alone with the same port budgets, `hk_cfma` misses by
  123 ps on paths from its operand ports, which in the full design come
  from registers and pass.
- The proofs of `make formal` run at the proof size only. The whole-top
  proof `top_order` covers order, one record per push and the latency bound
  at the ports of `hk_rsp` with the corrector and the arithmetic cut. Its
  time bounds need a write response within 64 cycles, a condition that the
  specification's Latency bound section does not state. The properties of the
  unit proof harnesses run in SymbiYosys only, not also as concurrent
  assertions in Verilator (those of `top_order` also run in `top_proof`).
- `make lint elab test` is above the ten-minute aim. With coverage counters
  and `CORES=6` it took about 39 minutes while other builds and a layout
  loaded the machine (load average 15 to 30 on 8 cores): 29 s for lint and
  elaboration, 3.2 minutes for the vectors and 35.5 minutes for the tests.
  The longest test, `iqc_top_w18`, took 23.5 minutes of that alone (6.5 to
  build, 17 to run). The full CI command was not timed with coverage.
- A nonfinite D cannot arise from 16-bit samples once the gain check has
  passed, so the solver's nonfinite-D path is tested by forcing its internal
  register in the `sfu` unit test.
- The result writer has one record in flight at a time, so a slow write
  response delays the next record's address.

