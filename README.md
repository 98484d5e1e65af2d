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
| `dv/formal/` | SymbiYosys proofs, their harnesses and property modules |
| `dv/coverage/` | coverage exclusions and their reasons |
| `dv/gates/` | Icarus testbench for the synthesized netlist, memory macro models |
| `doc/` | specification, interface, microarchitecture, verification, review |
| `syn/` | OpenROAD flow configuration, constraints, layout and report scripts |
| `sw/` | C register header, generated from the register tables of `doc/interface.rst` and the record flags of `doc/specification.rst` |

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
- `make gates` synthesizes the proof-size top with the same flow and
  configuration (`HK_DEFINES="-D HK_PROOF_SIZE"`) and runs the testbench of
  `dv/gates/` on the netlist in Icarus Verilog 13, with functional models of
  the standard cells and our models of the two memory macros.
  `scripts/gen_cell_models.py` writes the cell models into the build folder
  from the `function` and `ff` groups of the platform's RVT Liberty files,
  for the cells that the netlists use, and drives every one of them alike
  through its own and the platform's `verilog/stdcell` model for 20,000
  steps, with unknown values on every pin but the clock. The gate runs go
  ahead only if every output agrees. Icarus runs the generated models about
  three times as fast. Every run starts from unknown state and checks, from
  the first clock edge in reset on, that `pready_o`, `pslverr_o`, the AXI4
  valids and readies, `m_axis_tvalid_o` and `irq_o` are known. Three runs
  go in parallel: the corrector stream `iqc_gates`, the model's directed
  host script (every record bit for bit), and a reset of the production
  netlist that `make synth` leaves (or `GATES_NETLIST`).
  `GATES_STREAM_CYCLES=N` and `GATES_RECORDS=N` cut the two proof-size runs
  short.
- `iqc_gates` is written by `dv/gates/gen_gates_stream.py` from the
  corrector model. It reaches the first coefficient swap as early as the
  corrector allows: one 2^14-frame window of all 16 channels from the
  start, the solver guard of the model, the swap at the next chirp marker,
  64 frames of corrected output and a register check, 275,133 cycles in
  all. On the way it has the refused WLOG write, the sequence error, the
  ignored chirp marker off channel 0, the long sink stall and the rejected
  channels of the start of `iqc_main`.
- `make pnr` lays out each unit with the OpenROAD flow (see Layout per unit
  below), runs `make gates` and checks the flow's reports. It is not part of
  CI.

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
| line and branch coverage over `rtl/`, after exclusions | 90 % each | 100 % of lines (2,512) and of branches (1,022), every unit at 100 % | `make coverage` |
| cover points of the test plan hit | all | 28 of 28, fewest hits 1 (`IqcSolveAtSwap`) | `make coverage` |
| whole-top proof at proof size: one record per push, push order, latency bound | proved | unbounded, k-induction depth 8 | `make formal` (`top_order`) |
| setup slack at 2,500 ps, slow corner, full design at production size | 0 ps or more | 383.8 ps after pre-placement buffering (lanes of `hk_cfma`), 607.5 ps before it with no endpoint failing, 629,795 cells | `make synth` |
| records bit-exact, proof-size netlist in Icarus from unknown state | all | 59 of 59, the whole directed host script with a reset in it, 21,556 cycles | `make gates` |
| control outputs known after reset from unknown state, proof-size and production netlists | known | from `rst_n` falling, before the first clock edge, on every later cycle of each run | `make gates` |
| time of `make lint elab test`, clean clone, 8 cores | 10 minutes | 17.7 minutes, with the pip installs and the vectors | `.ci/run` |
| time of the whole CI command, clean clone, 8 cores | 30 minutes | 27.2 minutes | `.ci/run` |

The precision study uses a loading factor of 0.01. With less loading the
bit-exact model still meets 95 %, with 499 of 500 hits and a worst power
error of 0.40 dB at 0.001, and 490 of 500 and 0.80 dB at 0.0001
(`dv/model/precision.py --lam`, the script behind `make model`).

## Layout per unit

The full design is far past the 40,000 cells at which layout goes unit by
unit, so `make pnr` lays out each unit as a design of its own, from
`syn/config.mk` and `syn/constraint.sdc` with `DESIGN_NAME` set to the unit,
at 2,500 ps, WC and BC corners, with the RAM macros behind the wrappers.
Each unit keeps the SDC's separate minimum and maximum delays on every port
but the clock, because its ports face registers of its neighbours.
`syn/pnr_corners.tcl` writes the setup and hold slack of each corner from
the routed design, and `syn/pnr_check.py` fails on a missing report, an
unparsed line, an unrouted net, a router DRC violation or a negative slack.
A unit past about 50,000 cells is laid out with fewer identical slices, set
by a define for that run only (`HK_LAYOUT_LANES`, `HK_LAYOUT_CHANNELS`).

| Unit | Cells, production size | Layout size |
|---|---|---|
| `hk_ctl` | 24,501 | production |
| `hk_sfu` | 40,520 | production |
| `hk_spec` | 28,005 | production |
| `hk_snap` | 51,119 | production, no identical slices |
| `hk_iqc` | 72,725 | 2 of 16 channels |
| `hk_cfma` | 233,908 | 1 of 8 lanes |
| `hk_cov` | 77,034 | none yet, fewer lanes do not shrink its store |
| `hk_chol` | 127,177 | none yet, its factor datapath and store are single |

The cell counts are from the flow's synthesis of each unit alone at commit
dd481ca. The layouts run so far:

