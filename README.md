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

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and eqy,
Verible, Python 3.11 with NumPy and SciPy, and for `make synth` the OpenROAD
flow scripts with the ASAP7 platform. The test command is `make test`. CI runs
`bash .ci/run`, which installs the Python packages and runs `make lint`,
`make elab`, `make test`, `make formal`, `make coverage` and `make mutants`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the shipped build |
| `make elab` | Yosys elaboration, fails on a latch, loop, undriven or multiply driven net |
| `make test` | every unit and top-level test on fixed seeds, assertions on, random initial state |
| `make formal` | SymbiYosys proofs of the FIFO, stream buffer, register rules, jump bound and bank access |
| `make coverage` | line and branch coverage of `rtl/` from the unit benches, covergroup bins from the random `tb_top` seeds |
| `make regress` | 200 random `tb_top` seeds, outside CI |
| `make mutants` | the mutation table against its tests |
| `make target-ber`, `target-acq`, `target-rake`, `target-dll` | the performance target runs, outside CI |
| `make synth [DESIGN=unit]` | synthesis and post-synthesis timing in the ASAP7 flow |
| `make pnr DESIGN=unit` | place and route of one unit |

`make test` closes with a line `N passed, M failed`. Tests listed in
`dv/known_failing.list` still run, and their failures are shown but do not
fail the run.

## Measured results

Each figure was measured by the make target named beside it, on the code of
this repository. A target that has not been run says so.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| DQPSK BER at SF 16, 100 ppm, at ideal Eb/N0 + 1.5 dB (10.70 dB) | at most 1e-3 over 200,000 bits | 1.1e-4 (22 errors in 200,000 bits), every burst reported | `make target-ber` |
| Rake gain, two equal paths 3 chips apart | at least 2 dB at BER 1e-3 | 0.0 dB, not met (the second path gets no finger) | `make target-rake` |
| Acquisition Pd 0.9 at 1e-4 false alarms per cell | within 1.0 dB of the floating-point model | not run | `make target-acq` |
| DLL S-curve | within 2% of the model, zero within 1/64 chip | zero crossing within 1/64 chip, shape 16.8% (power) and 23.3% (dot product) off, not met | `top_dll_scurve_power`, `top_dll_scurve_dot` in `make test`; `make target-dll` not run |
| Matched filter, FFT, accumulator and CORDIC | equal to the model's fixed-point mode | bit-exact in every `acq_*` and `cordic*` test | `make test` |
| Tests | every test passes | 152 of 162 pass in the last full run, the 10 known failures are listed below; of the 20 random seeds added since, 4 pass and 16 are known failures (run with `python3 dv/run_tests.py -k top_random_`) | `make test` |
| Random regression | every seed passes | 27 of 200 seeds pass, run before the last two changes to the random test's checks | `make regress` |
| Line and branch coverage of `rtl/` | 90% | line 97.8%, branch 95.9% (unit benches); cover property `c_gain_min` never hit | `make coverage` |
| Test plan covergroup bins | 90% | 91 of 101 (90.1%) from the 20 random seeds, 10 bins missed | `make coverage` |
| Formal proofs | every job passes | 5 of 5 (3 unbounded, `snf_out` bounded at depth 20, `snf_acq_accum` at depth 16) | `make formal` |
| Mutants | 30 drawn, every one killed or waived | 22 drawn so far: 20 killed, 2 waived | `make mutants` |

Post-synthesis timing at the ASAP7 slow corner (1,876 ps clock, ideal clock,
no wire load, input and output delays of 20% of the period on every port), one
unit at a time with `make synth DESIGN=<unit>`:

| Unit | Worst slack (ps) | Cells |
|---|---|---|
| `snf_frontend` | +193.8 | 78,005 |
| `snf_interp` | +43.3 | 122,635 |
| `snf_code` | +272.9 | 40,357 |
| `snf_acq` | +272.0 | 323,094 and 8 RAM macros |
| `snf_dwell` | +118.5 | 18,731 |
| `snf_finger` (one of four) | +163.3 | 33,786 |
| `snf_carrier` | +381.4 | 8,724 |
| `snf_symbol` | +25.9 | 186,408 and 2 RAM macros |
| `snf_burst` | +424.3 | 93,527 |
| `snf_regs` | +492.2 | 13,760 |
| `snf_out` | +974.9 | 19,538 and 8 RAM macros |

`snf_dwell`, `snf_burst` and `snf_regs` were synthesized before their last
RTL changes in this revision, so their figures are from the earlier code. The
other units were synthesized from the RTL as it stands. The whole top level
(`make synth`) and place and route (`make pnr`) of the units have not been run
to completion. The design is far above the 40,000 cells at which the flow is
to be run unit by unit, so `make pnr` takes one unit at a time.

## Known issues

Each line is a failing test, a missed target or a feature not yet built,
with its reason. The failing tests are also in `dv/known_failing.list`, so
they run in `make test` without failing it.

