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
  search that correlates whole symbols of the main path (one in every 64-chip
  segment at SF 4 to 64) and assigns the other three fingers at the main
  finger's chip rate.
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
| DQPSK BER at SF 16, 100 ppm, at ideal Eb/N0 + 1.5 dB (10.70 dB) | at most 1e-3 over 200,000 bits | met: 8.0e-5 (16 errors in 200,000 bits, 95% 4.9e-5 to 1.3e-4), with all 100 bursts matched and reported; commit `8c53afc` | `make target-ber` |
| Acquisition Pd at 1e-4 false alarms per cell, model SNR + 1.0 dB | Pd at least 0.9 | met at every point, in full with no run stopped: bin centre 0.905 (924 of 1,021 bursts, 95% 0.885 to 0.921) at -17.35 dB chip SNR, bin edge 0.937 (948 of 1,012) at -13.43 dB, bin edge with a quarter-chip timing error 0.961 (1,021 of 1,062) at -12.46 dB; RTL of commit `a829c9f`, before the centred peak of equal cells, the hold-back after a burst end and the multi-symbol path runs | `make target-acq` |
| False alarms per cell on noise only, threshold 0x0936 | 1e-4 | 8.96e-5 (915 crossings in 10,207,232 cells, 95% 8.40e-5 to 9.56e-5), commit `a829c9f` | `make target-acq` |
| Rake gain, two equal paths 3 chips apart | at least 2 dB at BER 1e-3 | met: 3.40 dB; one finger reaches BER 1e-3 at 11.24 dB per path, the rake at 7.84 dB (6.09e-4 at 8.5 dB, 0 bursts without a report); RTL of commit `0144e5d`, whose SF 16 path runs the later SF 4 and 8 threshold change leaves as they are | `make target-rake` |
| DLL S-curve | within 2% of the model, zero within 1/64 chip | power discriminator 0.51% of the peak off the model, zero crossing +0.0007 chip; dot product 0.62%, +0.0006 chip; `MAG_SHIFT` 12 so that the noise-free acquisition peak does not saturate | `make target-dll` |
| Long SF, 65,536-chip preamble, bin edge, 100 ppm | lowest chip SNR with bursts received, at SF 4,096, 16,384 and 65,536 | not met in two attempts. Second attempt, RTL of commit `92c5e7f` with the fine timing (5 bursts a point, 2 dB steps): 1 of 5 bursts received at SF 4,096 at -15 and -17 dB, none at SF 16,384 or 65,536 at -15 and -13 dB, every failure a time stamp 3.6 to 24.6 samples off or the code phase one chip off; the carrier is within 1/8 cycle per symbol for 5 of 5 bursts at -15 dB at SF 4,096, -13 dB at SF 16,384 and -13 dB at SF 65,536 (1 of 5 at -15 dB). The first attempt received none, with the carrier pulled in from -13, -11 dB and 1 of 5 at SF 65,536 | `make target-long-sf` |
| Matched filter, FFT, accumulator and CORDIC | equal to the model's fixed-point mode | bit-exact in every `acq_*` and `cordic*` test | `make test` |
| Tests | every test passes | 248 of 272 pass and the other 24 are the known failures listed below, in the run of `.ci/run` on commit `ddb7f87` | `make test` |
| Random regression | every seed passes | 82 of 200 seeds pass on commit `9d0c8ff` (65 on `69cfd7e`); of the 118 failing seeds, by first failure: 74 time stamp more than 2 samples off, 26 bursts missed, 12 code phase of data symbol 0 one chip off, 3 frequency word, 2 bit errors (5 where none are allowed, seeds 81 and 109), 1 unique-word miss; no seed stops on an assertion; seeds 1 to 20, 107 and 163 run in `make test` | `make regress` |
| Line and branch coverage of `rtl/` | 90% | line 97.6%, branch 95.8% (unit benches), in the same run | `make coverage` |
| Test plan covergroup bins | 90% | 101 of 101 (100%) from the random seeds and the `top_event_*` tests, in the same run; the other directed tests' test plan rows are reported as not run | `make coverage` |
| Formal proofs | every job decides | 6 of 6: `snf_out_axis`, `snf_code_jump` and `snf_acq_accum` unbounded (PDR), `snf_regs` by k-induction at depth 8, `snf_out` bounded at 20 cycles, `snf_out_data` bounded at 14 cycles, in the same run | `make formal` |
| Planted formal faults | every fault found | 10 of 10 found as counterexamples | `make formal-faults` |
| Mutants | 30 drawn, every one killed, proved equivalent or waived (at most two) | 30 drawn: 27 killed, M02 proved equivalent by eqy, M20 and M29 waived with their reasons, in the same run | `make mutants` |
| Whole-top synthesis at the slow corner, 1,876 ps | no negative slack | not met after three attempts: best -86.6 ps worst slack (TNS -1,045.1 ps), 985,993 cells and 19 RAM macros, RTL of commit `a92abdc`; -136.4 ps (TNS -3,521.1 ps), 1,073,016 cells and 19 RAM macros on the RTL of commit `92c5e7f`, worst paths in the timing NCOs of `snf_interp`; a run by hierarchy gave no figure | `make synth` |
| Layout | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | `snf_farrow` (one of the twelve interpolators of `snf_interp`) met all of these at its second attempt, RTL of commit `92c5e7f` (setup +535.1 ps WC, hold +20.5 ps BC, 0 of 7,822 nets unrouted, 0 DRC); `snf_carrier` at full size met all of these with the earlier port constraints (setup +316.1 ps WC, hold +14.7 ps BC); `snf_regs` stopped in detailed routing in both attempts (second attempt 1,808 violations at 70% of the first iteration, RTL of commit `92c5e7f`), not met; `snf_dwell` stopped in clock tree synthesis at its first attempt with hold at -114.7 ps, and its second attempt (RTL of commit `ddb7f87`) had no hold violation but setup at -114.7 ps after global routing on the detection product fed from the `i_cfg` port, and was in detailed routing at this revision; not met; no other unit laid out | `make pnr DESIGN=<unit>` |
| Netlist test | passes one top-level test, every control output known after reset from X | the `92c5e7f` netlist passes in Icarus from X (82 checks); the `a92abdc` netlist passed the same bench and passes `top_apb_errors` (201 checks) and `top_dqpsk_sf16_ppm` (two bursts, 1,307 checks, no bit error) in Verilator with the bench of this revision; the Verilator top tests were not run on the `92c5e7f` netlist | `make netlist`, `python3 dv/netlist/run.py --top-test` |

