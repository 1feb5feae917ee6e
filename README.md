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
  SRAM, and an 8-entry peak list. Periodic search in rounds that follow each
  other with no gap, triggered search, code-rate slip, and verification runs
  queued behind the running round.
- Dwell tree of up to 8 levels, hand-off, lock and reacquisition, and a path
  search against one symbol of the main path that assigns the other three
  fingers at the main finger's chip rate.
- Cubic Farrow interpolation at 1/64 chip for early, prompt and late of every
  finger, timing NCOs that absorb 200 ppm, two discriminators and a
  second-order DLL.
- Symbol timing by 16 hypotheses, a fine boundary search and a mid-symbol
  transition loop, complex
  despreading, differential maximal-ratio combining, 12-stage CORDIC and soft
  decisions.
- FLL pull-in with an angle discriminator and a coherent length that steps up
  as the loop converges, and a fourth-power AFC.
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
| `make formal` | SymbiYosys proofs of the FIFO, stream buffer, output data path, register rules, jump bound and bank access |
| `make formal-faults` | every formal job against its planted faults, outside CI |
| `make coverage` | line and branch coverage of `rtl/` from the unit benches, covergroup bins from the random `tb_top` seeds |
| `make regress` | 200 random `tb_top` seeds, outside CI |
| `make mutants` | the mutation table against its tests |
| `make target-ber`, `target-acq`, `target-rake`, `target-dll`, `target-long-sf` | the performance target runs, outside CI |
| `make synth [DESIGN=unit]` | synthesis and post-synthesis timing in the ASAP7 flow |
| `make pnr DESIGN=unit` | place and route of one unit |
| `make netlist` | the synthesized `snf_top` netlist in Icarus, started from X, outside CI |

`make test` closes with a line `N passed, M failed`. Tests listed in
`dv/known_failing.list` still run, and their failures are shown but do not
fail the run.

## Measured results

