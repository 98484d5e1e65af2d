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

`CORES` (all cores by default) and `THREADS` (2) set how many cores the
tests use and how many threads build each testbench. A build takes `THREADS`
of the cores and a test run takes one.

- `make lint` runs Verilator `-Wall` and slang on the production and
  proof-size builds, Verilator `-Wall` on every design of `make pnr` at its
  layout size, and checks the register header against the interface
  document. Waivers and their reasons are in `rtl/lint_waivers.vlt`.
- `make elab` reads the design into Yosys and fails on a latch, a
  combinational loop, or an undriven or multiply driven net.
- `make test` generates the vector files from the model and runs every test
  of `dv/tb/tests.list` from random initial state with assertions on, longest
  first, each built with coverage counters. The top-level tests of one size
  share one build and pick their program with `+test=NAME`. It ends with the
  line `N passed, N failed`.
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
- `make gates` synthesizes the proof-size top (`HK_DEFINES="-D
  HK_PROOF_SIZE"`) and three units with the same flow and configuration and
  runs the testbenches of `dv/gates/` on the netlists in Icarus Verilog 13, with functional models of
  the standard cells and our models of the two memory macros.
  `scripts/gen_cell_models.py` writes the cell models into the build folder
  from the `function` and `ff` groups of the platform's RVT Liberty files,
  for the cells that the netlists use, and drives every one of them alike
  through its own and the platform's `verilog/stdcell` model for 20,000
  steps, with unknown values on every pin but the clock. The gate runs go
  ahead only if every output agrees. Icarus runs the generated models about
  three times as fast. Every run starts from unknown state and checks, from
  the first clock edge in reset on, that `pready_o`, `pslverr_o`, the AXI4
  valids and readies, `m_axis_tvalid_o` and `irq_o` are known. The runs
  go in parallel. Three are of the whole top: the corrector stream
  `iqc_gates`, the model's directed host script (every record bit for bit),
  and a reset of the production netlist that `make synth` leaves (or
  `GATES_NETLIST`).
  Three unit runs put traffic through the memory macros and the request
  path: `spec_macros` runs `hk_spec` on its unit
  vectors through all eight `fakeram7_256x32` banks, `regfile_macros` runs
  `hk_chol_subst` at its layout size (four chain slices as in production,
  each z file a `fakeregfile_128x64`) on the Cholesky unit cases through a
  lane stand-in that answers with the model's results, and `ctl_unit` runs
  `hk_ctl` on the model's production host script with the testbench in
  place of its neighbours. Each has a reset in mid-work.
  `GATES_STREAM_CYCLES=N` and `GATES_RECORDS=N` cut the two proof-size runs
  short, and `GATES_RUNS` picks some of the runs `proof_requests`,
  `proof_stream`, `production`, `spec_macros`, `regfile_macros`,
  `ctl_unit` and `rtl_stream` (a synthesis is skipped when no run needs
  its netlist). `rtl_stream` runs the stream of `proof_stream` on the RTL
  in Verilator from all-zero, all-one and three random initial states, as
  a reference for the gate-level run.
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
| line and branch coverage over `rtl/`, after exclusions | 90 % each | 100 % of lines (2,590) and of branches (1,040), every unit at 100 %, at commit 555ebbb | `make coverage` |
| cover points of the test plan hit | all | 28 of 28, fewest hits 3 (`IqcSolveAtSwap`) | `make coverage` |
| whole-top proof at proof size: one record per push, push order, latency bound | proved | unbounded, k-induction depth 8 | `make formal` (`top_order`) |
| setup slack at 2,500 ps, slow corner, full design at production size | 0 ps or more | 207.4 ps after pre-placement buffering (the covariance update of the `hk_sfu` solver), 398.7 ps before it, 0 of 74,221 endpoints failing, 631,720 cells, at commit 16deaae | `make synth` |
| records bit-exact, proof-size netlist in Icarus from unknown state | all | 59 of 59, the whole directed host script with a reset in it, 21,545 cycles, netlist of commit 5dbe996 | `make gates` |
| corrector stream and registers bit-exact through a coefficient swap, proof-size netlist in Icarus from unknown state | all | not met: 271,287 beats equal up to the swap, then all 1,040 beats and 109 of 171 register reads unknown, 275,128 cycles, netlist of commit 5dbe996 | `make gates` (`proof_stream`) |
| memory macros and units at gate level from unknown state | all equal to the model | `hk_spec` 17,178 checks through all eight `fakeram7_256x32`, `hk_chol_subst` 253,452 of 253,452 lane operations through four `fakeregfile_128x64`, `hk_ctl` 87 of 87 records, 0 errors | `make gates` (`spec_macros`, `regfile_macros`, `ctl_unit`) |
| control outputs known after reset from unknown state, proof-size and production netlists | known | from `rst_n` falling, before the first clock edge, on every later cycle of each run (276,142 cycles in the stream run), proof-size netlist of commit 5dbe996, production netlist of 16deaae | `make gates` |
| time of `make lint elab test`, clean clone, 8 cores | 10 minutes | 17.7 minutes, with the pip installs and the vectors, before the top-level tests shared their builds; at commit 36e7d7c the 42 tests with the vectors took 12.9 minutes (776 s) with one unit layout on 3 of the cores alongside (not timed on a quiet machine) | `.ci/run` |
| time of the whole CI command, clean clone, 8 cores | 30 minutes | 21.6 minutes (1,295 s) at commit 36e7d7c, with one unit layout on 3 of the cores alongside; 27.2 minutes on a quiet machine before the top-level tests shared their builds | `.ci/run` |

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
but the clock, because its ports face registers of its neighbours. Those
registers hang on the same clock tree in the full design, so before the
unit's own tree is built `syn/pnr_port_clocks.tcl` counts each port's
delays from the clock pin of the register the port faces (the flow's
`PRE_CTS_TCL` step). Timed against the ideal clock edge instead, every port
path of a unit layout met registers clocked 250 to 450 ps later, and the
hold repair of `hk_spec` ran out of buffers. Hold is repaired with a 10 ps
margin, `hk_spec` with none (`syn/config.mk` gives the reasons).
`syn/pnr_corners.tcl` writes the setup and hold slack of each corner from
the routed design, and `syn/pnr_check.py` fails on a missing report, an
unparsed line, an unrouted net, a router DRC violation or a negative slack.
A unit past about 50,000 cells is laid out at a reduced size, set by defines
of `hk_pkg` for that run only (`HK_LAYOUT_LANES`, `HK_LAYOUT_CHANNELS`,
`HK_LAYOUT_SUB_LEN`, `HK_LAYOUT_ANGLES`). Fewer lanes leave the 136
covariance words of `hk_cov` in place, so `hk_cov` is laid out with an
8-element subarray, which keeps all eight lanes and banks and holds 36 words.
`hk_chol` cannot shrink as one design. Its factor schedule needs eight lanes
at a 16-element subarray, and a chain slice keeps its z file in the 128-word
macro only while its chains times the subarray length stay 256. So
`make pnr` lays out the factor (`hk_chol_factor`) with an 8-element
subarray, the substitution (`hk_chol_subst`) with 4 of its 8 chain slices
and 64 angles, which leaves each slice as in production, and the whole unit
at the proof size for its control, its factor store and the wiring between
its parts. Inside `hk_chol` the ports of these two parts meet a register
within a multiplexer, a decoder or an adder on each side, and their other
ports reach the ports of `hk_chol` through one multiplexer or gate at most,
so the SDC's port budgets hold for them as for a unit. `make test`
simulates the RTL of every layout design at its defines: `iqc_two`,
`cfma_one`, `cov_sub8`, `chol_sub8` (the whole `hk_chol` with an 8-element
subarray), `chol_subst` (`hk_chol_subst` alone) and `chol_proof`.

