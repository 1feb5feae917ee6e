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

- DC removal, AGC, carrier NCO and a programmable 33-tap RRC chip filter.
- Gold codes of up to degree 24 or a stored code of up to 4,096 chips, code
  periods up to 2^24 - 1 chips and 4 to 65,536 chips per symbol.
- 1,024-chip matched filter, a 16-point FFT per sample, accumulation of up to
  512 dwells in SRAM, periodic or triggered search and queued verification.
- Dwell tree of up to 8 levels, hand-off, reacquisition and a path search that
  assigns three more fingers.
- Cubic Farrow interpolation at 1/64 chip, timing NCOs that absorb 200 ppm
  and a second-order DLL in every finger.
- Symbol timing search and tracking, differential maximal-ratio combining, a
  CORDIC and 6-bit soft decisions.
- FLL and fourth-power AFC.
- A 5-word burst report with time stamp, SNR and frequency estimates, and a
  1,024-word output FIFO that accounts for every burst.
- APB4 registers with shadow configuration applied at burst boundaries. The C
  header is `sw/include/snf_regs.h`.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | the design, one module per file, file list `rtl/snf.f` |
| `dv/unit/` | unit benches and their test lists |
| `dv/top/` | top-level testbench and the target scripts |
| `dv/model/` | reference model in Python and its checkers |
| `dv/mutants/`, `dv/formal/` | mutation table and runner, formal jobs |
| `doc/` | specification and user guide, ports and registers in `doc/interface.rst` |
| `syn/` | OpenROAD flow configuration and constraints |
| `sw/include/` | register header |

## Building and testing

You need Verilator 5, slang, Yosys with `read_slang`, SymbiYosys and eqy,
Verible, Python 3.11 with NumPy and SciPy, and for `make synth` the OpenROAD
flow scripts with the ASAP7 platform. No package named in the requirements was
unavailable, so none was replaced.

The test command is `make test`. It closes with `N passed, M failed`. Tests
in `dv/known_failing.list` still run, and their failures are shown but do not
fail the run. CI runs `bash .ci/run`, which installs ccache and the Python
packages and runs the checks of the first line below, `make test` as
`make test COVERAGE=1` so that `make coverage` reports on the same run.

| Command | What it does |
|---|---|
| `make lint`, `elab`, `test`, `formal`, `coverage`, `mutants` | the CI checks |
| `make regress` | 200 random `tb_top` seeds |
| `make target-ber`, `target-acq`, `target-rake`, `target-dll`, `target-long-sf`, `target-stamp` | the performance targets |
| `make synth [DESIGN=unit]`, `make pnr DESIGN=unit` | synthesis, and layout of one unit, in the ASAP7 flow |
| `make netlist` | the synthesized `snf_top` netlist in Icarus from X |

## Measured results

Each figure was measured by the make target beside it on the RTL of the
commit named, or for the unit rows of `0f14102` and `01d3f9a` on that commit
or an earlier one. A target that is not met says so. The conditions are in the
verification guide (Measured results) and the implementation guide (Results,
Layout and Whole top).