Post-synthesis timing of each unit alone at the ASAP7 slow corner (1,876 ps
clock, ideal clock, no wire load, input and output delays of 20% of the period
on every port), with `make synth DESIGN=<unit>`, from earlier revisions of the
RTL. The `snf_symbol` figure is from commit `78bc62a` (fine timing search with
its gap rule, before the cumulative-sum timing loop) and the `snf_dwell` figure
from commit `ddb7f87`. The acquisition, burst and carrier units changed since
their figures were taken, and were not synthesized again.

| Unit | Worst slack (ps) | Cells |
|---|---|---|
| `snf_frontend` | +193.8 | 78,005 |
| `snf_interp` | +43.3 | 122,635 |
| `snf_code` | +272.9 | 40,357 |
| `snf_acq` | +272.0 | 323,094 and 8 RAM macros |
| `snf_dwell` | +18.5 | 31,687 |
| `snf_finger` (one of four) | +163.3 | 33,786 |
| `snf_carrier` | +381.4 | 8,724 |
| `snf_symbol` | +129.0 | not recorded, 2 RAM macros |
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
  off, in `top_random_s4`, `s5`, `s8`, `s12`, `s14`, `s16`, `s18`, `s20`,
  `s107`, `s163`, `top_path_sf1000_d3`, `top_path_sf1000_d17` and
  `top_timing_sf1000` (burst 0). Some errors shrank with the fine timing
  (for example `top_path_sf1000_d3` from 72 to 4.00 samples) but not below
  the 2-sample limit. Most random seeds program `LOCK.THRESH` for their chip
  SNR (see Random regression), which changed their noise and first
  failures. The first failure of every seed is in `dv/known_failing.list`.
