# Sunfish-DSSS

Sunfish-DSSS is a burst-mode direct-sequence spread-spectrum receiver for
DBPSK and DQPSK at up to 250 Mcps, written in SystemVerilog. One instance is
one receive channel. It takes complex baseband samples at two samples per chip,
acquires the burst with a 1,024-chip, 16-bin parallel search, tracks it with a
rake of four fingers on feed-forward interpolated timing, and delivers 6-bit
soft decisions and a burst report on a 64-bit AXI4-Stream. Software configures
it over APB4. The block runs on one clock, 533 MHz in the ASAP7 reference flow.

```
 samples ──► snf_frontend ──┬──► snf_interp ──► snf_finger x4 ──► snf_symbol ──► snf_burst ──► snf_out ──► AXI4-Stream
 (12-bit I/Q) DC, AGC, NCO,  │    history,        E/P/L corr,       despread,       UW, length,    FIFO
              33-tap RRC     │    Farrow x12,     DLL, lock         MRC, CORDIC,    report
                  ▲          │    timing NCO x4       ▲             symbol timing
                  │          └──► snf_acq ◄──── snf_code (5 generators)
                  │               MF, FFT, RAM,       ▲
                  │               peaks               │
            snf_carrier ◄──── snf_dwell (search, verify, hand-off, lock, path search)
            FLL + AFC

 APB4 ◄──► snf_regs (shadow configuration, interrupts, statistics) ──► every unit
```

## Features

- DC removal, digital AGC with power estimate, carrier de-rotation NCO and a
  programmable 33-tap root-raised-cosine chip filter, one sample per cycle.
- Gold pair of two LFSRs up to degree 24, or a stored code of up to 4,096
  chips, with any code period up to 2^24 - 1 chips and 4 to 65,536 chips per
  symbol. Five generators with copy, slew and a jump engine.
- 1,024-chip matched filter at half-chip spacing in 16 segments, a pipelined
  16-point FFT per sample, noncoherent accumulation over up to 512 dwells in
  SRAM, and an 8-entry peak list. Periodic and triggered search, code-rate
  slip, verification runs.
- Dwell tree of up to 8 levels, hand-off, lock and reacquisition, and a path
  search that assigns the other three fingers.
- Cubic Farrow interpolation at 1/64 chip for early, prompt and late of every
  finger, timing NCOs that absorb 200 ppm, two discriminators and a
  second-order DLL.
- Symbol timing by 16 hypotheses and a mid-symbol transition loop, complex
  despreading, differential maximal-ratio combining, 12-stage CORDIC and soft
  decisions.
- FLL pull-in and a fourth-power AFC.
- Unique word, burst length, time stamp, SNR and frequency estimates in a
  5-word report. A 1,024-word output FIFO that reserves report room, counts
  overflow and accounts for every burst.
- APB4 registers with shadow configuration applied at burst boundaries,
  interrupts and statistics. The C register header is `sw/include/snf_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | the design, one module per file, file list `rtl/snf.f` |
| `dv/unit/` | unit benches and their test lists |
| `dv/top/` | top-level testbench (transmitter, channel, quantizer, APB host, AXI4-Stream sink, scoreboard) and target scripts |
| `dv/model/` | reference model in Python (fixed-point and floating-point modes) and its checkers |
| `dv/mutants/` | mutation table, draw script and runner |
| `doc/` | specification and user guide in reStructuredText; the ports and registers are in `doc/interface.rst` |
| `syn/` | elaboration check, OpenROAD flow configuration and constraints |
| `sw/include/` | register header |

## Building and testing

You need Verilator 5, slang, Yosys with `read_slang`, Verible, Python 3.11
with NumPy and SciPy, and for `make synth` the OpenROAD flow scripts with the
ASAP7 platform. CI runs `bash .ci/run`, which installs the Python packages and
runs `make lint`, `make elab` and `make test`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test on fixed seeds, assertions on, random initial state |
| `make mutants` | the mutation table against its tests |
| `make synth [DESIGN=unit]` | synthesis and post-synthesis timing in the ASAP7 flow |
| `make pnr DESIGN=unit` | place and route of one unit |

`make test` closes with a line `N passed, M failed`. Tests listed in
`dv/known_failing.list` still run, and their failures are shown but do not
fail the run.

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
