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
           |  |                +----+----+    +---------> +---^----+        |
           |  |        denominators |         |                | solver     |
           |  |                +----v----+    |  recip     +---+----+       |
           +--|----------------| hk_spec |----+            | hk_iqc |--> AXI4-Stream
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

## Folders

| Folder | Contents |
|---|---|
| `rtl/` | design sources and the file list `hk_rsp.f` |
| `dv/model/` | Python transaction model and float64 Capon reference |
| `dv/tb/` | unit and top-level testbenches, `tests.list` |
| `dv/tests/cases/` | inputs written by the project |
| `dv/mutants/` | mutant table, equivalence proof and waivers |
| `dv/formal/` | SymbiYosys proofs, their harnesses and property modules |
| `dv/coverage/` | coverage exclusions and their reasons |
| `dv/gates/` | Icarus testbenches for the synthesized netlists, memory macro models |
| `doc/` | specification, interface, microarchitecture, implementation, verification, design review |
| `syn/` | OpenROAD flow configuration, constraints, layout and report scripts |
| `scripts/` | scripts behind the make targets |
| `sw/` | C register header, generated from the register tables of the interface document and the record flags of the specification |

## Running

The checks need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys with
eqy and the Yices SMT solver, and Python 3 with NumPy and `softfloatpy`.
`make synth`, `make gates` and `make pnr` also need the OpenROAD flow in
`FLOW_HOME` and Icarus Verilog 13. The test command, which CI runs, is

```
make lint elab test coverage formal mutants
```

`CORES` (all cores by default) sets how many builds, tests and proofs run
at once, and `make mutants` runs `CORES / THREADS` mutants at once.
`THREADS` (2) sets the threads of each build's translation and how many
vector generators run at once. The model's generator and those of `sfu` and
`cfma` each start one process per core of the machine.

- `make lint` runs Verilator `-Wall` and slang on the production and proof-size builds and Verilator on every layout design, and checks the register header (Verilator's waivers in `rtl/lint_waivers.vlt`, slang's two in the Makefile).
- `make elab` reads the design into Yosys and fails on a latch, a combinational loop, or an undriven or multiply driven net.
- `make test` writes the vector files from the model and the unit references, and runs every test of `dv/tb/tests.list` from random initial state with assertions on, ending with `N passed, N failed`.
- `make coverage` merges the coverage of the passing tests and fails below 90 % of lines or branches, or on a cover point without hits that no known issue below names (exclusions in `dv/coverage/exclusions.tsv`).
- `make formal` runs the SymbiYosys proofs and cover tasks of `dv/formal/` at the proof size, except `chol_production`, which proves the Z file port rules of `hk_chol` at production size.
- `make mutants` runs the mutant table of `dv/mutants/` against its tests, and the equivalence proof of the row listed as equivalent.
- `make model` runs the 500-trial precision study of the bit-exact model.
- `make synth` synthesizes the production-size design with the OpenROAD flow and times it at the slow corner.
- `make gates` synthesizes the proof-size top at 16 and at two corrector channels and three units, runs each netlist in Icarus from unknown state against the model, takes the `make synth` netlist through reset and one register read, and runs the corrector stream on the RTL in Verilator as a reference.
- `make pnr` lays out every unit, checks the layouts and runs `make gates`.
- `make model`, `make synth`, `make gates` and `make pnr` are not part of CI.
- `make vectors` writes the vector files alone, and `make regs` writes the register header.

The implementation document describes the methods of `make synth`, `make
pnr` and `make gates`, and the verification document those of the other
targets.

## Measured results