| Unit | Cells, production size | Layout size |
|---|---|---|
| `hk_ctl` | 24,501 | production |
| `hk_sfu` | 40,520 | production |
| `hk_spec` | 28,005 | production |
| `hk_snap` | 51,119 | production, no identical slices |
| `hk_iqc` | 72,725 | 2 of 16 channels |
| `hk_cfma` | 233,908 | 1 of 8 lanes |
| `hk_cov` | 79,682 | 8-element subarray, 36,135 cells |
| `hk_chol` | 129,490 | `hk_chol_factor` with an 8-element subarray (34,378 cells), `hk_chol_subst` with 4 of 8 chain slices (26,319 cells), the whole unit at the proof size (26,177 cells) |

The cell counts are from the flow's synthesis of each unit alone
(`syn/run_pnr.sh` with `PNR_TARGET=synth`, the first step of `make pnr`) at
commit dd481ca, those of `hk_cov` and `hk_chol` at 5ad9eac and those of their
layout designs at 0e78b79. The layouts run so far, each figure read by
`syn/pnr_check.py` from the flow's reports of the run (`make pnr
PNR_DESIGNS=<design>`), wall time on a machine of 8 cores shared with one or
two other layouts, a synthesis and simulations (each layout ran with 3 or 4
cores):

| Design | Size | Cells, synthesis (placed) | Core area | WC setup | WC hold | BC setup | BC hold | Routed nets | Router DRC | Wall time | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| `hk_cfma` at 7cea4cd | 1 of 8 lanes | 30,065 (32,388) | 8,647 um^2 | 285.0 ps | 78.4 ps | 918.1 ps | 15.2 ps | 31,372 | 0 | 77 min | `make pnr PNR_DESIGNS=hk_cfma` |
| `hk_ctl` at 5dbe996 | production | 24,135 (27,303) | 8,040 um^2 | 279.5 ps | 53.8 ps | 372.8 ps | 4.5 ps | 26,454 | 0 | 68 min | `make pnr PNR_DESIGNS=hk_ctl` |
| `hk_cov` at 5dbe996 | 8-element subarray | 36,135 (43,751) | 12,028 um^2 | 23.9 ps | 30.4 ps | 243.4 ps | 2.9 ps | 43,377 | 0 | 120 min | `make pnr PNR_DESIGNS=hk_cov` |
| `hk_chol` at 5dbe996 | proof size | 26,177 (30,529) | 8,255 um^2 | 269.7 ps | 45.7 ps | 912.4 ps | 2.6 ps | 29,668 | 0 | 89 min | `make pnr PNR_DESIGNS=hk_chol` |
| `hk_iqc` at 7484e8d | 2 of 16 channels | 21,210 (24,562) | 6,742 um^2 | 22.4 ps | 59.2 ps | 255.8 ps | 5.6 ps | 23,523 | 0 | 44 min | `make pnr PNR_DESIGNS=hk_iqc` |
| `hk_sfu` at 5dbe996 | production | 40,520 (43,809) | 12,744 um^2 | 677.0 ps | 62.8 ps | 1,067.4 ps | 4.5 ps | 42,268 | 0 | 106 min | `make pnr PNR_DESIGNS=hk_sfu` |
| `hk_chol_factor` at 5dbe996 | 8-element subarray | 34,378 (42,597) | 9,846 um^2 | 48.3 ps | 50.7 ps | 808.2 ps | 3.9 ps | 42,379 | 0 | 149 min | `make pnr PNR_DESIGNS=hk_chol_factor` |
| `hk_spec` at dc9b652 | production | 30,009 (31,759) | 17,325 um^2 | 404.6 ps | -11.6 ps, 1 endpoint | 897.9 ps | -2.8 ps, 49 endpoints | 30,451 | 0 | 85 min | `make pnr PNR_DESIGNS=hk_spec` |

Earlier runs, before the port clock reference and the hold margins:
`hk_iqc` at cb2dff9 (21,157 cells) routed with 0 DRC, 113.8 ps WC and
256.6 ps BC setup, 52.3 ps WC hold and -3.4 ps BC hold on 49 endpoints, in
29 minutes. `hk_sfu` at dd481ca (40,520 cells) was stopped in detailed
routing after 106 minutes for the machine's memory, at 301 ps setup after
global routing, and a second run at 5dbe996 was stopped in detailed routing
with the rest of the machine's work; the run in the table took its steps up
to global routing from that run. The wall times add up the flow's steps.
Three runs of `hk_spec` stopped in clock tree hold repair
at the repair's buffer limit: against the ideal port clock with a 20 ps
margin, against a virtual port clock 350 ps late with a 20 ps margin, and
with the present port reference and a 20 ps margin. `hk_ctl` at 7484e8d
passed clock tree hold repair with the 10 ps margin (1,752 hold buffers)
and was stopped in detailed routing to keep the machine's memory for the
runs above; its run at 5dbe996 is in the table.

## Known issues

Each line is a check that is not met or not built, with its reason.

- `make pnr` does not pass. `hk_cfma` (one lane), `hk_ctl`, `hk_cov` (an
  8-element subarray), `hk_chol` at the proof size, `hk_chol_factor` (an
  8-element subarray), `hk_sfu` and `hk_iqc` (two channels) meet every
  check. `hk_spec` routes with no DRC and meets setup
  but misses hold after routing, by 11.6 ps at WC on one port path
  (`tab_i[41]` to `tab_bank_q[1]`, whose delays count from the clock of a
  RAM macro that port also feeds, 49 ps ahead of the register's clock) and
  by 2.8 ps at BC on 49 flops of its denominator register files, which the
  flow repairs to zero slack only, as a margin takes the repair past its
  buffer limit. This is its fourth run; a next one would repair those flops
  with a margin of a few picoseconds and reference each port to its
  earliest register. `hk_chol_subst` (4 of 8 chain slices, 26,319 cells)
  stops in the clock tree step both times it ran, when the hold repair
  reaches its buffer limit (5,857 buffers): at 5dbe996 with the 10 ps
  margin, 5,427 endpoints failing at first, -87.1 ps and -8,976 ps total
  left; at 516a180 with no margin, 3,553 endpoints at first, -41.6 ps and
  -630.8 ps total left (estimated parasitics, both corners). The clock pins
  of its four z file macros, 25 fF each, sit on one clock buffer and arrive
  about 80 ps after the registers' clock, so the 432 data and address pins
  of the macros need up to 110 ps of hold delay each, and 2,048 flops of the
  chain rings, which shift from flop to flop, need a hold buffer each. The
  repair leaves the worst macro address pin unrepaired. A next run would
  give each macro clock pin its own clock buffer. `hk_snap` at production
  size (51,121 cells), in its first run, at 16deaae, had no setup or hold
  violation after global routing (24.2 ps worst setup slack, estimated),
  and was in the second optimization iteration of detailed routing with
  4,515 violations left and 16 GB in use, 90 minutes after that step
  began, when these figures were written. A unit
  layout takes 44 to 150 minutes and 7 to 12 GB here, so this machine runs
  two at a time.
- `HK_LAYOUT_CHANNELS` (2 to 16, checked at elaboration) sets the channel
  count of the whole design. A two-channel build of `hk_iqc` is a working
  corrector, which `iqc_two` tests in simulation, and `ctl_channels` tests
  the register block at two channels. The `hk_iqc` layout in the table is of
  commit 7484e8d, before the channel wrap, the store address width and the
  solution index followed the channel count, so its netlist differs from
  the present two-channel build. The gate-level stream is written for 16
  channels, so no two-channel netlist is simulated.
- `hk_chol_subst` is simulated at its layout size (`chol_subst`, four
  chain slices and 64 angles) alone, because `hk_chol_factor` does not
  build with four lanes at a 16-element subarray. The testbench stands in
  for its factor store and pivot pairs with the model's values, so the
  flags and context that `hk_chol` adds are simulated at the production,
  proof and 8-element sizes only.
- The unit layouts do not time reset recovery and removal, because the SDC
  cuts timing from `rst_ni`, which in the top comes from the synchronizer.
- The gate-level corrector stream fails at the coefficient swap. The
  `iqc_gates` run on the 244,611-cell proof-size netlist of commit 5dbe996
  (`make gates`, run `proof_stream`, 9,100 s in Icarus) compared 271,287
  stream beats equal to the model, up to the swap at cycle 274,049. From
  the swap on, every corrected beat of every channel is unknown (1,040
  beats), and so are the corrector's registers read at the next check:
  `IQC_REJECT0`, `IQC_REJECT1`, bit 0 of `IQC_STATUS`, and `IQC_CIQ`,
  `IQC_CQQ` and `IQC_DC` of every channel (109 reads). The swap comes at the
  model's cycle and the control outputs stay known, so what is unknown is
  the solver's result, down to the DC offsets, which depend only on the
  window sums. The RTL tests of the corrector pass, and the same testbench
  and stream on the RTL in Verilator (run
  `rtl_stream` of `make gates`) pass from all-zero, all-one and three
  random initial states, every beat and register equal to the model. So
  the result does not look like a dependence on the power-up state but
  like the pessimism of unknown values in a four-state gate simulation,
  such as an unknown select between two equal values. That is not shown:
  the cause is not found, because the gate-level run takes 2.5 hours to
  reach the swap, and no smaller netlist or four-state RTL run has been
  made. Until it is found, corrected output after the first swap is not
  shown correct at gate level. The other gate-level runs pass: the host script on
  the same netlist (59 of 59 records, 21,545 cycles, also with the present
  testbench), the production reset on the 631,720-cell netlist of `make
  synth` at 16deaae, and `spec_macros`, `regfile_macros` and `ctl_unit`.
  The macro models return unknown where the Liberty files leave a read
  undefined (a read of the word being written, the one-port read data
  after a write). The wrappers' simulation views invert those bits
  instead, and the two-port wrapper asserts `ReadNotWritten` for the Z file
  of `hk_chol_chains`, the factor store and the sum store, so every RTL
  test checks that no user takes such data. The request queue reads the
  word being pushed on purpose and drops it. `ReadNotWritten` is checked in
  simulation only, not proved.
- Every test starts the design from one random value set (Verilator seed
  1), never from unknown values, and coverage counts what a test reaches
  before its first reset edge. The Cholesky bench reached the solver's
  exponent alignment arm only so, with the state register at a random code
  before reset; it now resets before its first clock edge, and a directed
  solver case with a covariance square above the variance product reaches
  that arm. The other benches have not been checked for such hits.
- The `make synth` figures are from commit 16deaae. Later commits change
  comments, formatting, local names, assertions and their ports, the form
  of two casts in `hk_pkg` and of the generate blocks of the RAM wrappers,
  and mean no change of logic. Every test passes on them, but the design
  has not been synthesized again since.
- Fewer comments in `rtl/` are bare labels than the three quarters that the
  house style asks for. The rest explain hazards, schedules, unusual values
  and timing choices.
- A reading of `rtl/` for timing, not a timing run, names paths that only
  the full design would time, since the units are laid out alone and some
  at a reduced size: the covariance start, through an increment and a
  compare, drives the read address of all eight banks of `hk_cov`; the
  factor store read address of `hk_chol_factor` leaves the unit without a
  register into the bank reads of `hk_cov`; the window shift enable of
  `hk_cov` drives 3,072 flops of `hk_snap_rows`; the coefficient set of
  `hk_iqc` is chosen before its 16-way channel lookup. `make synth` meets
  setup on all of them before placement.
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
- `make lint elab test` took 17.7 minutes on a clean clone on 8 cores,
  above the ten-minute aim, when every test had a build of its own. Since
  then the top-level tests of one size share one build (24 Verilator builds
  for the 41 simulated tests), the builds split generated
  functions at 2,000 statements (production-size build 105 s instead of
  172 s, proof-size 72 s instead of 107 s, measured one at a time on a
  loaded machine), and the vectors are
  made two generators at a time beside the builds. The command has not been
  timed on a quiet machine since, and it cannot reach ten minutes as long
  as `iqc_top_w18` runs alone for 553 to 580 s (580 s at 36e7d7c) after
  the production-size build: its
  2^18-frame window is 4,194,304 of its 4,242,376 cycles and cannot be
  split. A profile of that run gives about 30 % of its time to the idle
  lanes of `hk_cfma`, 31 % to assertion evaluation and 7 % to the
  testbench. A model of two threads ran 1.1 times as fast in the median on
  two cores, `-O3` 4 to 7 % slower.
- The result writer has one record in flight at a time, so a slow write
  response delays the next record's address.