| Figure | Target | Measured | Commit | Make target |
|---|---|---|---|---|
| DQPSK BER, SF 16, 100 ppm, Eb/N0 10.70 dB (ideal + 1.5 dB) | 1e-3 | 8.0e-5 (16 in 200,000 bits) | `8c53afc` | `target-ber` |
| Pd, bin centre, -17.35 dB chip SNR | 0.9 | 0.905 (924 of 1,021) | `a829c9f` | `target-acq` |
| Pd, bin centre, -17.35 dB, bursts held by the first dwell (`--score`) | 0.9 | 0.922 (883 of 958), 47 bursts missed after a late restart, not met | `f68d32e` | `target-acq` |
| Pd, bin edge, -13.43 dB | 0.9 | 0.937 (948 of 1,012) | `a829c9f` | `target-acq` |
| Pd, bin edge, -13.43 dB, by the earlier rule | 0.9 | 0.985 (989 of 1,004) | `f68d32e` | `target-acq` |
| Pd, bin edge and quarter-chip error, -12.46 dB | 0.9 | 0.961 (1,021 of 1,062) | `a829c9f` | `target-acq` |
| Pd, bin edge and quarter-chip error, -12.46 dB, by the earlier rule | 0.9 | 0.995 (1,020 of 1,025) | `f68d32e` | `target-acq` |
| False alarms per cell, threshold 0x0936 | 1e-4 | 8.96e-5 | `a829c9f` | `target-acq` |
| False alarms per cell, threshold 0x0936 | 1e-4 | 8.73e-5 (572 in 6,553,600 cells) | `f68d32e` | `target-acq` |
| Rake gain, two equal paths 3 chips apart | 2 dB | 3.40 dB | `0144e5d` | `target-rake` |
| Rake gain, a quarter of the runs, with the combining weight | 2 dB | 3.29 dB | `5b3bc79` | `dv/top/target_rake.py --runs 2` |
| Rake gain, half the runs, one finger by path windows of 1 chip | 2 dB | 3.15 dB | `37cf18f` | `dv/top/target_rake.py --runs 4` |
| Rake gain, a quarter of the runs, one finger by path windows of 1 chip | 2 dB | 3.63 dB | `37cf18f` | `dv/top/target_rake.py --runs 2` |
| DLL S-curve, power discriminator | 2%, zero within 1/64 chip | 0.51%, +0.0007 chip | `19bfc40` | `target-dll` |
| DLL S-curve, dot product | 2%, zero within 1/64 chip | 0.62%, +0.0006 chip | `19bfc40` | `target-dll` |
| Long SF, bursts received at SF 4,096 | lowest chip SNR | 1 of 5 at -15 and -17 dB by the earlier received rule, not met | `92c5e7f` | `target-long-sf` |
| Long SF, bursts received at SF 16,384 and 65,536 | lowest chip SNR | 0 of 5 at -15 and -13 dB by the earlier received rule, not met | `92c5e7f` | `target-long-sf` |
| Boundary on the true chip, SF 1,000, -6 dB, 100 bursts | within 3 points of the model's 94.1% | 86.0%, none outside its bound, not met | `2743527` | `dv/top/target_stamp.py --bursts 100` |
| Boundary on the true chip, SF 16, two equal paths, 100 bursts | within 3 points of the model's 66.3% | 81.2%, none outside its bound | `cb4ce6a` | `dv/top/target_stamp.py --bursts 100` |
| Acquisition and CORDIC arithmetic | equal to the model | bit-exact | `1ab8001` | `test` |
| Tests | all pass | 326 of 356, the other 30 known failures, not met | `1ab8001` | `test` |
| Random seeds | all pass | 191 of 200 and 4 known failures, not met | `59e96ca` | `regress` |
| Line and branch coverage of `rtl/` | 90% | 97.5% and 96.0% | `1ab8001` | `coverage` |
| Covergroup bins | every bin | 99 of 101, not met | `1ab8001` | `coverage` |
| Formal jobs | all decide | 6 of 6 | `1ab8001` | `formal` |
| Planted formal faults | all found | 10 of 10 | `0ca92f6` | `formal-faults` |
| Mutants | all killed, equivalent or waived | 27 killed, 1 equivalent, 2 waived | `a9a98f8` | `mutants` |
| CI run time, 8 cores | half an hour | 15.0 minutes (901 s), on a machine shared with two syntheses and a netlist run, its mutant step stopping on a removed test name (fixed in `a9a98f8`, whose mutant step alone then passed in about 2 minutes on the same build folder) | `1ab8001` | `.ci/run` |
| CI run time, 8 cores | half an hour | 18.6 minutes (1,117 s), on a machine shared with a synthesis, a layout and a target run | `2779946` | `.ci/run` |
| CI run time, 2 cores (`taskset -c 0,1`) | well inside 2 hours | 62.5 minutes (3,753 s) on a loaded machine, two steps failing on faults fixed since | `07866a9` | `.ci/run` |
| Whole-top slack, slow corner | ≥ 0 ps | -104.2 ps, 1,186,645 cells, 20 macros, not met | `f68d32e` | `synth` |
| Whole-top slack, slow corner | ≥ 0 ps | -86.6 ps, 985,993 cells, not met | `a92abdc` | `synth` |
| Whole-top slack, slow corner | ≥ 0 ps | -136.4 ps, 1,073,016 cells, not met | `92c5e7f` | `synth` |
| `snf_frontend` slack | ≥ 0 ps | +187.9 ps, 76,670 cells | `b9ed055` | `synth` |
| `snf_interp` slack | ≥ 0 ps | +176.0 ps, 125,016 cells (+96.6 ps, 123,400 cells on `5c7e1cd` before the step queue change) | `c2a12fc` | `synth` |
| `snf_code` slack | ≥ 0 ps | +272.9 ps, 40,357 cells | `0f14102` | `synth` |
| `snf_acq` slack | ≥ 0 ps | +272.0 ps, 323,094 cells | `01d3f9a` | `synth` |
| `snf_dwell` slack | ≥ 0 ps | +18.5 ps, 31,687 cells | `ddb7f87` | `synth` |
| `snf_finger` slack | ≥ 0 ps | +163.3 ps, 33,786 cells | `0f14102` | `synth` |
| `snf_carrier` slack | ≥ 0 ps | +381.4 ps, 8,724 cells | `0f14102` | `synth` |
| `snf_symbol` slack | ≥ 0 ps | -86.4 ps, 341,746 cells, 6 macros, not met (from the configuration input to the timing loop's `pending_r`, internal paths +72.1 ps) | `f230825` | `synth DESIGN=snf_symbol` |
| `snf_symbol` slack | ≥ 0 ps | +129.0 ps | `78bc62a` | `synth` |
| `snf_symbol_weight` slack | ≥ 0 ps | +188.1 ps, 22,710 cells | `ff5021f` | `synth DESIGN=snf_symbol_weight` |
| `snf_burst` slack | ≥ 0 ps | +424.3 ps, 93,527 cells | `0f14102` | `synth` |
| `snf_regs` slack | ≥ 0 ps | +511.9 ps, 13,628 cells | `b9ed055` | `synth` |
| `snf_out` slack | ≥ 0 ps | +974.9 ps, 19,538 cells | `0f14102` | `synth` |
| `snf_farrow` layout, setup WC and hold BC | closed | +535.1 ps and +20.5 ps, closed | `92c5e7f` | `pnr` |
| `snf_carrier` layout, setup WC and hold BC | closed | +316.1 ps and +14.7 ps, closed | `a92abdc` | `pnr` |
| `snf_regs` layout | closed | stopped in routing, not met | `92c5e7f` | `pnr` |
| `snf_dwell` layout, setup WC | closed | -114.7 ps after global routing, not met | `ddb7f87` | `pnr` |
| Netlist from X | every check passes | 82 checks | `f68d32e` | `netlist` |
| Netlist top tests | pass | 201 and 1,307 checks | `a92abdc` | `dv/netlist/run.py` |

## Known issues

The verification guide (Known issues) and the implementation guide give the
measurements behind each line.

Time stamp and boundary:

- `top_random_s1`: passes since a complete burst ends after its last data chip, but at SF 65,536 and -9.3 dB its stamp is still 10.49 samples and its code phase 5 chips off the true chip, and the main finger runs about 550 ppm ahead of its path.
- `symbol_fine_sf65536_noisy`: at -13.5 dB chip SNR the unique-word measurements spread by tens of chips, so the boundary ends 4 chips off.
- Boundary bank: it sums the data transitions of the fingers in lock at `uw_found`, not those of the unique word. A finger that locks after `uw_found` adds nothing, and a finger other than the reference that unlocks adds nothing after it. A decision that finds a pass queued or running sums the reference finger's window alone, which below SF 50 (two fingers) or SF 100 (four fingers) leaves out part of the other fingers' transitions.
- Boundary bank timing and area: the bank keeps a 128 x 64 window store per finger, three more `fakeregfile_128x64` macros than the implementation guide counts, and the start of a pass selects the finger and its window's steps and direction through a priority encoder and 4:1 multiplexers. `make synth DESIGN=snf_symbol` on `f230825` puts no bank path among its five worst endpoints (worst -86.4 ps on a configuration input), and the unit is not laid out.
- Symbol timing loop: with a short code and several paths its error is biased (-0.68 chip in `top_random_s8`), so it steps a correct boundary a chip early and only the bank moves it back.
- `make target-stamp`: not met; the report's frame at the last data symbol leaves the bank two transitions short of the model's 15 at SF 1,000, which caps it near 91.9% against 94.1%.
- Product buffers: every finger keeps its own 256 x 64 product buffer, six more `fakeregfile_128x64` macros than the implementation guide counts, and the per-finger hypotheses, the combined read and the step search on a ring of SF hypotheses below SF 16 have not been synthesized.
- Step search: in a probe of `tb_symbol` at SF 4,096 with a 2-symbol unique word and the winner named 7 or 8 hypotheses from the boundary (the settings of `symbol_buffer_half_early`), seeds 38 and 55 of 33 to 72 put the boundary about 1,500 chips off, with and without the product-buffer change. These seeds are not in a test.
- The unique-word choice still keeps the earlier of equal correlations, so the winner, and with it the step search's tie-break and the report's frequency word, can lie up to half a symbol from the boundary.
- Guard time: the interface specification gives it as 24 samples and 104 cycles after the last sample (128 cycles at one sample per cycle), and the testbench checks it on every complete burst. Eight tests still fail it (`top_sf65536`, `top_sf65536_pullin_uw` and the random seeds 2, 6, 23, 65, 107 and 144; `dv/known_failing.list` gives each figure). In bursts of one data symbol and at SF 65,536 the last data symbol comes from the symbol unit's product buffer on the step search's hypothesis, up to SF/32 chips after the aligned boundary, because no finger gives a product of it on the new frame. In `top_random_s6` the end also waits 24 cycles for the time stamp of a frame set after the only data symbol, and in `top_sf65536_pullin_uw` the frame is 46 chips late and the end follows it.
- Unique-word choice: with the seed-17 draw before the fill wait of the first search, burst 0's frame was set one symbol early, so the burst ended a symbol before its last chip (not traced).

Acquisition and path search:

- Combining at SF 4: a second path of 0.7 amplitude 3 chips behind keeps its finger, and in the model the rule gives 2.0e-2 BER against 1.6e-2 for the main finger alone. The drop also costs most of a weak path's gain in noise at SF 16 and -2 dB.
- Main finger: a change of main finger while the unique word is searched restarts that search, so a move to a stronger path whose finger starts after the unique word has begun loses the word, which the weaker path might still have read (found by reasoning, no test). Two saturated cells count as equal and leave the main finger on the weaker path.
- `top_preamble_256_rate1`: the hand-off takes about 44 chips at one sample per cycle, over the N/2 = 32 chips of the formula at N = 64, and the pipeline from the deciding dwell to the first chip alone takes about 38.
- Carrier word from a part-filled cell: with a window shorter than two code periods (N below 2P) the first round that holds a burst's code phase can meet it while it fills the filter, and the hand-off then takes the bin from the wider lobe and the noise of the shorter sum. `top_carrier_m512_p511` (P = 511, M = 512, N = 256, FLL off) ends three of six words 0.52 to 0.98 bins off. With N of at least 2P the growth rule of the search hands off from a whole cell (`top_carrier_m512_n1024`, `top_carrier_m256_p127`, `top_preamble_256`).
- `top_random_s84`: burst 2 is handed off on the weaker path 1 because path 0 lies just before the deciding dwell's window, and the unique word read on path 1 is missed. The path run's finger does not disturb the main finger, and with a period shorter than M there is no preamble run to move the main finger.
- Search thresholds: a short code, a window over one code period or several paths put the burst's own energy in the noise sum, so at high chip SNR a peak may never pass (interface specification, Search threshold and the burst's own energy; seeds 55, 124 and 141).
- `top_random_s173`: burst 0's only data symbol is now right, but the search after it takes two chance matches of the 1-symbol unique word (2 bits), burst 1 has no report of its own, and the third report's stamp and code phase name different chips (not traced).
- Symbol-anchored path runs still wait a fixed 129 cycles after a code jump that now takes J cycles.
- No register bit turns the path search or the preamble run off, and `PATH.THRESH` at 0xFFFF does not keep a path out of the preamble run at high chip SNR. One-finger reception writes `PATH.WINDOW` and `REACQ_WINDOW` to 1 (interface specification, Path search).
- A symbol phase command given while a presented path run waits for the engine's `ready` still moves `GEN_ACQ` before the run starts (channel control guide, Limitations).
- Reacquisition: a path that comes back more than about a chip from the main finger is found only by a path run, which takes about 130 symbols at SF 16 with M = 512, so a `REACQ.TIMEOUT` shorter than the fade plus a run truncates the burst. The symbols of a returning path are erased until a finger reaches `LOCK_MAX` (88 erasures in `top_fade_back_reset_lock` at the reset values). `top_fade_early_107` and `top_fade_late_107` passed before the flank rule too, because finger 0's DLL pulled in at 1.07 chips in every seed tried.

