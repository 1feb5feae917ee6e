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
commit named. A target that is not met says so. Figures on commits before
this release were not measured again on its RTL. The conditions are in the
verification guide (Measured results) and the implementation guide (Results,
Layout and Whole top).

| Figure | Target | Measured | Commit | Make target |
|---|---|---|---|---|
| DQPSK BER, SF 16, 100 ppm, Eb/N0 10.70 dB (ideal + 1.5 dB), erased and undelivered bits counted as errors | 1e-3 | 1.85e-4 (37 in 200,000 bits, none erased or undelivered) | `407f374` | `target-ber` |
| Pd, bin centre, -17.35 dB chip SNR, bursts held by the first dwell | 0.9 | 0.929 (952 of 1,025), but 5 bursts were not held by the first dwell after a late restart, not met | `ed88ce1` | `target-acq` |
| Pd, bin edge, -13.43 dB | 0.9 | 0.990 (1,002 of 1,012), but 1 burst was not held by the first dwell, not met | `ed88ce1` | `target-acq` |
| Pd, bin edge and quarter-chip error, -12.46 dB | 0.9 | 0.995 (1,014 of 1,019) | `ed88ce1` | `target-acq` |
| False alarms per cell, threshold 0x0936 | 1e-4 | 8.55e-5 (562 in 6,569,984 cells) | `ed88ce1` | `target-acq` |
| Rake gain, two equal paths 3 chips apart, erased and undelivered bits counted as errors | 2 dB | 4.01 dB (one finger 11.52 dB, rake 7.51 dB, none erased) | `407f374` | `target-rake` |
| DLL S-curve, power discriminator | 2%, zero within 1/64 chip | 0.51%, +0.0007 chip | `19bfc40` | `target-dll` |
| DLL S-curve, dot product | 2%, zero within 1/64 chip | 0.62%, +0.0006 chip | `19bfc40` | `target-dll` |
| Long SF, bursts received by 90% at SF 4,096 | lowest chip SNR | -15 dB (5 of 5; 1 of 5 at -17 dB) | `ed88ce1` | `target-long-sf` |
| Long SF, the same at SF 16,384 and 65,536 | lowest chip SNR | -15 dB for both (5 of 5; 3 and 1 of 5 at -17 dB) | `ed88ce1` | `target-long-sf` |
| Boundary on the true chip, SF 1,000, -6 dB, 100 bursts | within 3 points of the model | 88.0% against the model's 94.1%, not met | `ed88ce1` | `dv/top/target_stamp.py --bursts 100` |
| Boundary on the true chip, SF 16, two equal paths, 1,000 bursts | within 3 points of the model | 74.8% against the model's 85.0%, not met | `ed88ce1` | `dv/top/target_stamp.py --bursts 1000` |
| Acquisition and CORDIC arithmetic | equal to the model | bit-exact | `4e4bbf6` | `test` |
| Tests | all pass | 593 of 615 and 22 known failures, not met | `407f374` | `test` |
| Random seeds | all pass | 197 of 200 and 3 known failures, not met | `27ca9fb` | `regress` |
| Random seeds 201 to 400 | all pass | 195 of 200 and 5 known failures (223, 317, 325, 356 and 383; 356 passes on `407f374`), not met | `27ca9fb` | `dv/top/regress.py --first 201 --seeds 200` |
| Random seeds 401 to 560 | all pass | 158 of 160, 465 and 558 failed only in the bank replay, which this release passes on a run without a hand-off | `ed88ce1` | `dv/top/regress.py --first 401 --seeds 160` |
| Line and branch coverage of `rtl/` | 90% | 97.5% and 95.0% | `407f374` | `coverage` |
| Covergroup bins | every bin | 101 of 101 | `407f374` | `coverage` |
| Formal jobs | all decide | 6 of 6 | `407f374` | `formal` |
| Planted formal faults | all found | 10 of 10 | `0ca92f6` | `formal-faults` |
| Mutants (deliberate test bugs) | all killed, equivalent or waived | 27 killed, 1 equivalent, 2 waived | `407f374` | `mutants` |
| CI run time, 8 cores | half an hour | 27.9 minutes (1,675 s), 19.5 of them in `make test COVERAGE=1`, while a whole-top synthesis and a random regression ran beside it | `407f374` | `.ci/run` |
| CI run time, 2 cores (`taskset -c 0,1`) | well inside 2 hours | 62.3 minutes (3,738 s), 47.6 of them in `make test COVERAGE=1`, while a second rehearsal ran on the other 6 cores | `5ce56dc` | `.ci/run` |
| CI run time, 6 cores (`taskset -c 2-7`) | half an hour | 24.5 minutes (1,471 s), 593 of 615 tests and 22 known failures, while the 2-core rehearsal ran beside it | `5ce56dc` | `.ci/run` |
| Whole-top slack, slow corner | ≥ 0 ps | -8.0 ps, TNS -15.1 ps, 1,437,986 cells, 29 macros, not met (best +0.6 ps on `402635f`) | `7a19482` | `synth` |
| `snf_frontend` slack | ≥ 0 ps | +394.2 ps, 83,457 cells | `9c22fe9` | `synth DESIGN=snf_frontend` |
| `snf_interp` slack, ports driven and loaded | ≥ 0 ps | +431.3 ps, 126,365 cells | `215dff0` | `synth DESIGN=snf_interp` |
| `snf_code` slack | ≥ 0 ps | +359.7 ps, 45,178 cells | `5f75260` | `synth DESIGN=snf_code` |
| `snf_acq` slack | ≥ 0 ps | +174.2 ps, 370,048 cells, 8 macros | `1aeaaf2` | `synth DESIGN=snf_acq` |
| `snf_dwell` slack | ≥ 0 ps | +47.7 ps, 65,185 cells | `09071bd` | `synth DESIGN=snf_dwell` |
| `snf_finger` slack | ≥ 0 ps | +148.4 ps, 48,172 cells | `692f766` | `synth DESIGN=snf_finger` |
| `snf_carrier` slack, ports driven and loaded | ≥ 0 ps | +229.0 ps, 17,269 cells | `b9ee805` | `synth DESIGN=snf_carrier` |
| `snf_symbol` slack | ≥ 0 ps | +35.7 ps, 438,949 cells, 12 macros | `215dff0` | `synth DESIGN=snf_symbol` |
| `snf_symbol_hyp` slack | ≥ 0 ps | +130.3 ps, 186,745 cells, 8 macros | `8ec6ab6` | `synth DESIGN=snf_symbol_hyp` |
| `snf_symbol_weight` slack | ≥ 0 ps | +351.1 ps, 23,809 cells | `df96d93` | `synth DESIGN=snf_symbol_weight` |
| `snf_burst` slack | ≥ 0 ps | +401.2 ps, 107,211 cells | `692f766` | `synth DESIGN=snf_burst` |
| `snf_regs` slack | ≥ 0 ps | +511.9 ps, 13,628 cells | `b9ed055` | `synth` |
| `snf_out` slack | ≥ 0 ps | +974.9 ps, 19,538 cells | `0f14102` | `synth` |
| `snf_farrow` layout, setup WC and hold BC | closed | +535.1 ps and +20.5 ps | `92c5e7f` | `pnr` |
| `snf_carrier` layout, setup WC and hold BC | closed | +316.1 ps and +14.7 ps | `a92abdc` | `pnr` |
| `snf_regs` layout | closed | stopped in routing, not met | `92c5e7f` | `pnr` |
| `snf_dwell` layout, setup WC | closed | -114.7 ps after global routing, not met | `ddb7f87` | `pnr` |
| Netlist from X | every check passes | 82 checks | `f68d32e` | `netlist` |
| Netlist top tests | pass | 201 and 1,307 checks | `a92abdc` | `dv/netlist/run.py` |

