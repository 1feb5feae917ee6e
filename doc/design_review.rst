Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and were given only the requirements and the plan. They worked concrete
cases through the plan and reported the faults they could show. A second
reading of the plan against the requirements added four more cases (R-1 to
R-4), and the verification work on the top level found nine more (R-5 to
R-13). A later reading of the time stamp accuracy rule and of the acquisition changes gave DR-12 to DR-17.
The table keeps each case, its severity, how the plan or the design was
changed, and the test or run that covers it. A test named here is in
``make test`` unless the status column says otherwise, and the status says
what the last run of that test showed.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 28 16 12

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - DR-1
     - A burst ends with its report, but the only way out of ``TRACK`` was
       loss of lock, so a second burst at the same code phase after a short
       guard is never handed off and pending registers never reach a
       boundary.
     - high
     - Every burst end (report, unique-word miss, truncation, abort) releases
       the fingers, restores the search centre and enters ``SEARCH`` within a
       fixed latency, which the interface gives as the guard time.
     - ``dwell_bursts``, ``top_back_to_back``
     - passes
   * - DR-2
     - A 256-chip preamble cannot be acquired by a 1,024-chip filter, and the
       triggered reference used chips that do not exist.
     - high
     - The filter length M is a register in 64-chip segments, and the
       triggered reference is the preamble's first M chips. A working
       256-chip setting is stated.
     - ``acq_m128``, ``top_preamble_256``
     - unit passes. The top test acquires every burst but fails on the
       first burst's frequency word (known issue)
   * - DR-3
     - At SF 4 the finger integrators dump the last unique-word symbol and
       the first data symbols on the old phase before the symbol phase is
       set, so data symbol 0 is wrong or the deskew waits for products that
       never come.
     - high
     - The winning hypothesis supplies the main finger's symbols until the
       finger's own integrators have two whole symbols on the new phase.
       Deskew entries carry a valid bit per finger and a finger joins from
       its second whole symbol.
     - ``symbol_sf4_two_fingers``, ``symbol_sf4_late_uw``, ``symbol_join_mid_burst``, ``top_backpressure``
     - passes
   * - DR-4
     - With two equal paths the main finger flips between them, so the FLL
       pairs dumps of unrelated phase and the path-search window jumps.
     - high
     - The main finger is chosen at hand-off and changes only when it is
       released. A change discards the next FLL cross product, erases the
       spanning symbol and restarts the path search.
     - ``car_fll_discard``, ``symbol_join_main1``, ``top_paths_merge_split``
     - passes
   * - DR-5
     - Accumulator banks split by offset parity collide when the window moves
       by one offset, and a backward move reads cells whose writes are in
       flight.
     - high
     - Eight banks interleaved on the low three offset bits, N a multiple of
       8, write lag 3, moves of at most one offset per dwell, and an
       assertion of one access per bank per cycle.
     - ``acq_ppm_plus``, ``acq_ppm_minus``, formal job ``snf_acq_accum`` (bounded, depth 16)
     - passes
   * - DR-6
     - At N = 64 the shadow reference cannot take 64 to 96 new chips in one
       dwell at one chip per cycle, so dwells use a partly stale reference.
     - high
     - At each swap the shadow copies the new active reference and shifts in
       N/2 chips (N at a round step) at two chips per cycle.
     - ``acq_n64_full_rate``
     - passes
   * - DR-7
     - The preamble formula left out the filter fill, run alignment, rounds
       and hand-off, so it was about half the worst case.
     - medium
     - Periodic and triggered formulas with every term are given in the
       interface specification.
     - ``top_preamble_formula``
     - passes since the search rounds are streamed (R-5). At the worst
       alignment the hand-off still needs more than the formula's last term
       (known issue)
   * - DR-8
     - The FLL ran until the unique word, so modulated unique-word symbols
       drove the frequency outside the AFC's range.
     - medium
     - The FLL runs for a programmed number of dumps and then holds until
       the AFC starts at the unique word.
     - ``car_fll``, ``car_fll_restart``
     - passes
   * - DR-9
     - A hypothesis one or two chips early also matches the unique word and
       finishes first, so every burst starts early.
     - medium
     - After the first match, every hypothesis that completes within the
       next SF - 1 chips is compared and the largest soft correlation wins.
     - ``burst_wrap``, ``burst_rule``, ``symbol_sf100_between``, ``symbol_sf1000_between``, ``top_timing_sf16``, ``top_timing_sf1000``
     - passes. The SF 1,000 top test is one chip off at Kρ = 2.0, inside
       its bound of 11 chips (DR-12)
   * - DR-10
     - With the sink stalled and the FIFO full, a new burst can reserve no
       report room, so it leaves neither symbols nor a truncation code.
     - medium
     - A burst that cannot reserve room is counted, and the first free room
       goes to a summary report with the first lost sequence number and the
       count.
     - ``out_lost``, ``out_lost_edge``, ``out_lost_slow``, ``top_sink_stall``
     - passes
   * - DR-11
     - The DC and AGC recurrences held two 32-bit adds in one cycle.
     - low
     - Carry-save DC loop with one carry-propagate add, and AGC power summed
       over 16 samples before each average update.
     - ``make synth DESIGN=snf_frontend``
     - met, worst slack +193.8 ps at the slow corner
   * - DR-12
     - A per-burst bound set at the ideal estimator's 99.9th percentile
       fails a correct design on noise. At SF 256, -3 dB and K = 11 the
       ideal estimator is one chip off in 0.09% of bursts, and a receiver
       with 0.5 to 0.9 dB of implementation loss in 0.17 to 0.27%, so random
       seeds fail.
     - high
     - Each burst is checked against the truth only at a 10\ :sup:`-6`
       tail with a 2 dB margin for the loss, and the 99.9% figure is a
       statistical target over 1,000 bursts. Every top-level test also
       replays the chips and decisions of the boundary bank through the
       model's bank and requires the same boundary.
     - ``make target-stamp``, the per-burst bound and the bank replay in
       every top-level test
     - the bound and the replay run in every ``tb_top`` test with bursts.
       ``make target-stamp`` was run with 2 bursts per point only: one
       SF 65,536 burst lies outside its bound (time stamp 42,708 samples
       off), so the target is not met (known issue)
   * - DR-13
     - The stated accuracy counted unique-word phase changes that an
       estimator started after the alignment never sees. At SF 1,000 and
       -6 dB with 8 unique-word and 16 data symbols it sums about 7.5
       changes, not 12 (94.7% of bursts on the true chip, not 98.6%), and
       with one data symbol none.
     - high
     - The stated accuracy is that of the estimator built, and K counts only
       the changes it sums, those between data symbols.
     - ``make target-stamp`` (SF 1,000), ``top_stamp_one_symbol``,
       ``top_stamp_no_transition``
     - both tests pass. At the SF 1,000 point of ``make target-stamp``
       (2 bursts only) the model puts 94.1% on the true chip and the RTL 0
       of 2 (known issue)
   * - DR-14
     - With two equal paths 3 chips apart at 10 dB total chip SNR and K = 2,
       a ρ from the total SNR gives Kρ = 20, but the main finger's SINR is
       about -0.8 dB (Kρ = 1.7) and 7% of bursts land a chip off. With the
       paths in phase the chip-level model gives 25%, because the other path
       is a few bounded chips rather than Gaussian noise.
     - high
     - The curves are summed over the fingers in lock, and ρ is the sum of
       the fingers' chip SINRs from the channel's taps, the other paths
       counting as interference. The per-burst bound takes each other path
       at twice its power and a Chernoff form that holds for bounded
       interference.
     - ``make target-stamp`` (SF 16, two paths), ``top_path_sf4_d3`` to
       ``top_path_sf1000_d31``
     - ``top_path_sf1000_d3`` to ``_d31`` pass within their bounds (the
       other path tests were not run with this scoreboard). The SF 16 point
       of ``make target-stamp`` put 2 of 2 bursts on the true chip, and the
       full run is outstanding
   * - DR-15
     - Triggered search was refused with two or more levels, yet a long code
       (a degree-20 Gold pair repeats only every 10\ :sup:`6` chips or so)
       can be acquired in triggered mode alone. With one level at
       10\ :sup:`-4` false alarms per cell and N = 256, a false hand-off
       follows about one dwell in three, and the channel is deaf while it
       tracks noise.
     - high
     - A triggered search stops its stream at a level-1 pass and places every
       verify level from idle on the candidates' code phase, so it hands off
       through the tree. No legality rule refuses triggered search with L of
       2 or more.
     - ``dwell_triggered``, ``top_dbpsk_long_trig_tree``,
       ``top_event_verify_reload``
     - passes
   * - DR-16
     - A path run over the preamble at the 256-chip settings (M = 128,
       N = 64, SF 4) that starts at the hand-off with a ±32-chip dwell ends
       32 chips into the unique word, and a second dwell lies wholly inside
       it. From SF 64 on, no hypothesis sees a whole preamble symbol after
       chip 224, so the first symbol of the unique word has no phase
       reference.
     - medium
     - A path run may correlate the whole preamble reference only inside
       the pull-in term of the preamble formula, or in a term of its own,
       and is anchored on symbols otherwise. The formula keeps one preamble
       symbol as the phase reference of the unique word.
     - ``top_preamble_256`` swept over the alignment,
       ``top_sf4_rate1_two_paths``, ``top_path_sf4_d17`` to
       ``top_path_sf1000_d17``, ``acq_path_whole``
     - partly resolved. The preamble length gains a term of its own for the
       preamble run, one dwell of the whole reference that reads from finger
       0's first chip on, and every later path run is anchored on symbols.
       The channel cannot see the preamble length, so the preamble run is made
       after every hand-off, and with a shorter preamble its end reads the
       unique word. The path tests get their finger 3,584 samples after the
       hand-off. ``top_preamble_256`` was not run again, and
       ``top_sf4_rate1_two_paths`` still fails on bit errors of the
       combining (known issue).
   * - DR-17
     - The hand-off takes about 125 to 200 chips from the end of the
       detecting dwell to the first chip of finger 0, while the preamble
       formulas leave it N/2 chips, so at the worst alignment of a burst
       against the rounds the pull-in and the phase reference of the first
       unique-word symbol are cut short.
     - high
     - The hand-off arithmetic starts on peak 0 beside detection, peak 0 is
       handed off on its own verdict 7 cycles after the result, the code jump
       takes 13 cycles for a degree-5 code instead of 100, and finger 0 is
       armed before its jump ends. The carrier fraction takes two bits per
       step, the carrier word goes out as soon as it is in, and finger 0
       starts once the word has entered the frontend filter, 60 or 61
       samples after the deciding dwell at one sample per cycle and 30 or 31
       at one every other cycle, so the formulas hold for N of at least 61
       and 31. The lag of finger 0's first chips behind the new word is
       taken off the first FLL update (FLL bias in the channel control
       guide).
     - ``dwell_level1_half``, ``dwell_fraction``, ``car_fll_bias``,
       ``top_preamble_256``, ``top_preamble_256_rate1`` (both swept over the
       alignment and checked with ``+handoff_check=1``),
       ``top_preamble_256_offset``, ``top_preamble_256_rate1_offset``
     - passes at both rates; ``top_preamble_256_offset`` and
       ``top_preamble_256_rate1_offset`` are known failures (verification
       guide, Known issues)
   * - R-1
     - With a code period of 31 chips and SF 31, the path search finds the
       main path's aliases 31 chips either side and gives them fingers whose
       symbol index is wrong by one, so the combiner mixes neighbouring
       symbols.
     - high
     - Candidates are compared with the fingers modulo the code period, so an
       alias of a finger is never assigned.
     - ``dwell_paths_short``
     - passes in the unit bench. At the top level the half-amplitude second
       path of the ``top_path_sf4`` to ``top_path_sf64`` tests gets a finger
   * - R-2
     - At SF 65,536 the residual frequency after acquisition (up to half a
       bin) turns by 32 cycles per symbol, and the FLL cannot reduce it below
       the 1/8 cycle per symbol that the unique word needs.
     - high
     - The FLL sums 4, 16, ... prompt dumps coherently (``FLL.STEPS``) and
       takes the angle between sums with a CORDIC. It raises the length only
       after 2\ :sup:`K1+1` updates, when the error is well inside the range
       of the next length, and the rate restarts at each step.
     - ``car_fll_steps``, ``car_fll_steps_seed13``, ``top_sf65536``,
       ``make target-long-sf``
     - unit tests pass. ``top_sf65536`` finds the unique word with the
       carrier at a bin edge and passes, its time stamp 89 samples off at
       Kρ = 0.03, inside the bound of 924 chips (DR-12). In
       ``make target-long-sf`` the carrier at SF 65,536 is within 1/8 cycle
       per symbol for only 1 of 5 bursts (known issues)
   * - R-3
     - At SF 16 with the true boundary at hypothesis 0, hypothesis 15 matches
       one chip early and is the last of the 16 to finish its symbol, so it
       is chosen before hypothesis 0 is compared.
     - high
     - The comparison window after the first match is SF - 1 chips and runs
       across the wrap of the hypothesis index and the symbol count.
     - ``burst_wrap``
     - passes
   * - R-4
     - Shadow writes made while an update is pending mix two sets at the
       boundary, and the legality check passes each value alone.
     - medium
     - Shadow writes return PSLVERR while an update is pending, a cancel bit
       drops the pending set, and the pending state is visible in
       ``STATUS``.
     - ``regs_errors``, ``regs_cancel``, ``top_update_in_burst``
     - passes
   * - R-5
     - Every search round was a separate run that waited for detection and
       took the 576-sample long start, so rounds did not tile the code period
       and a preamble of the formula's length was missed.
     - high
     - Periodic search runs as a stream of rounds with one result each, the
       next round's first dwell keeps the last reference, detection of a
       round runs while the next accumulates, and a verification run is
       queued behind the running round or placed by a start index when its
       reference must be reloaded.
     - ``acq_stream_p127``, ``acq_stream_long``, ``acq_queue_rounds``,
       ``acq_verify_reload``, ``dwell_reload``, ``top_preamble_formula``,
       ``top_round_short_last``, ``top_round_long_first``,
       ``top_verify_stream``
     - passes
   * - R-6
     - The path search correlated the first SF chips of the reference with no
       symbol anchoring, so at SF 4 the path cells were noise.
     - high
     - The path reference is one symbol of the main path from a symbol
       boundary, and the run is placed so that every offset within 32 chips
       of the main path sees that symbol. A new path finger starts from the
       main finger's NCO frequency.
     - ``acq_path_sf4`` to ``acq_path_sf1000``, ``dwell_paths_sf4``,
       ``dwell_paths_sf1000``, ``top_path_sf4_d3`` to
       ``top_path_sf1000_d31``, ``top_sf4_rate1_two_paths``
     - units pass. Path runs now put a symbol in every segment and take
       their threshold from the statistics of path cells, and the
       half-amplitude path of ``top_path_sf4_d3`` to ``top_path_sf64_d31`` is
       found in the first run. ``make target-rake`` met 2 dB (3.40 dB on
       ``0144e5d``). ``top_sf4_rate1_two_paths`` fails (known issue)
   * - R-7
     - A symbol phase command moved ``GEN_ACQ`` after channel control had
       slewed it onto a symbol boundary, so a path run started one chip off
       and the engine stopped on ``a_path_boundary``.
     - high
     - Channel control checks ``chip_in_sym`` again before it presents the
       run and starts over with a new copy when it is not 0. It also takes
       the command pulse, which ``chip_in_sym`` shows only two cycles later,
       and does not present the run in the cycle of a command or the cycle
       after it.
     - ``dwell_paths_sf32_p23_sym``, ``dwell_paths_sf17_sym``,
       ``dwell_paths_sf16_sym_late``, ``dwell_paths_sf17_sym_late``,
       ``top_path_rake_s216``, ``top_random_s8``, ``top_ber_short``
     - units and ``top_path_rake_s216`` pass, ``top_ber_short`` not run on
       this change
   * - R-8
     - A noise-free or very strong correlation peak saturates several cells,
       and the peak list names the earliest of equal cells, so the hand-off
       lands one sample early.
     - medium
     - A run of equal cells is named by its centre.
     - ``acq_stream_saturated``, ``top_dll_scurve_saturated``
     - passes
   * - R-9
     - With a boundary far from the nearest of the 16 symbol hypotheses, the
       time stamp of data symbol 0 stays up to SF/32 chips off, because the
       timing loop moves one chip per update.
     - high
     - The stamp is now projected back from the frame tracked at the last
       data symbol, which fixes the one-chip cases. A finer timing estimate
       after the unique word is not built.
     - ``burst_track``, ``top_dqpsk_long_trig``, ``top_dbpsk_long_trig``,
       ``top_random_s4``, ``top_random_s5``, ``top_sf65536``
     - passes. The large-SF tests are judged by the bound of DR-12, where
       Kρ is below 0.4 and the errors of up to 45 chips are inside it
   * - R-10
     - Triggered search with two or more levels on a long code never hands
       off, because the verify runs need the fixed reference, which the long
       code shows only once per burst.
     - high
     - Replaced by the fix of DR-15: a triggered search places each verify
       level from idle, and legality rule 16 is withdrawn.
     - ``dwell_triggered``, ``top_dbpsk_long_trig_tree``
     - passes
   * - R-11
     - After a burst shorter than the matched filter, triggered search hands
       off again on the burst's own preamble still in the filter, and with a
       short unique word reports a false complete burst.
     - medium
     - The interface rules that the first search after a burst end starts
       max(2M, 640) samples after the end event, and channel control gives
       that search run this start index.
     - ``top_trig_short_burst``, ``top_random_s13``, ``dwell_bursts``,
       ``dwell_bursts_m128``
     - passes
   * - R-12
     - An ``AGC_SHIFT`` of 0 or 1 makes the AGC oscillate or diverge, and
       the FLL gain varied by up to eight times with the dump amplitude.
     - medium
     - The legality check rejects an ``AGC_SHIFT`` below 2, and the FLL
       takes the angle between dump sums with the CORDIC.
     - ``fe_agc_fastest``, ``regs_legality``, ``car_fll_level``
     - passes
   * - R-13
     - At SF 4 a one-chip timing step onto a finger's start chip drops that
       finger for three data symbols.
     - medium
     - A finger also starts a symbol at the first chip whose symbol index is
       one above the running symbol's, so a step that skips the start chip
       loses no symbol.
     - ``symbol_sf4_step_on_start``, ``symbol_sf4_step_four_phases``
     - passes