| Figure | Target | Measured | Commit | Make target |
|---|---|---|---|---|
| peak match over 500 trials, two targets half a beamwidth apart, 20 dB SNR, loading 0.01 | peak indices equal and powers within 0.5 dB in 95 % | 500 of 500, worst 0.057 dB | a1c3c85 | `make test` (`top_accept`) |
| latency, last row beat to record WLAST, records held by a full ring left out | 4,600 cycles | 3,777 to 3,846 cycles, bound 3,974 | a1c3c85 | `make test` (`top_accept`, `top`) |
| request period, full queue, 64-cycle memory, four reads | 4,800 cycles | 3,630 cycles | a1c3c85 | `make test` (`top_accept`) |
| records bit-exact against the model | all | 500 trials and the directed set, also under random backpressure | a1c3c85 | `make test` (`top_accept`, `top`, `top_stress`) |
| image rejection after correction, 2^16-sample windows | 45 dB | 53.6 to 63.7 dB on 16 channels, 1.528 and 30 degrees and a sweep from -35 to 35 degrees in 5-degree steps | a1c3c85 | `make test` (`iqc_top`) |
| lane results against SoftFloat `mulAdd` where one product is zero | all match | 1,000,000 of 1,000,000 | a1c3c85 | `make test` (`cfma`) |
| reciprocal and rsqrt correctly rounded | all | 25,270,658 results, full significand sweeps of the reciprocal at one exponent and of rsqrt at two, subnormal inputs and results by directed and random operands | a1c3c85 | `make test` (`sfu`) |
| line and branch coverage over `rtl/`, after exclusions | 90 % each | 100 % of lines (2,663) and of branches (1,060), every unit at 100 %, three branches of them reached only from power-up state (see Known issues) | a1c3c85 | `make coverage` |
| cover points of the test plan hit | all | 28 of 28, fewest hits 6 (`SnapCalSubnormalToNormal`) | a1c3c85 | `make coverage` |
| whole-top proof at proof size, one record per push, push order, latency bound | proved | unbounded, k-induction depth 8 | a1c3c85 | `make formal` (`top_order`) |
| setup slack at 2,500 ps, slow corner, full design at production size | 0 ps or more | 363.5 ps after pre-placement buffering, 588.7 ps before it, 0 of 74,303 endpoints failing, 648,157 cells | a1c3c85 | `make synth` |
| netlists in Icarus from unknown state, records, stream beats and registers against the model | all | `two_stream`, `proof_requests`, `ctl_unit`, `production`, `spec_macros` and `regfile_macros` pass with no error (two-channel corrector stream through its first swap and 64 frames, 41,123 checks; `production` on the `make synth` netlist, a reset and a register read, 4 checks). `rtl_stream`, the 16-channel stream on the RTL in Verilator from five initial states, passes at d4eb729. `proof_stream` (16 channels) not run to the end (see Known issues) | a1c3c85, `ctl_unit` e1db7b6, `rtl_stream` d4eb729 | `make gates` |
| control outputs known from the first clock edge in reset, at gate level | known | known on every edge of the six runs above | a1c3c85, `ctl_unit` e1db7b6 | `make gates` |
| layouts routed, no router DRC violation, no negative setup, hold, recovery or removal slack at WC and BC | every design | met: all 10 designs laid out at the present flow configuration with no negative slack at either corner and no router violation, the least margin BC hold 4.5 ps (`hk_chol_subst`), see Layout per unit | 9881f2b | `make pnr` |
| time of `make lint elab test`, clean clone, 8 cores | 10 minutes | `make test` with the vectors 12.9 minutes (776 s) for the 42 tests of the list at 36e7d7c, with one unit layout on 3 of the cores alongside, lint and elaboration not timed alone. The list holds 62 tests, and `make test` alone has not been timed on them | 36e7d7c | `make test` |
| time of the whole CI command, clean clone, 8 cores | 30 minutes | not met: 34.1 minutes (2,043 s) on the CI machine at d9ed2c6 (62 tests, its core count not given); 22.9 minutes (1,373 s) with `CORES=8`, alone, at a1c3c85 (50 tests) | d9ed2c6, a1c3c85 | `.ci/run` (`make lint elab test coverage formal mutants`) |

## Layout per unit

The full design is far past the 40,000 cells at which layout goes unit by
unit, so `make pnr` lays out each unit alone from one configuration and SDC.
Units past about 50,000 cells are laid out at a reduced size, with fewer of
their identical slices (lanes, channels, subarray elements). `hk_snap` has
none and stays at production size, and `hk_chol` is laid out as its factor
part, its substitution part and the whole unit at the proof size. Each row
is read by `syn/pnr_check.py` from one complete run of `syn/run_pnr.sh`,
the layout step of `make pnr`, with the Makefile's defines at the commit given, and "present" says whether the
design's files are unchanged since then. The implementation document, under
Layout, gives the flow and the reason for each size.