Unit and layout figures before `5c7e1cd` were timed without a driving cell or
load on the ports, which `syn/constraints.sdc` now sets.

## Known issues

One line each with its reason. The verification guide (Known issues) gives the traces and
measurements behind them, and every failing test named here is in `dv/known_failing.list`.

Time stamp, boundary and burst end:

- `top_sf65536`, `top_sf65536_pullin_uw`, `top_random_s383`: the search restarts after the guard time, because the frame ends 45, 46 and 24 chips late where the specification gives no frame bound (K rho too small) but counts the guard from the true last sample.
- `symbol_fine_sf65536_noisy`: the boundary ends 4 chips off at -13.5 dB chip SNR, because four unique-word measurements spread by tens of chips there (the model puts 63% of alignments more than a chip off).
- `top_lowsnr_single_path_2009`, `_2006`, `_101`, `_3017`: one path near -6 dB at SF 16 is aligned a chip or more off in about 31% of bursts, as the model of the specified step search predicts, and the lock can run down on the chip-off frame before the bank's frame point (SF 16 has no early point).
- `top_random_s1`: at SF 65,536 and -9.3 dB the stamp lies 10.49 samples off, inside its bound, because the main finger runs about 550 ppm ahead of its path.
- Boundary bank: it sums only the fingers in lock at `uw_found`, so a finger that locks later adds nothing.
- Symbol timing loop: a second path inside the symbol biases its error, so the loop is held past the stamp's symbols, and with the bank off a biased step can still reach the stamp.
- Unique-word choice: the earlier of equal correlations is kept and a window far from its energy peak is dropped, so a near-early match can frame a burst and a low-SNR window can be lost (burst unit guide, Limitations).
- Unique word without a phase change: the step search has no measurement at the boundary, so the frame can end up to half a symbol off, inside the specified bound.
- Symbol timing loop in a fade: updates below a quarter of the running magnitude are skipped, so a path that stays fourfold weaker holds the loop until it restarts.
- `top_rake_buffer_sf16`: soft values of symbols 0 to 5 average 17% above the later ones on equal weights, inside the test's 25% (not traced).