- `top_timing_sf1000`: at a chip SNR of -6 dB the fingers do not stay locked.
  The default `LOCK.THRESH` (0x0030, 19 % of the AGC target power) leaves
  almost no margin below the prompt power per chip of a 64-chip dump at -6 dB
  (about 21 % before timing and transition losses). Channel control then moves
  between TRACK and REACQ and changes the main finger during the unique-word
  search, and the unique word is missed. The burst then waits for a timeout,
  but `REACQ.TIMEOUT` (64 symbols, 128,000 samples) and `UW.TIMEOUT` (256
  symbols) are both longer than the rest of the test, so no burst is reported.
  At -3 dB both bursts are found, but `lead_chips=31` puts the boundary 31
  chips from the nearest hypothesis and the symbol timing loop moves about one
  chip every five symbols (`STL_LIMIT` 1 and three symbols blanked after each
  step), so after 16 data symbols the frame, and the time stamp taken from it,
  is still 16 to 19 chips off (32 and 38 samples). By calculation the
  mid-symbol timing error at -6 dB and SF 1,000 is about 22 chips rms per
  transition, so a time stamp within 2 samples from 16 data symbols needs
  another timing estimator.
- `top_sf65536`: at -15 dB chip SNR the prompt power per chip is about 5 % of
  the AGC target, so no lock test can pass and the fingers lose lock 4,277
  samples after the hand-off. The channel stays mostly in REACQ with three
  main-finger changes, and the unique word (two DBPSK symbols) matches by
  chance at a hypothesis 37,851 chips after the true boundary, which the time
  stamp then reports (75,746 samples off). The FLL cannot pull the residual
  frequency of half a Doppler bin down to what a 65,536-chip symbol needs
  (review case R-2). Even with the right hypothesis, the hypotheses are 4,096
  chips apart and three data symbols of one-chip timing steps cannot bring the
  stamp within 2 samples.
- The burst report's fine timing is counted from the next whole sample after
  the centre of data symbol 0's first chip, while the time stamp is rounded to
  the nearest sample. When the stamp is rounded down, the rule of the
  interface (the centre lies at the time stamp less the fine timing divided by
  32) gives a point one sample early.
- `top_preamble_256`: with a 256-chip preamble the first burst is now
  received, but a later burst is missed and the time stamps are off.
- `top_preamble_formula`: a burst whose preamble meets the formula gets no
  hand-off. Each new search round in `snf_acq` takes the long start of 576
  samples, so rounds are slower than the formula assumes and do not tile the
  code period.
- `top_sf4_rate1_two_paths` and the rake target: in path mode `snf_acq`
  correlates only the first SF chips of the reference, so at SF 4 the path
  search sees noise and the second path gets no finger. The rake gain target
  (2 dB) is not met. At SF 16 (`top_paths_merge_split`) the second path does
  get a finger.
- `top_dll_scurve_power`, `top_dll_scurve_dot`: the S-curve shape is 16.8%
  and 23.3% of its peak away from the model's (target 2%). The zero crossing
  is within 1/64 chip. The cause is not found.
- The acquisition target run (`make target-acq`, 1,000 bursts per point) and
  `make target-dll` have not been run.
- Mutants: 22 of the 30 rows are drawn. The shares of `snf_symbol`,
  `snf_dwell` and `snf_burst` (8 rows) are not drawn yet because their RTL
  changed in this revision. M02 is waived with an eqy proof and M20 with a
  reason (an equivalent fault eqy cannot show).
- Formal: `snf_out` and `snf_acq_accum` are bounded proofs (depths 20 and 16).
  Faults planted in copies of three of the proved units came back as
  undecided rather than as counterexamples, which the target counts as a
  failure but which shows the proofs are weak at finding faults.
- Random seeds (`top_random_s1` to `top_random_s20` in `make test`, seeds 1 to
  200 in `make regress`): 16 of the 20 and 173 of the 200 fail. By their first
  failure: the time stamp of data symbol 0 is more than 2 samples off, by an
  amount that grows with SF (2.2 samples at SF 32 to 22,280 at SF 65,536), in
  102 seeds (`top_random_s4`, `s5`, `s9` to `s13`, `s16`, `s17`, `s19`,
  `s20`); the code phase of data symbol 0 is one chip off in 7; bursts are
  lost well above the operating point in 47 (`top_random_s3`, `s15`),
  among them every triggered search with L of 2 or more on a long code,
  whose verify runs cannot see the fixed reference again; the frequency word
  is more than half a bin off in 2; SF 65,536 (`top_random_s1`) and a
  preamble of exactly the formula's length (`top_random_s6`, `s14`) fail as in
  the directed tests.
- After a burst whose unique word and data are shorter than the matched
  filter, triggered search hands off again on the burst's own preamble, which
  is still in the filter, and with a short unique word reports a false
  complete burst (`top_random_s13`). The specification does not say whether a
  search run may use samples from before a burst end.
- Line and branch coverage comes from the unit benches only, because with line
  coverage the top-level bench takes over 20 minutes to compile. `make
  coverage` builds `tb_top` with user coverage for the covergroups of the
  random test, which adds about 12 minutes to the target (8 of them the build
  of `tb_top`), not the few minutes aimed at. The directed top-level tests are
  not in the coverage run, so their test plan rows are reported as not run,
  and the AGC's minimum-gain cover property is never hit.
- Path-mode symbol anchoring in `snf_acq` is not built. A verify run whose
  reference must be reloaded (the long start) would be placed 560 samples
  off. New path fingers start at the nominal chip rate.
- `make synth` of the whole top level and `make pnr` of each unit have not
  been run to completion. `snf_interp` (+43 ps) and `snf_symbol` (+26 ps) have
  little margin before placement.
- The FLL loop gain varies by up to 8 times with the dump amplitude, and an
  `AGC_SHIFT` of 0 or 1 can make the AGC unstable.
- No package named in the requirements was unavailable, so none was
  replaced.