| Design | Layout size | Cells | WC setup | WC hold | BC setup | BC hold | Recovery, removal (worst corner) | Router DRC | Commit | Present |
|---|---|---|---|---|---|---|---|---|---|---|
| `hk_ctl` | production | 23,893 | 224.0 ps | 63.9 ps | 348.0 ps | 13.8 ps | 980.9 ps, 29.0 ps | 0 | 9881f2b | yes |
| `hk_sfu` | production | 40,477 | 641.2 ps | 68.3 ps | 1,082.2 ps | 9.2 ps | 837.0 ps, 15.0 ps | 0 | 9881f2b | yes |
| `hk_spec` | production | 30,091 | 359.1 ps | 51.4 ps | 884.8 ps | 8.8 ps | 1,149.8 ps, 13.0 ps | 0 | 9881f2b | yes |
| `hk_snap` | production | 51,121 | 22.2 ps | 69.4 ps | 240.4 ps | 8.1 ps | 866.0 ps, 21.4 ps | 0 | 9881f2b | yes |
| `hk_iqc` | 2 of 16 channels | 21,097 | 19.4 ps | 70.2 ps | 215.0 ps | 12.5 ps | 1,075.4 ps, 14.3 ps | 0 | 9881f2b | yes |
| `hk_cfma` | 1 of 8 lanes | 30,065 | 283.0 ps | 84.5 ps | 920.0 ps | 13.2 ps | 1,275.9 ps, 24.6 ps | 0 | 9881f2b | yes |
| `hk_cov` | 8-element subarray | 36,135 | 36.3 ps | 55.7 ps | 217.8 ps | 11.8 ps | 789.8 ps, 19.3 ps | 0 | 9881f2b | yes |
| `hk_chol_factor` | 8-element subarray | 34,378 | 74.9 ps | 67.0 ps | 805.5 ps | 9.3 ps | 849.1 ps, 17.3 ps | 0 | 9881f2b | yes |
| `hk_chol_subst` | 4 of 8 chain slices, 64 angles | 33,224 | 723.5 ps | 57.8 ps | 1,114.3 ps | 4.5 ps | 915.5 ps, 15.2 ps | 0 | 9881f2b | yes |
| `hk_chol` | proof size | 26,431 | 291.5 ps | 58.3 ps | 919.6 ps | 10.8 ps | 873.3 ps, 27.1 ps | 0 | 9881f2b | yes |

## Known issues

Each line is a check that is not met or not built, with its reason. Times
and memory are of our 8-core, 23 GB build machine.