Acquisition, path search and reacquisition:

- Search threshold (`top_random_s55`, `s124`, `s141`, `s317`, `s325`): with a short code or several paths the burst's own energy raises the noise sum, so no legal window gives a peak above T1, as the interface specification predicts.
- `top_random_s223`: with a code period below M - 1 only the preamble run can move the main role, so a hand-off on a weaker path with saturated peaks keeps the word on that path.
- `top_paths_sf4_sweep_1217`: the unique word is decided from the main finger alone, so at SF 4 with an equal second path 8 chips away it is missed in about a quarter of bursts.
- Short code and a distant path: a path more than half a short code period from the main finger is framed a whole period off, so an agreement check keeps a finger out of the sum until its products agree with the main finger's, which delays a right-frame finger by 40 to 60 symbols and drops the others while the main finger's own path fades (symbol unit guide, Limitations).
- `top_paths_sf16_behind29_p48`: two data symbols of burst 1 are decided without their turns before the combiner's first symbol (not traced).
- `top_preamble_256_rate1_offset`: with the carrier 5.3 bins off, hand-offs from part-filled cells end 2.4 to 2.8 bins off, because the search's growth rule hands them off before the cell is full.
- `top_preamble_256_offset`: one first FLL update after a part-filled hand-off lies 10/4096 turn off (limit 8), because that first dump lagged by half the bias rule's figure (not traced).
- `top_erase_sf16_two_paths_low`, `top_stamp_sf16_two_paths_moved`: the alignment is now right at once, so the bank moves no boundary and the tests' check that a move was replayed fails.
- `top_event_one_symbol_preamble`: no whole preamble symbol lies on finger 0 ahead of the unique word, as the preamble length requires, so the burst is reported on a chance match a symbol late.
- Fade with a moved path: a return late in a REACQ run that misses it waits for the next run, so at SF 16, M = 512 and N = 256 the erasure ends up to 59 symbols after the return, one inside the tests' 60.
- Fade check: only misses below the AGC target power start the erasure, so a short fade that leaves a finger on the flank is left to the REACQ runs.
- Fade check after a move: a move to a noise entry, which a run with an empty own cell allows, is undone only by a later run, and a close after a stale run's own-cell pass can leave one flank symbol decided (reasoned, channel control guide, Limitations).
- Flank move: a move pending when a pair release changes the main finger is not cancelled, and the stamp's chip-period records restart at a move (not tested with a sample-rate offset).
- REACQ runs placed ahead: taking a placed run's result before the previous run's candidates are weighed is reasoned, not tested, and runs with one symbol a dwell are still placed after their result.
- `top_erase_sf4_lock8_two_paths_3024`: at SF 4 with an equal second path the lock statistic clears the reset threshold by only 16 to 19%, so the AGC level held at the hand-off can run the lock down.
- Reacquisition: the first REACQ run after a lock loss still reads samples from before the fade, so it can place a finger where the path was and the timeout waits on it.
- Carrier after REACQ: a burst taken up in REACQ after a hand-off on noise keeps the word that the FLL left on noise until the AFC starts (`top_random_s55`).
- Carrier check: the hand-off's estimate is weighed at a quarter, a factor that rests on random draws of the two-path cases at M = 128 and the reset AGC settings only.
- Requantizer: at the reset `AGC_TARGET` and `IN_SHIFT` most filter inputs of the search clip, so a cell's phase turns with a varying amplitude.
- Growth rule of the search: its cost in Pd near the threshold is not measured apart from `target-acq`.
- Short code windows: a short code's window must cover twice its period (legality rule 19), which moves hand-offs to later rounds.
- `MAG_SHIFT` must follow the saturation rule of the interface specification, which software must apply, or no cell can pass.
- Code-rate slip: the random test leaves `SLIP` at 0, so eight-level trees at 200 ppm lose candidates and its Pd allows for it.
- Main finger changes: a word begun before a pair release or REACQ can be lost, and after a move to a finger ahead the old finger still paces the word.
- Path runs: symbol-anchored runs wait a fixed 129 cycles after a jump, no register bit turns the path search off, and a path at about `PATH.WINDOW` chips gets a finger in only part of the runs.
- Combining at SF 4: a 0.7 second path 3 chips behind keeps its finger at 2.0e-2 BER against 1.6e-2 for the main finger alone.