| Design | Size | Cells, synthesis (placed) | Core area | WC setup | WC hold | BC setup | BC hold | Routed nets | Router DRC | Wall time | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `hk_iqc` at cb2dff9 | 2 channels | 21,157 (24,874) | 6,711 um^2 | 113.8 ps | 52.3 ps | 256.6 ps | -3.4 ps, 49 endpoints | 23,840 | 0 | 29 min | `make pnr PNR_DESIGNS=hk_iqc` |
| `hk_sfu` at dd481ca | production | 40,520 | 12,743 um^2 | stopped in detailed routing | | | | | | 106 min | `make pnr PNR_DESIGNS=hk_sfu` |

## Known issues

Each line is a check that is not met or not built, with its reason.

- `top_irq_race` fails. A register write lands one cycle later than the
  interface document's Registers section states (the new value shows in the
  second cycle after the setup cycle, not the first). So a write of one to a
  status bit decided in the cycle of its event clears the bit instead of
  losing to the event, and `irq_o` follows `IRQ_STATUS` and `IRQ_ENABLE`
  writes one cycle late. No record or sample is affected.
- `iqc_top_race` fails. A corrector solve reaches `IQC_WINDOWS` and `irq_o`
  one cycle after the cycle in which it meets the swap rule. With a set
  pending, a solve that the ports show in cycle c and a chirp-marked channel
  0 sample in the input register in cycle c, the interface's Where requests
  meet table gives a swap of the older set and the new set pending without
  overrun. The design swaps in the new set and sets the overrun bit. Every
  sample uses a solved and accepted set, and a marker one cycle earlier gives
  the documented outcome.
- `make pnr` does not pass. Only `hk_iqc` (two channels) has been laid out
  to the end, and it misses hold at the BC corner by 3.4 ps on 49 short
  register-to-register paths (worst `pend_coef_q[7]` through one OA21x2 to
  `active_q[7]`). The flow repaired hold with a 0 ps margin on estimated
  parasitics, so the next attempt adds a hold margin (`HOLD_SLACK_MARGIN`)
  and re-runs. The `hk_sfu` layout was stopped in detailed routing when the
  shared machine ran short of memory (46,066 nets, 301 ps setup and 0.03 ps
  hold at global routing). `hk_ctl`, `hk_spec`, `hk_snap` and `hk_cfma` have
  not been laid out yet, and `hk_cov` and `hk_chol` need a layout split
  below the unit that `make pnr` does not have.
- The unit layouts do not time reset recovery and removal, because the SDC
  cuts timing from `rst_ni`, which in the top comes from the synchronizer.
- `make gates` has not run to its end. The `iqc_gates` run is 275,133
  cycles, and Icarus manages 20 to 40 cycles a second on the 242,866-cell
  proof-size netlist on the shared machine, so it takes two to four hours.
  Most of that time goes to the flops, which see every clock edge (about
  17 ms a cycle with the design idle). The first run of the current bench
  passed the cell model check, the host script run (59 of 59 records,
  21,556 cycles) and the production reset, and had compared 29,624 stream
  beats, none different, after 30,000 cycles when this was written, so no
  coefficient swap has been checked at gate level yet. At proof size every
  RAM is built of flops and the production netlist gets a reset and one
  register read, so the macro models have seen no traffic. Their Liberty
  files do not say what a read of the word being written returns, and our
  models return unknown there, while the register-file wrapper returns the
  old word. The only register-file macro at production size, the Z file of
  `hk_chol_chains`, has no assertion that a word is never read in the cycle
  it is written. The one-port model also drives unknown read data after a
  write, where the wrapper keeps the last word read, which the steering
  banks of `hk_spec` see on table writes. In `top`, a copy of the wrappers
  that corrupts both cases saw no read of a word being written and still
  passed after 4,096 steering table writes. The production netlist checked
  was synthesized before the last change to `hk_chol_subst`, whose cycle
  behaviour is the same.
- The `make synth` figures are from commit 04827c9. The RTL changes after
  it remove an unused package function and add the layout-only defines, so
  the netlist is the same. Timed alone in an earlier synthesis with the
  same port budgets, `hk_cfma` missed by 123 ps on paths from its operand
  ports, which in the full design come from registers and pass, so its unit
  layout may need an RTL change.
- `make synth` times data pins before placement with ideal clocks and wire
  load models, so its slack does not include placement, wires or the clock
  tree, and hold is not checked there (ideal clocks show up to 49 ps of hold
  violation on input endpoints).
- The proofs of `make formal` run at the proof size only. The time bounds of
  `top_order` hold under the conditions of the specification's Latency
  bound section (ring not full, write channel ready, write response within
  64 cycles) and a 64-cycle memory, and reset is applied in the first cycle
  only.
- Verilator does not count an `if` arm that ends in `return`, and leaves
  other arms of such functions without counters, so the binary16 and
  binary32 conversion functions of `hk_pkg` are measured only in part.
- The solver's check of a nonfinite `rsqrt(D)` cannot be reached from
  16-bit samples once D has passed its finite and positive check. It is
  kept as a guard on a value that feeds the coefficients, tested by forcing
  its register in the `sfu` unit test and excluded from coverage as such.
- `make lint elab test` takes 17.7 minutes on a clean clone on 8 cores,
  above the ten-minute aim (a synthesis used one core alongside). Lint,
  elaboration, the pip installs and the vectors take about 3 minutes, and
  the tests run as 4 jobs of 2 build threads, longest first. The longest
  test, `iqc_top_w18`, needs 87 s to build and 553 s to run, so the tests
  cannot finish in under 10.7 minutes as they are. A second run with 8 jobs
  of one build thread (`THREADS=1`, nothing else running, no installs) took
  16.1 minutes, with each build about twice as slow. Sharing one build among the top-level tests that differ only in
  their test program is the next step.
- The result writer has one record in flight at a time, so a slow write
  response delays the next record's address.
