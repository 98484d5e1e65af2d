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
- `make pnr` lays out each unit with the OpenROAD flow, outside CI (see
  Layout per unit below).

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

## Layout per unit

`make pnr` lays out each unit as a design of its own with the stock OpenROAD
flow, driven by `syn/config.mk` and `syn/constraint.sdc` with `DESIGN_NAME`
set to the unit. Every run uses one 2,500 ps clock, the WC and BC corners
and the RAM macros behind the wrappers (`HK_SYNTH_MACROS`). The make variable
`HK_DEFINES` adds defines to one run of the flow, for example
`HK_DEFINES=-D HK_PROOF_SIZE` for the gate-level netlist. `syn/run_pnr.sh`
runs the flow for one design and records its commit and defines beside the
reports. The flow's own reports give the worst slack over both corners only,
so `syn/pnr_corners.tcl` then loads the routed design and its extracted
parasitics in the flow and writes the worst setup and hold slack of each
corner. `syn/pnr_check.py` reads the flow's reports of every design and
fails on a missing report, an unparsed line, an unrouted net, a router DRC
violation or a negative slack. `PNR_DESIGNS` selects the designs to lay
out, and the check always lists `hk_cov` and `hk_chol` too, which fail as not
laid out.

Each unit's ports face registers of its neighbours in the top, so a unit
keeps the SDC's port delays on every port but the clock (maximum 40 % of the
cycle, minimum 20 ps on inputs and -20 ps on outputs).

A unit past about 50,000 cells is laid out with fewer identical slices. The
define changes the slice count of that run only, and the parameters and RTL
are otherwise the product's. The cell counts below are from the flow's
synthesis of each unit alone at commit dd481ca.

| Unit | Cells, production size | Layout size | Reason |
|---|---|---|---|
| `hk_ctl` | 24,501 | production | |
| `hk_sfu` | 40,520 | production | |
| `hk_spec` | 28,005 | production | |
| `hk_snap` | 51,119 | production | It has no identical slices. Its two row buffers hold one 48-element row each. |
| `hk_iqc` | 72,725 | 2 of 16 channels, `-D HK_LAYOUT_CHANNELS=2`, 21,157 cells | The moment store and the coefficient registers are per-channel slices. |
| `hk_cfma` | 233,908 | 1 of 8 lanes, `-D HK_LAYOUT_LANES=1` | The eight lanes are identical. |
| `hk_cov` | 77,034 | none | The store holds the 136 upper-triangle elements whatever the lane count, so fewer lanes move slots between lanes and do not shrink it. |
| `hk_chol` | 127,177 | none | The factor datapath (47,341 cells) and the factor store (25,976) are single, and fewer lanes give each lane more chains and a deeper z register file. |

We ran the layout of `hk_iqc` to the end and of `hk_sfu` up to global
routing. The figures come from the flow's reports as `syn/pnr_check.py`
reads them, and the slacks are after extraction of the routed design.

| Design | Size or parameters | Cells, synthesis (placed) | Core area | WC setup | WC hold | BC setup | BC hold | Routed nets | Router DRC | Wall time | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `hk_iqc` at cb2dff9 | 2 channels, `-D HK_LAYOUT_CHANNELS=2` | 21,157 (24,874) | 6,711 um^2 | 113.8 ps | 52.3 ps | 256.6 ps | -3.4 ps, 49 endpoints | 23,840 | 0 | 29 min | `make pnr PNR_DESIGNS=hk_iqc` |
| `hk_sfu` at dd481ca | production | 40,520 | 12,743 um^2 | not finished | not finished | not finished | not finished | not finished | not finished | stopped after 106 min | `make pnr PNR_DESIGNS=hk_sfu` |
| `hk_ctl`, `hk_spec`, `hk_snap`, `hk_cfma` | as above | | | not run | | | | | | | `make pnr` |

Known issues of the layout:

- `hk_iqc` misses hold at the BC corner on 49 endpoints by 0.1 to 3.4 ps
  after extraction. The worst path runs from `pend_coef_q[7]` through one
  OA21x2 to `active_q[7]`, an asynchronous-reset flop with 13.3 ps of hold
  time. All 49 are short register-to-register paths (42 from `active_q` to
  itself, two from `pend_coef_q` to `active_q`, three from
  `u_moments/window_wlog_q` to `solve_wlog_o`, one in `seq_expect_q` and one
  from `u_moments/square_channel_q` to `u_moments/accum_channel_q`). Setup
  holds at both corners and routing is clean. The flow repaired hold at
  clock tree synthesis and global routing with a margin of 0 ps on estimated
  parasitics, so the fix is a hold margin (`HOLD_SLACK_MARGIN`) in the flow
  configuration and a re-run, not an RTL change. That re-run has not been
  done.
- The layout of `hk_sfu` was stopped in detailed routing, after 106 minutes,
  when the machine's free memory fell below 4 GB with the router at 13 GB.
  At global routing the flow reported 46,066 nets, a worst setup slack of
  301.0 ps and a worst hold slack of 0.03 ps over both corners
  (`5_1_grt.json`). No routed figure exists.
- `hk_ctl`, `hk_spec`, `hk_snap` and `hk_cfma` (one lane) have not been laid
  out, for lack of time on a shared machine. One layout ran at a time, and
  `hk_snap` at 51,119 cells would need about as long as `hk_sfu`.
- `hk_cov` and `hk_chol` are not laid out at any size, for the reasons in
  the table above. They need a layout split below the unit, which `make pnr`
  does not have.
- The flow ran the `hk_iqc` synthesis and floorplan steps twice, the second
  time at ae65f5a after an unrelated merge. The synthesized netlist was
  identical (same database checksum), and the placement and routing come
  from the first run.
- The SDC cuts timing from `rst_ni`, which is right for the top's
  asynchronous reset input. A unit's `rst_ni` is driven by the synchronizer
  in the top, so the unit layouts do not time reset recovery and removal.

## Known issues

Each line is a check that is not met or not built, with its reason.

- Seventeen cover points of the test plan in `doc/verification.rst` are not
  yet in the design or the top-level testbench, and five cover points of
  `hk_iqc` carry labels outside the plan, so `make coverage` fails on them.
- Verilator does not count an `if` arm that ends in `return`, and leaves
  other arms of such functions without counters, so the binary16 and
  binary32 conversion functions of `hk_pkg` are measured only in part.
- `make pnr` does not pass. Only `hk_iqc` has been laid out to the end, at
  two channels, and it misses hold at the BC corner by 3.4 ps. See Layout
  per unit above. The gate-level test of the synthesized netlist from
  unknown state in Icarus is not part of `make pnr`.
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