Each figure was measured by the make target named beside it. Where a figure
comes from an earlier commit than the code of this repository, the commit is
named, and a target that has not been run says so.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| DQPSK BER at SF 16, 100 ppm, at ideal Eb/N0 + 1.5 dB (10.70 dB) | at most 1e-3 over 200,000 bits | not met as run: 1.1e-4 (20 errors in 186,000 bits, 95% 6.9e-5 to 1.7e-4), but 7 of 100 bursts were not matched (data symbol 0 one chip off, the timing loop walk in the known issues), so fewer than 200,000 bits were scored; commit `22a729d` | `make target-ber` |
| Acquisition Pd at 1e-4 false alarms per cell, model SNR + 1.0 dB | Pd at least 0.9 | met at every point, in full with no run stopped: bin centre 0.905 (924 of 1,021 bursts, 95% 0.885 to 0.921) at -17.35 dB chip SNR, bin edge 0.937 (948 of 1,012) at -13.43 dB, bin edge with a quarter-chip timing error 0.961 (1,021 of 1,062) at -12.46 dB; RTL of commit `a829c9f`, before the centred peak of equal cells, the hold-back after a burst end and the multi-symbol path runs | `make target-acq` |
| False alarms per cell on noise only, threshold 0x0936 | 1e-4 | 8.96e-5 (915 crossings in 10,207,232 cells, 95% 8.40e-5 to 9.56e-5), commit `a829c9f` | `make target-acq` |
| Rake gain, two equal paths 3 chips apart | at least 2 dB at BER 1e-3 | not met: one finger reaches BER 1e-3 at 11.21 dB per path, the rake only 1.34e-3 at 10.0 dB, the top of its grid, so the script gives no figure and the gain is below 1.2 dB; commit `44d87f2` | `make target-rake` |
| DLL S-curve | within 2% of the model, zero within 1/64 chip | power discriminator 0.51% of the peak off the model, zero crossing +0.0007 chip; dot product 0.62%, +0.0006 chip; `MAG_SHIFT` 12 so that the noise-free acquisition peak does not saturate | `make target-dll` |
| Long SF, 65,536-chip preamble, bin edge, 100 ppm | lowest chip SNR with bursts received, at SF 4,096, 16,384 and 65,536 | no burst counted as received at any SNR tried, because every time stamp is off; the carrier is within 1/8 cycle per symbol for 5 of 5 bursts from -13 dB at SF 4,096 and from -11 dB at SF 16,384, and for 1 of 5 at SF 65,536 | `make target-long-sf` |
| Matched filter, FFT, accumulator and CORDIC | equal to the model's fixed-point mode | bit-exact in every `acq_*` and `cordic*` test | `make test` |
| Tests | every test passes | 223 of 254 pass and the other 31 are the known failures listed below, in the run of `.ci/run` on commit `c330fc8`; `symbol_sf16_noisy_steady`, `top_random_s107` and `top_random_s163`, added after that run, fail as listed | `make test` |
| Random regression | every seed passes | 65 of 200 seeds pass on commit `69cfd7e` (27 on an earlier commit); of the 135 failing seeds, by first failure: 70 time stamp more than 2 samples off, 24 code phase of data symbol 0 one chip off, 22 bursts missed, 3 frequency word, 2 stopped on an assertion of the fine timing search; seeds 1 to 20, 107 and 163 run in `make test` | `make regress` |
| Line and branch coverage of `rtl/` | 90% | line 97.5%, branch 95.9% (unit benches), in the same run | `make coverage` |
| Test plan covergroup bins | 90% | 91 of 101 (90.1%) from the 20 random seeds, in the same run; the directed tests' test plan rows are reported as not run | `make coverage` |
| Formal proofs | every job decides | 6 of 6: `snf_out_axis`, `snf_code_jump` and `snf_acq_accum` unbounded (PDR), `snf_regs` by k-induction at depth 8, `snf_out` bounded at 20 cycles, `snf_out_data` bounded at 14 cycles | `make formal` |
| Planted formal faults | every fault found | 10 of 10 found as counterexamples | `make formal-faults` |
| Mutants | 30 drawn, every one killed, proved equivalent or waived (at most two) | 30 drawn: 27 killed, M02 proved equivalent by eqy, M20 and M29 waived with their reasons, in the same run | `make mutants` |
| Whole-top synthesis at the slow corner, 1,876 ps | no negative slack | -86.6 ps worst slack (TNS -1,045.1 ps), 985,993 cells and 19 RAM macros, RTL of commit `a92abdc` | `make synth` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | `snf_farrow` (one of the twelve interpolators of `snf_interp`) met all of these at its second attempt, RTL of commit `92c5e7f` (setup +535.1 ps WC, hold +20.5 ps BC, 0 of 7,822 nets unrouted, 0 DRC); `snf_carrier` at full size met all of these with the earlier port constraints (setup +316.1 ps WC, hold +14.7 ps BC); `snf_regs` second attempt not finished at this revision; `snf_dwell` stopped in clock tree synthesis at its first attempt with hold at -114.7 ps, not met, second attempt not run; no other unit laid out | `make pnr DESIGN=<unit>` |
| Netlist test | passes, every control output known after reset from X | passes in Icarus (82 checks) on the `a92abdc` netlist | `make netlist` |

Post-synthesis timing of each unit alone at the ASAP7 slow corner (1,876 ps
clock, ideal clock, no wire load, input and output delays of 20% of the period
on every port), with `make synth DESIGN=<unit>`, from earlier revisions of the
RTL. The acquisition, channel control, burst and carrier units changed since,
and their figures were not taken again. The `snf_symbol` figure is from the RTL
with the fine timing search, before its walk got the 1/8-segment edge margin
(two small subtractions in their own stages).

| Unit | Worst slack (ps) | Cells |
|---|---|---|
| `snf_frontend` | +193.8 | 78,005 |
| `snf_interp` | +43.3 | 122,635 |
| `snf_code` | +272.9 | 40,357 |
| `snf_acq` | +272.0 | 323,094 and 8 RAM macros |
| `snf_dwell` | +118.5 | 18,731 |
| `snf_finger` (one of four) | +163.3 | 33,786 |
| `snf_carrier` | +381.4 | 8,724 |
| `snf_symbol` | +162.4 | 228,931 and 2 RAM macros |
| `snf_burst` | +424.3 | 93,527 |
| `snf_regs` | +492.2 | 13,760 |
| `snf_out` | +974.9 | 19,538 and 8 RAM macros |