- At SF 1,000 and -6 dB chip SNR an 8-symbol unique word gives the winner
  about seven measurements before `uw_found`, and the alignment must land on
  the true chip. A temporary trace (not committed) of the main finger's chip
  times right after the alignment shows where the alignment itself lands:
  one chip early in `top_timing_sf1000` burst 0 and two chips early in
  `top_path_sf1000_d3` and `_d17`, and exact in `top_timing_sf1000` burst 1,
  `_d31` and `top_random_s10`. The symbol timing loop of that build, which
  stepped on noise, then pulled `_d17` onto the right chip and moved `_d31`
  one chip late. `python3 dv/model/fine_stats.py` runs the window
  statistic on simulated chips. With seven measurements at -6 dB the rule of
  the design puts 45% of estimates on the true chip, a median of all the
  measurements 66% and the maximum of the summed window likelihoods 86%
  (96% at -3 dB), so no rule that combines single-window positions reaches
  the tolerance at this SNR. A replay of the traced chips through the model,
  which reproduces every measurement of the design, puts the maximum of the
  summed window likelihoods on the traced boundary in five of these six
  alignments (one chip early in `_d17`), where the design's rule hits three.
  The summed likelihood needs the curve of every window kept until its
  decision, a RAM of a few hundred kbit at SF 1,000 and far more at larger
  SF, and has not been built. More transitions (a longer unique word, or
  data symbols through the timing loop) are the other way. In
  `top_random_s4` (28-symbol unique word) only the newest eight of 24
  measurements are kept.
- `symbol_fine_sf65536_noisy` (DBPSK, SF 65,536, -13.5 dB chip SNR, 6-symbol
  unique word) aligns 5 chips off. The winner's four measurements spread by
  tens of chips at this SNR, and the model agrees with each of them.
- `top_sf65536` (SF 65,536, -15 dB chip SNR, 2-symbol unique word) now
  reports its time stamp 89.00 samples off (12,569 on an earlier build). The
  burst unit takes hypothesis 0, and the walk moves three steps to
  hypothesis 13, whose two measurements and those of hypothesis 12 agree
  within 4 chips on one boundary. A temporary trace of the main finger's
  chip times right after the alignment puts data symbol 0 there 90 samples
  (45 chips) late, so the error is already in the measurements of both
  transitions and not in the time stamp arithmetic. The cause of this bias
  was not found.
  `top_random_s1` (SF 65,536, 1-symbol unique word) reports its burst
  78,514 samples off and is not analysed. In `make target-long-sf` on commit
  `92c5e7f` the time stamps at SF 4,096 to 65,536 are 3.6 to 24.6 samples
  off, so no burst but one at SF 4,096 counts as received.
- `top_random_s17` (SF 4,761, chip SNR -11.83 dB) loses burst 1. With the
  reset `LOCK.THRESH` of 0x0030 no finger passed a lock test there, because
  the main path's per-chip prompt power is only 0.032 of the AGC target
  power, and the channel cycled between TRACK and REACQ. The random test now
  writes 0x0004 for that point, and the channel stays in TRACK from the
  hand-off to the reset inside burst 0. After the reset the channel hands off
  on the rest of burst 0, which has no unique word left, and searches for one
  for the 47-symbol timeout (about 224,000 chips). Burst 1 starts only 8,783
  chips after burst 0 ends, so it is on air while the channel waits, and it
  gets no report. The bench leaves room for a unique-word timeout after a
  decoy burst but not after a reset inside a burst's data. The fix is not
  made: a gap of a whole timeout would exceed the sample budget many times
  at SF 65,536, and excusing the bursts in that window would leave this seed
  with no burst scored.
