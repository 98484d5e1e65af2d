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
| `dv/mutants/` | mutant table and waivers |
| `doc/` | specification, interface, microarchitecture, verification, review |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/` | C register header, generated from `doc/interface.rst` |

## Running

The checks need Verilator 5, slang, Yosys with `read_slang`, Python 3 with
NumPy and `softfloatpy`. The test command is

```
make lint elab test
```

`make model` runs the 500-trial precision study of the bit-exact model and
`make synth` synthesizes and times the production-size design with the
OpenROAD flow. `make mutants` runs the mutant table.

## Measured results

Measured results are filled in from the runs named below.

## Known issues