A unit of up to 40,000 cells is laid out whole with `make pnr DESIGN=<unit>`.
The units have no size parameters, because their sizes are constants of
`snf_pkg`, so a unit above 40,000 cells cannot be laid out at a reduced size
without an RTL change. It is split instead, and its submodules are laid out
one at a time. `snf_interp` (122,635 cells) is split into its twelve Farrow
interpolators (`snf_farrow`), and one `snf_farrow` has been laid out.
`snf_code`, `snf_frontend`, `snf_burst`, `snf_symbol` and `snf_acq` are also
above the limit, and none of their submodules has been laid out, for lack of
time.
Details are in `doc/implementation.rst`.

## Known issues

Each line is a failing test, a missed target or a feature not yet built,
with its reason. The failing tests are also in `dv/known_failing.list`, so
they run in `make test` without failing it.

Time stamps and symbol timing:
- The symbol unit now places the alignment with a fine timing search
  (`doc/units/symbol.rst`, Fine timing), and the unit tests find the true
  boundary at SF 100 to 65,536. At the top level the report's time stamp of
  data symbol 0 is still more than 2 samples off, or the code phase one chip
  off, in `top_random_s4`, `s5`, `s8`, `s10`, `s11`, `s12`, `s14`,
  `s16`, `s18`, `s20`, `top_path_sf1000_d3`, `top_path_sf1000_d31` and
  `top_timing_sf1000` (burst 0). `top_path_sf1000_d17` passes, at the edge
  (2.00 samples on one build before the merge). `top_random_s3` (SF 256),
  which passed before, fails since the hold-back after a burst end, the
  multi-symbol path runs and the fine timing search were merged, with its
  stamp 4.38 samples off. Its alignment is on the right chip, and the
  symbol timing loop then walks on noise over three chips either way (see
  below). At SF 1,000 and
  -6 dB chip SNR the measurements of single transitions spread by several
  chips, so the estimate is about one chip off (2.00 to 3.00 samples). Seeds
  with strong echoes on short codes (`s5`, `s11`) are further off, `s11`
  more than before (10.76 samples for 2.2) and `s5` burst 1 by 13,566
  samples. Most of the other errors shrank (for example `top_path_sf1000_d3`
  from 72 to 3.00 samples, `s16` from 168 to 8.46, `s18` from 60 to 3.28) but
  not below the 2-sample limit.
- `top_sf65536` (12,569 samples off) and `top_random_s1` (13,165) at
  SF 65,536 are still far off with the fine timing. They are not analysed
  further. `make target-long-sf` has not been rerun with the fine timing.
- `top_random_s17` (SF 4,761) now fails first on a burst without a report
  of its own, not on its time stamp.
- The symbol timing loop steps on noise. At the reset `stl_shift` of 4 its
  phase noise is close to the half-chip step threshold at low symbol SNR, so
  it walks a boundary that the alignment found exactly, and the time stamp
  and code phase follow the frame at the last data symbol. In
  `top_ber_short` (SF 16, chip SNR 1.67 dB) burst 1 is aligned on the right
  chip, the loop takes nine one-chip steps, and the last one, at data symbol
  485, leaves code phase 770 for 771 and the stamp 1.94 samples off. The
  same walk ends one chip off in `top_random_s9` (SF 32, burst 1),
  `top_path_sf64_d17` and `top_path_sf64_d31`, and two chips off in
  `top_random_s3` (SF 256, chip SNR -2.59 dB), where the loop steps dozens of
  times. `symbol_sf16_noisy_steady`
  shows it at unit level, with 18 and 24 steps in two bursts of 1,000
  symbols. The stamp and code phase bookkeeping follows every step
  correctly. A fix needs a quieter loop and has not been made. A larger
  `stl_shift` alone is not enough, because it slows the pull-in of a real
  error: with a reset value of 6 in a trial build, `top_ber_short`,
  `top_random_s9` and `top_path_sf64_d17` passed and `top_path_sf1000_d17`
  failed with its stamp 4.00 samples off.