Carrier and configuration:

- FLL: each change of main finger drops its coherent sum (not fixed).
- Lock detector: at SF 4 a second path at a quarter of the main path's power loses lock at the reset `LOCK` values once the dumps follow the symbols (a single path needs about +2 dB chip SNR there), and a finger on a wrong code phase passes up to one lock test in ten, so it is locked about a tenth of the time (finger unit guide, Lock detector).
- `LOCK.THRESH`: the reset value keeps a single path locked only down to about -13 dB chip SNR with 64-chip dumps, so below that software must write a lower one.

Bench:

- The random test draws its SNR for independent dwells, while its thresholds now count the overlap of the dwells of a round, so for K of 2 or more its allowances of missed bursts are larger (both bursts of `top_random_s17`).
- A chance match of the unique word less than half a symbol off its burst cannot be told from a true match.

Targets and sign-off:

- `make regress`: 191 of 200 seeds pass on `59e96ca`, 4 fail as known and 5 more (25, 65, 86, 117 and 141) are on the known-failing list with what their logs show. The regression was not run again after the guard check, the bank over every finger and the later merges.
- `make target-long-sf`, `target-acq`, `target-rake`: not run on the final RTL, because each takes hours. `target-acq` ran in full on `f68d32e` and `target-rake` at a quarter and half size on `37cf18f`.
- `make target-acq` on `f68d32e`: at the bin centre the search restarted 148 to 458 cycles after the last sample of the burst before in 47 of 1,005 counted bursts, beyond the 128 cycles of the interface specification, so the first dwell, which now starts 2M samples after the end event, no longer held the burst. Another 11 restarts took 129 to 144 cycles and still held it. The end event also comes up to 394 cycles before the last sample. The point fails on the late restarts.
- `make target-rake`: not run on this RTL. On `37cf18f`, `dv/top/target_rake.py --runs 4` measured 3.15 dB and ran seed 216 to its end, and `--runs 2` measured 3.63 dB. No one-finger report was combined from more than one finger. With `--runs 4`, 2 of the 16 rake bursts at 5.5 dB per path got no report.
- `snf_symbol` alone: -86.4 ps at the slow corner on `f230825`, from the configuration input to `pending_r` of the symbol timing loop (not traced or fixed).
- Whole-top synthesis: -104.2 ps at the slow corner on `f68d32e`, in the step merge of the timing NCO queue of `snf_interp`. The merge is restructured on `c2a12fc` (step registered first, saturation from the operands, `make synth DESIGN=snf_interp` +176.0 ps with no queue register among the five worst endpoints), but the RTL after `f68d32e` was not synthesized in the whole top.
- Layout: `snf_regs` and `snf_dwell` missed after two attempts each, `snf_out` has no figure after two attempts (the second stopped 80% through the first detailed-routing iteration with 3,138 violations), and most units are not laid out.
- Netlist: the Icarus run from X passed on the `f68d32e` netlist, and the top tests ran only on the older `a92abdc` netlist.
- Formal: `snf_out` and `snf_out_data` are bounded proofs, and `snf_regs` is k-induction.
- Coverage: line and branch figures come from the unit benches only, the AGC's minimum-gain cover is never hit, and the covergroup bins of a one-symbol preamble and of a truncation by the reacquisition timeout were missed in the CI run of `1ab8001`. `make coverage` fails on a missed bin. `top_event_one_symbol_preamble` and `top_event_reacq_timeout` create those two bins by construction, and a whole coverage run with them has not been made. `top_event_reacq_timeout` is a known failure (code phase one chip off after the fade).
- Low chip rates: `top_rate_24` and `top_rate_2700` receive their bursts but miss the 128-cycle guard, and `top_rate_300` stops on the RTL assertion `a_reference_in_time` of `snf_acq_seq` before its burst (all three in `dv/known_failing.list`).