- The symbol timing loop decides with two cumulative sums against a
  threshold that follows the measured noise of its updates (symbol unit
  guide, Symbol timing tracking), so it seldom steps on noise on a correct
  boundary (in 0.2 % of runs of 1,000 symbols at the noise of
  `symbol_sf16_noisy_steady`, by `dv/model/stl_noise.py`).
  `symbol_sf16_noisy_steady`, `top_ber_short`, `top_random_s3`,
  `top_random_s9`, `top_path_sf64_d17` and `top_path_sf64_d31` pass now.
  The price is a pull-in that slows down as the noise grows. At SF 1,000
  and -6 dB chip SNR one update spreads by about 34 chips, and a burst of
  16 data symbols gives no decision at all, so the time stamp keeps the
  fine timing's error (`top_path_sf1000_d17`, two chips off). The loop
  needs 8 differences of updates before its first step.
- The gain of the loop's error input is 2^floor(log2 SF) / SF times the
  mantissa of the energy, 0.51 to 1.02 at SF 1,000. Because the loop's sums
  take off half a chip at the nominal gain per update, a one-chip error
  grows them by only (2G - 1) half-chips per update, so the pull-in at an
  SF just below a power of two is several times slower than at a power of
  two (`symbol_sf1000_one_chip` takes 7 to 25 data symbols over six seeds).
  The loop takes one chip per decision, so `STL_LIMIT` values above 1 act
  as 1.
- `top_timing_sf1000`: burst 1 is now delivered with its stamp 0.00 samples
  off. Burst 0 is aligned one chip early at -6 dB chip SNR (code phase 777
  for 778, stamp 2.00 samples off), and the symbol timing loop gets no update
  in its 16 data symbols that could correct it.