- `top_timing_sf1000`: burst 1 is now delivered with its stamp 0.00 samples
  off. Burst 0 is aligned one chip early at -6 dB chip SNR (code phase 777
  for 778, stamp 2.00 samples off), and the symbol timing loop gets no update
  in its 16 data symbols that could correct it.
- With a carrier turn of 900/4096 per symbol at SF 1,000 and noise equal to
  the chip amplitude, the symbol timing loop walks the boundary 18 chips
  away within 30 data symbols after the fine timing had found it exactly.
  `symbol_fine_sf1000_drift` runs with the loop off for that reason.
- At SF 65,536 three of five bursts keep a carrier error of 0.13 to 0.15
  cycle per symbol at -9 dB, which points to a bias of unknown cause. Each
  change of main finger drops the FLL's coherent sum, and a dump that holds a
  data transition gives a full-size FLL step.
- The burst report's fine timing is counted from the next whole sample after
  the centre of data symbol 0's first chip, while the time stamp is rounded to
  the nearest sample. When the stamp is rounded down, the rule of the
  interface gives a point one sample early.
- At SF 4, when the symbol timing loop steps one chip onto a finger's start
  chip, that finger drops out for three data symbols and the output latency
  grows from 31 to 38 cycles, against the symbol unit's rule that no symbol
  is lost in a step (`symbol_sf4_step_on_start`).

Acquisition and path search:
- Path search sums 2 to 32 symbols of a one-symbol reference
  noncoherently, with a threshold that falls as more symbols are summed
  (Symbols of a path run, in the channel control guide). At SF 4 a run of 32
  symbols finds a second path at half amplitude with a probability of about
  0.1, so it gets no finger (`top_sf4_rate1_two_paths`, `top_path_sf4_d3`,
  `top_path_sf4_d17`, `top_path_sf4_d31`). At SF 16 one run finds such a path
  about once in two, and `top_path_sf16_d17`, `top_path_sf16_d31` and
  `top_path_plus32` still end with one finger (`top_path_sf16_d17` passed on
  its own branch and misses with the hand-off timing of the merged design). `top_path_sf64_d17` and `top_path_sf64_d31` now assign the
  second finger but report data symbol 0 one chip off, because the symbol
  timing loop steps on noise (see Time stamps and symbol timing).
- `make target-rake` misses its 2 dB after two attempts, and gives no figure
  because the rake does not reach BER 1e-3 within its grid (best estimate
  below 1.2 dB, about 0.6 dB by extrapolation of its last two points). With the rake, 27 of the 32 bursts at
  10.0 dB per path combine two fingers, yet the BER there (1.34e-3) is only
  a little below one finger's (1.92e-3). Whether the second finger comes too
  late in each burst (a path run at SF 16 takes 32 symbols) or the combining
  loses its energy was not found.
- `top_path_minus32`: acquisition hands off on the weaker path, 32 chips
  ahead of the main path, and the burst is lost to reacquisition timeouts and
  a unique-word miss.
- At SF 1,000 the path runs of `top_path_sf1000_d3`, `_d17` and `_d31` give
  all four fingers out within about 17,000 samples of the hand-off, although
  the channel has two paths. Where the extra fingers sit was not traced, nor
  whether path runs of one symbol did the same.
- A symbol phase command given in the cycle before channel control presents a
  path run is not seen in time, and the engine stops on its assertion
  `a_path_boundary`. The unit bench holds its commands back in that window.
- `top_preamble_256`: every burst is acquired and handed off, and bursts 1
  and 2 are right, but burst 0's frequency word is 4.7 bins off. Its
  hand-off takes Doppler bin 5 for a carrier of 0, and 32 chips of pull-in
  cannot remove that. The detecting cell (offset 18) holds the burst in its
  newer 64-chip segment only. A probe of the segment sums in a scratch build
  (not committed) reads 448 + 408j for the newer segment and 10 - 58j, the
  noise level, for the older one, which one code period (62 samples) later
  holds 223 + 126j in phase with the newer. With one of the two segments
  empty, every bin carries the same signal energy, so the bin is set by the
  noise in the empty segment (1,723 in bin 5 against 1,174 in the weakest
  bin). The 16 energies match a floating-point DFT of the two probed sums,
  so the FFT and the peak list do what is specified, and the fix belongs to
  the search rule (for example a second level, or no hand-off of a bin from
  a cell with an empty segment). The
  hand-off also takes about 125 chips from the end of the detecting dwell to
  finger 0's first chip, far more than the preamble formula's last term of
  N/2 = 32 chips at N = 64.