Carrier, lock and AGC:

- Lock before symbol lock: sub-dumps of 4 to 8 chips carry too little power, so a short `LOCK_MAX` can lose lock in the unique word.
- Lock detector: a finger on a wrong code phase is locked in up to a tenth of its tests at `LOCK.DWELL` 4, more at lower dwells.
- DLL before symbol lock: a dump across a data phase change keeps half its magnitude, so a finger can wander about 0.2 chip.
- `LOCK.THRESH`: the reset value holds a single path down to about -13 dB chip SNR on 64-chip dumps and misses a third of the tests at -5.9 dB at SF 16.
- FLL: each change of main finger drops its coherent sum.
- AGC: above an `AGC_TARGET` of about 2^13 only the small step is taken, so a far-off level settles slowly.

Bench:

- The top testbench has three overlapping fade stimuli, because they were written side by side.
- The random test can draw configurations that the self-noise rule rules out or whose own Pd is 0, and draws its SNR for independent dwells, so its miss allowances are loose for K of 2 or more.
- A chance match less than half a symbol off its burst cannot be told from a true match.
- The erasure allowance per entry to REACQ holds only where the timeout covers two REACQ runs, as the interface specification asks.
- The scoreboard does not check the report's SNR estimate or fine timing, and checks the frequency word only on a burst whose preamble was searched.
- `tb_symbol` sends random bits in its preamble symbols, where the interface specifies an unmodulated preamble.

Targets and sign-off:

- Targets not met (verification guide, Measured results): `target-acq` bin-centre and bin-edge points on bursts not held by the first dwell, and `target-stamp` at SF 1,000 (88.0% against 94.1%) and at SF 16 with two paths (74.8% against 85.0%).
- Whole-top synthesis: not met after two runs this release (-36.0 ps on `ed88ce1`, -8.0 ps on `7a19482`), on a timing NCO phase sum in `snf_interp` and a product of the path span in `snf_dwell`, and the hand-off and agreement-check merges after `7a19482` were synthesized unit by unit only.
- Layout: `snf_regs` and `snf_dwell` missed after two attempts each, and most units are not laid out.
- Netlist top tests ran only on the older `a92abdc` netlist.
- Formal: `snf_out` and `snf_out_data` are bounded proofs and `snf_regs` is k-induction.
- Coverage: line and branch figures come from the unit benches only, and test-plan rows that name known failures are reported without failing.
- `snf_symbol_hyp.sv`, `snf_dwell_path.sv` and `snf_symbol_bank.sv` are past the 600-line split guideline, and the main finger's hypotheses are formed twice.
- Channel control holds four serial restoring divides of its own (two in `snf_dwell_refine`, one each in `snf_dwell_fraction` and `snf_dwell_bias`), where one shared divider could serve them, because each was added with its own latency budget.