- Three rows of the mutant table (9, 11, 14) change a line whose text stands more than once in its file, so an edit above the line moves the fault to another place unless the row's line number is followed, because the table keeps only the line number and the text of each row.
- Mutant row 8 is caught by the assertion `SteerReadIsStep` and not by a change of the outputs of `hk_chol_subst`, because the step decode that it changes (`first`) is read by that assertion alone, while the steering read enable is a flop loaded from the decode of the next step (`first_d`).
- Corrected output after a coefficient swap is shown at gate level on two channels (`two_stream`) and not on 16, because the 16-channel stream `proof_stream` needs about 12 hours in Icarus beside two layouts (`make gates`, 27 minutes for its first 10,000 of 275,133 cycles), it has not been timed alone, and no run has finished.
- Paths between units are timed only before placement by `make synth`, because the units are laid out alone.
- `hk_chol_subst` is simulated at its layout size alone (`chol_subst`), because `hk_chol_factor` does not build with four lanes at a 16-element subarray.
- The `default` arms of the state decoders of `hk_cov`, `hk_sfu_round` and `hk_sfu_solver` count as covered only from Verilator's evaluation of the power-up state at time zero, because no state reaches them after reset (verification document, What is counted).
- Functions with an `if` arm that ends in `return` are measured by coverage in part only, because Verilator 5.052 does not count such an arm and often puts no counter on the rest of the function. They are the conversions `hk_f32_to_f16` and `hk_f16_to_f32` of `hk_pkg`, `saturate` of `hk_iqc`, `split_remainder` and `remainder_value` of `hk_chol_factor` and `jam_shift` of `hk_sfu_solver`, whose ten such arms are `uncounted` exclusions in `dv/coverage/exclusions.tsv`.
- The solver's check of a nonfinite `rsqrt(D)` is excluded from coverage as forced, because 16-bit samples cannot reach it once D has passed its finite and positive check.
- The whole-top cover task `top_order_deep_cover` does not reach a record being written, because at its depth of 420 cycles each step of the SMT solver takes more than a minute and the task stops at the 900 s limit of `make formal` (marked known in its file). The task must still reach the two-rows and last-denominator covers, which its file names and `make formal` checks in the log, so the harness is shown to allow every step up to the last denominator of a request and not its record. In one trial run of the task's file with the skip moved to step 394, beside two layouts and other proofs under a 25-minute limit, the solver reached `CoverRecordReady` at step 394 after 18 minutes and not `CoverRecordWritten`; that run is not part of `make formal`.
- A reset in mid-operation is checked by the testbenches alone, because every proof applies reset in the first cycle only, `chol_production` at production size and the others at the proof size (verification document, Not proved).
- `ReadNotWritten` of the RAMs of `hk_chol` (factor store and Z files) is proved at the proof and production sizes and not at the layout sizes of its parts (`hk_chol_factor` with an 8-element subarray, `hk_chol_subst` with four lanes and 64 angles), and that of the corrector's sum store at 16 channels and not at the two of the `hk_iqc` layout, because no proof is built with the layout defines. At those sizes the wrapper's own assertion checks it in simulation (`chol_sub8`, `chol_subst`, `iqc_two`).
- The whole-top proof `top_order` runs at the proof size only, with the corrector (`hk_iqc`, `hk_sfu_solver`) and the arithmetic cut, so it proves the order, count and time of records and not their values or the corrector, because it is a proof of control, which no cut value reaches (verification document, Whole-top proof). Record values are checked against the model in simulation, and the corrector's swap rule by its own proof `iqc_swap`.
- That a lane result depends only on its own operation is shown by simulation and not proved, because a bounded comparison of two lanes did not finish in ten minutes.
- Below a diagonal loading of about 0.0005 the request of a single noiseless tone overflows the clamped binary16 factor and returns NaN denominators and no peaks, and in the two-target trials at a loading of 0.0001 the hit rate falls to 490 of 500, because the factor of a nearly singular covariance leaves the binary16 range (verification document, Precision study, the trials from `dv/model/precision.py --lam`, not from a make target).
- Six terms of the Latency bound (calibration, forward-backward, column, special-function, spectrum and write cycles) and the lane drains after the last covariance and substitution issue are read from the design's package by the benches, because the specification names those terms without a figure (the benches check only that each drain is at least the six lane stages), and the unit benches `tb_ctl` and `tb_snap` take the queue depth and the reads outstanding from the package, because only the top-level benches hold the required figures.
- The corrector race tests `iqc_top_race` and `top_rule_reject_pair` take the cycle of the solve from `irq_o`, because the specification bounds the solve to 8,192 cycles without fixing its cycle ahead, and these benches do not read `IQC_STATUS` in every cycle to find it, so they do not hold a cycle-exact expectation of their own. `iqc_top_race` checks that cycle against the first `IQC_WINDOWS` read that shows the second window, so a design in which `irq_o`, the register it reports and `IQC_WINDOWS` were all late by the same cycle would pass it. `top_rule_reject_pair` reads only the reject registers around the solve, so a design in which `irq_o` and the register it reports were late by the same cycle would pass it. `top_rule_solver_busy` and `top_rule_solved_clear` take that cycle from their `IQC_STATUS` reads instead, as the interface document defines it (Interrupts), and check `irq_o` and the other registers against it, so such a design would fail them, and `top_registers` times the swap, the sequence error and the discard from their sample on the ADC ports.
- Some top-level checks are thinner than their rule: `top_sfu_share` aims its requests at the first of its two solves only, because the start of the second follows from the stream, and the second overlaps 3 Cholesky issues and no spectrum issue; `top_ring_counters` takes only a 2^15-record ring across the 2^16 record count; `top_ring_rd_race` holds a record for 2,000 cycles, not without end; `top_queue_race` does not compare `PUSH_ERR` bit 1 after a push with no address staged, because the interface does not say whether the kept `REQ_ADDR` counts as misaligned then; the cut of equal denominators at the fourth peak is not checked at the top level, because the proof-size top has 8 angles and no production-size program makes that case; and the counters of the corrector are not taken past 2^32 in any test.
- The peak rule of the specification (Spectrum and peaks) also makes the first angle of a plateau on a falling slope a peak, while its summary sentence names flat minima only. The model and the design follow the rule, and `top_rule_peak_ties` checks it.
- The directed tie cases of `top_rule_peak_ties` are written in `dv/tb/gen_top_vectors.py` (`TIE_CASES`) and not in `dv/tests/cases/`.
- A write response later than 64 cycles after WLAST breaks the specification's Latency bound, because the result writer has one record in flight.
- The whole CI command takes longer than its half-hour aim (34.1 minutes at d9ed2c6 on the CI machine), because `make formal`, whose cover task `top_order_deep_cover` runs to its 900 s limit, starts only after `make test`, whose longest path (the production-size build and `iqc_top_w18`) takes about 13 minutes. Running the proofs beside the tests would save an estimated 14 minutes (not measured), but would run up to twice `CORES` processes at once, so the targets still run one after another. A run on the CI machine at fd3fa0e took 45.7 minutes (2,742 s) and failed `make formal`, because `chol_timing_cover` and `spec_timing_deep_cover` stopped at the 900 s limit. Both now start checking at the earliest step of their deepest cover and write traces by simulation (verification document, Cover tasks), and in a full run of the CI command at 7862b74 on our build machine with `CORES=6`, beside a layout, they took 268 s and 36 s, `make formal` passed, and the whole command passed in 66.5 minutes; they have not been timed on the CI machine since.
- `make lint elab test` takes longer than its ten-minute aim, because `iqc_top_w18` alone runs for about ten minutes and its 2^18-frame window cannot be split, and `top_ring_counters` runs for about nine minutes, since no register presets the record count and all 65,552 requests of its 2^16 crossing run at the proof size.
- Fewer comments of `rtl/` than the three quarters that the house style asks for are bare labels, because the rest explain hazards, schedules and timing choices.
- The leading-zero count is written in nine places (`hk_cfma_lzc`, loops in `hk_cov_fadd`, `hk_cov_fmul`, `hk_cov_fb`, `hk_chol_factor`, `hk_spec` and the binary16 conversion of `hk_pkg`, a tree in `hk_snap_cal`, a function in `hk_sfu_recip`) and binary16 class tests are repeated outside `hk_pkg`, because sharing them changes units whose layout runs are of the present RTL.
- Some names in `rtl/` break the house style (a local enum and two local packed structs in `hk_chol_factor` and `hk_snap_cal`, three local packed structs of checker code in `hk_chol` (`ghost_issue_t`) and `hk_chol_chains` (`ghost_tag_t`, `ghost_entry_t`), `exp_t` declared again in four files, flops named as ports without `_q` in `hk_cfma_real` and `hk_fp_round`, the abbreviation `cnt_q`, register fields and widths written as bare literals in `hk_ctl_regs` and `hk_ctl_writer` (the `WLOG`, `lambda` and `RING_LOG` fields, read-back concatenations, 16-bit record counts), the `IRQ_STATUS`, `IRQ_ENABLE` and `PUSH_ERR` bit positions as local parameters instead of packed structs of the package, `RESP_OKAY` and `BURST_INCR` declared again in `hk_ctl_writer` and `hk_snap_reader`, and the local type `record_beats_t`), because renaming them changes units whose layout runs are of the present RTL.
- No assertion bounds the corrector solver to its 8,192-cycle guard, and `hk_iqc_moments` does not assert that it starts a solve only while the solver is idle (the solver asserts it), because adding them changes units whose layout rows are of the present RTL.