- No top-level test reaches a verification run that reloads its reference.
  The unit test `acq_verify_reload` covers it.

Random regression:
- `top_random_s1` to `top_random_s20` run in `make test`, with `top_random_s107`
  and `top_random_s163` (below). Six of the first twenty pass
  (`s2`, `s6`, `s7`, `s13`, `s15`, `s19`) and 14 fail.
  The failing seeds are in `dv/known_failing.list` with their first failure,
  mostly the time stamp above. `make regress` passed 65 of 200 seeds on
  commit `69cfd7e` (figures in the results table).
- Seeds 107 (SF 7,218, period 13) and 163 (SF 256, period 127, N 1,120) of
  `make regress` stop on the assertion `a_pending_tag` of
  `snf_symbol_fine` (a hypothesis window overwritten before its decision).
  The fine timing search therefore loses a measurement in some
  configurations. The cause is not analysed.

Implementation and sign-off:
- Whole-top synthesis (commit `a92abdc`) fails timing by 86.6 ps. The worst
  paths end in `snf_symbol_hyp` (-86.6 ps behind a fan-out buffer chain, and
  -56.1 ps), in the DC filter's carry-save add (-51.3 ps) and on the APB read
  path from `i_paddr` to `o_prdata` (-41.8 ps). Only the five worst endpoints
  were examined. All four paths were changed since (registered winner index
  and operand select in `snf_symbol_hyp`, one-hot DC shift, one wait state on
  APB reads), and unit synthesis meets the slow corner on each
  (`snf_symbol` +134.4 ps before the fine timing search, `snf_frontend`
  +187.9 ps, `snf_regs` +511.9 ps). The whole top has not been synthesized
  again with them. A run with synthesis by hierarchy was started on them and
  had mapped about half of its modules after three hours, so it gave no
  figure, and the flow stays flat.
- Layout: `snf_farrow` and `snf_carrier` closed, `snf_carrier` with the
  earlier port constraints. The second attempt at `snf_regs`, at 20%
  utilization for its 2,157 ports, had not finished at this revision.
  `snf_dwell` missed hold by 114.7 ps at clock tree synthesis in its first
  attempt, where the minimum input delays were counted from the ideal clock,
  and its second attempt has not been run. `snf_out`, `snf_finger` and the
  submodules of every unit above 40,000 cells other than `snf_farrow` are not
  laid out, for lack of time.
- The netlist test runs in Icarus on the `a92abdc` netlist. A top-level burst
  test on the netlist has not been run.
- Formal: `snf_out` and `snf_out_data` are bounded (20 and 14 cycles), and
  `snf_regs` is k-induction at depth 8.
- The test plan's covergroup bins reach 90.1% (91 of 101). The missed bins
  are L of 4 to 8, -200 ppm exactly, an abort in a burst, a decoy burst, FIFO
  full, a lost burst, a reset between bursts and the summary, abort and
  overflow report kinds. The seeds draw most of these events but reach them
  only where a burst has already failed.
- Coverage: line and branch figures come from the unit benches only, because
  with line coverage the top-level bench takes over 20 minutes to compile.
  `make coverage` builds `tb_top` with user coverage for the covergroups of
  the random seeds. The AGC's minimum-gain cover
  property is never hit.
- `.ci/run` took 39 minutes on this 8-core machine while a whole-top
  synthesis, two layouts and a target run shared it (make test 455 s, make
  coverage 534 s, make mutants 1,172 s), above the half hour aimed at. On a
  2-core machine it will take longer, mostly in `make mutants`.

No package named in the requirements was unavailable, so none was replaced.