- `symbol_fine_sf1000_drift` (a carrier turn of 900/4096 per symbol at SF
  1,000 and noise equal to the chip amplitude) still runs with the timing
  loop off, because the old loop walked its boundary 18 chips away. With
  the current loop on, its burst takes no step and passes (run by hand with
  the test's plusargs and `+stl_limit=1`), but the test has not been
  changed.
- At SF 65,536 and -15 dB chip SNR the FLL leaves 4 of 5 bursts more than
  1/8 cycle per symbol off (up to 2.1 cycles) in `make target-long-sf`,
  while at -13 dB all 5 are within 0.1 cycle. Each change of main finger
  drops the FLL's coherent sum, and a dump that holds a data transition
  gives a full-size FLL step.
- The burst report's fine timing is counted from the next whole sample after
  the centre of data symbol 0's first chip, while the time stamp is rounded to
  the nearest sample. When the stamp is rounded down, the rule of the
  interface gives a point one sample early.
- At SF 4, when the symbol timing loop steps one chip onto a finger's start
  chip, that finger drops out for three data symbols and the output latency
  grows from 31 to 38 cycles, against the symbol unit's rule that no symbol
  is lost in a step (`symbol_sf4_step_on_start`).

Acquisition and path search:
- At SF 4 a path run adds 512 symbols, but its threshold counts only 128 of
  them (1.566 times the mean cell), because in single-path runs the noise
  cells reach 1.35 times the mean, and a second path at half amplitude and
  12 dB stands about 1.57 times the mean. A run therefore finds it about
  every second time. `top_path_sf4_d17` passes, while `top_path_sf4_d3` and
  `top_path_sf4_d31` miss the path in their first run and the second run
  ends after the data. A run also starts about 2,000 samples after the
  hand-off and takes 8,192 samples, so in `top_sf4_rate1_two_paths` (512
  data symbols) the burst ends first and its 5 bit errors stay.
- In `top_path_sf4_d17` the second finger, assigned about 10,000 samples
  after the hand-off, raises the bit errors from 13 with one finger to 38
  (40 allowed). The combining of a finger at half amplitude and SF 4 was not
  examined.
- `top_path_minus32`: acquisition hands off on the weaker path, 32 chips
  ahead of the main path. The first path run finds the main path at a delay
  of exactly 32 chips, on the edge of the window, and gives it finger 1
  about 6,200 samples after the hand-off, yet the burst is still lost with a
  unique-word miss. The cause of the miss was not traced.
- At SF 1,000 the path runs of `top_path_sf1000_d3`, `_d17` and `_d31` gave
  all four fingers out although the channel has two paths. A monitor of the
  path search in a scratch build (not committed) showed the runs of `_d3`
  assigning candidates that failed the one-chip test, which only REACQ
  skipped, and each run gave the main path itself (within 0.1 chip of
  finger 0) to one more finger, so the second path got none. REACQ now
  refuses a candidate within half a chip of the main finger, which the
  dwell bench checks. How many fingers the SF 1,000 runs give out since then
  was not traced again (the reports of `_d3` and `_d17` show fingers 0 and 3
  contributing). `top_path_sf1000_d31` now passes, and `top_path_sf1000_d3`
  stays a known failure for its time stamp.
- A symbol phase command given in the cycle before channel control presents a
  path run is not seen in time, and the engine stops on its assertion
  `a_path_boundary`. The unit bench holds its commands back in that window.
- `top_preamble_256`: every burst is acquired and handed off, and bursts 1
  and 2 are right, but burst 0's frequency word is 0.88 bins off. The cell
  that used to hand off bin 5 for a carrier of 0 (the burst in its newer
  64-chip segment only, 1,723 in bin 5) is now refused as flat at level 1
  (`doc/units/dwell.rst`, Search), and the next round hands off bin 1 from a
  cell whose older segment holds about 40 of its 64 chips. At M = 128 the
  bins next to the carrier bin are only about 4% weaker in a filled cell, so
  a bin either side is often taken, and 32 chips of pull-in do not remove a
  whole bin. A finer carrier estimate at hand-off (between bins) or a longer
  pull-in is needed; neither is built.
- The preamble formulas leave N/2 chips for the hand-off, which takes about
  125 chips from the end of the detecting dwell to finger 0's first chip in
  `top_preamble_256` (rate 0.5) and up to about 200 chips at one sample per
  cycle. With N below about 400 the formulas therefore do not hold at the
  worst alignment of a burst against the search rounds (stated in
  `doc/interface.rst`). For the 256-chip preamble, finger 0 can then start
  after the unique word has begun. `top_preamble_256` does not sweep the
  alignment.
- `top_event_verify_reload` fails, because it reaches no verification run
  that reloads its reference. At N = 64, M = 128, three levels of one dwell
  and one sample per cycle, the tightest queue timing the legality rules
  allow, levels 2 and 3 are both queued in time, and the channel stays in
  VERIFY for 192 samples (three dwells) instead of at least the long start
  of 576. By the command queue rules of the acquisition engine guide, a level
  misses the queue only when its decision comes later than N/4 + 4 offsets
  before the end of the dwell, which is offset 44 at N = 64, and the decision
  comes about 39 cycles (25 for the result and 14 for the test) after the
  round ends. No legal top-level configuration is known that forces the
  reload, so only the unit tests `acq_verify_reload` and `dwell_reload`,
  whose benches hold the engine's ready low, cover it. The burst is received
  and no candidate fails verification.

Random regression:
- `top_random_s1` to `top_random_s20` run in `make test`, with `top_random_s107`
  and `top_random_s163`. Ten of the first twenty pass (`s2`, `s3`, `s6`,
  `s7`, `s9`, `s10`, `s11`, `s13`, `s15`, `s19`) and ten fail.
- The random test writes `LOCK.THRESH` for the drawn chip SNR wherever half
  of the main path's share of the AGC target power is below the reset value
  (`doc/verification.rst`, Random test). It does so in 15 of the 22 seeds of
  `make test`, and the first failures of those that fail changed with the new
  noise. The other seeds draw exactly the stimulus they drew before.
- `top_random_s13` and `top_random_s19` pass only with their present noise.
  In a trial that also wrote `LOCK` with its reset value, which only moved
  the noise draw by a few cycles, `s13` (SF 8, two data symbols per burst)
  reported frequency words 0.61 and 0.73 bins off in bursts 2 and 3, and
  `s19` (SF 53) reported burst 1's time stamp 2.26 samples off and missed
  it.
- At SF 4 a finger on a wrong code phase sees a mean per-chip prompt power of
  about 1/4 of the AGC target power once its dumps follow the symbols, above
  the reset `LOCK.THRESH` (0.19), so it passes most of its lock tests. With
  64-chip dumps near -12 dB chip SNR the off-path power is within a factor
  of two of the threshold that the random test writes.
- `make regress` passed 82 of 200 seeds on commit `9d0c8ff` (figures in the
  results table). Seeds 81 and 109 end with 5 bit errors where the model
  allows none, and seed 148 with a unique-word miss; none of the failing
  seeds outside `make test` was analysed.
- Seeds 107 (SF 7,218, period 13) and 163 (SF 256, period 127, N 1,120) of
  `make regress` stopped on the assertion `a_pending_tag` of
  `snf_symbol_fine`. The main finger stops during the search while its
  generator runs on, so hypothesis boundaries inside the gap were skipped
  and a decision found an older window in its slot. The windows around such
  a gap are now dropped (`symbol_fine_search_gap`), and both seeds run to
  the end. They fail on their time stamps (seed 107 by 11,414.65 and
  7,944.92 samples with 4 bursts missed, seed 163 by 6.30 and 6.62
  samples), which are not analysed.

Implementation and sign-off:
- Whole-top synthesis misses timing. On the RTL of commit `92c5e7f`, which
  holds the fixes of the four paths that failed on commit `a92abdc`
  (-86.6 ps, the best figure), the worst slack is -136.4 ps. The five worst
  paths start at the sample-valid flop that synthesis merged from its copies
  in `snf_acq` and `snf_interp`, and end in the timing NCOs of fingers 1 and 3
  in `snf_interp` (phase accumulation and event fraction in one cycle, more
  than one 32-bit add). A register stage there has not been added. Only the
  five worst endpoints were examined (`doc/implementation.rst`, Whole top).
- Layout: `snf_farrow` and `snf_carrier` closed, `snf_carrier` with the
  earlier port constraints. Both attempts at `snf_regs` were stopped in
  detailed routing, the second at 20% utilization for its 2,157 ports with
  1,808 violations 70% through the first iteration.
  `snf_dwell` missed hold by 114.7 ps at clock tree synthesis in its first
  attempt, where the minimum input delays were counted from the ideal clock.
  Its second attempt has no hold violation, but misses setup by 114.7 ps
  after global routing on the detection threshold product, which takes the
  threshold straight from the `i_cfg` port; a register on that field has not
  been added, and the run was still routing at this revision. `snf_out`, `snf_finger` and the
  submodules of every unit above 40,000 cells other than `snf_farrow` are not
  laid out, for lack of time.
- The netlist's top-level tests ran on the `a92abdc` netlist, whose RTL is
  older than this revision. The `92c5e7f` netlist passed only the Icarus
  bench from X.
- Formal: `snf_out` and `snf_out_data` are bounded (20 and 14 cycles), and
  `snf_regs` is k-induction at depth 8.
- The random seeds alone miss ten of the 101 covergroup bins (L of 4 to 8,
  -200 ppm exactly, an abort in a burst, a decoy burst, FIFO full, a lost
  burst, a reset between bursts and the summary, abort and overflow report
  kinds), because they draw these events but reach them only where a burst
  has already failed. The `top_event_*` tests reach them directly, so all
  101 bins are hit in `make coverage`.
- Coverage: line and branch figures come from the unit benches only, because
  with line coverage the top-level bench takes over 20 minutes to compile.
  `make coverage` builds `tb_top` with user coverage for the covergroups of
  the random seeds and the event tests. The AGC's minimum-gain cover
  property is never hit.
- `.ci/run` took 44 minutes on a clean clone of commit `ddb7f87` on this
  8-core machine, which a whole-top synthesis, a layout and a random
  regression shared (make test 611 s, make coverage 509 s, make mutants
  1,417 s), above the half hour aimed at. On a 2-core machine it will take
  longer, mostly in `make mutants`.

No package named in the requirements was unavailable, so none was replaced.
