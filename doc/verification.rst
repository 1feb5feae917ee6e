Verification
============

Sunfish-DSSS is verified at two levels. Each unit has its own bench under
``dv/unit/``, and ``snf_top`` is driven through its ports by the top-level
testbench in ``dv/top/``. Both levels take their expected values from one
transaction-level reference model in ``dv/model/``, which is written from the
interface specification and the unit sections, never from the RTL.

Reference model
---------------

The model is a Python package, ``dv/model/snf_model``, that needs NumPy and
SciPy. It has two modes.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Module
     - Contents
   * - ``code.py``
     - Gold pair and stored code sequences, and the stored-code word layout
       of the ``CODE`` window
   * - ``fixed.py``
     - Bit-exact arithmetic: 4-bit requantization, the 16 matched-filter
       segment sums for a reference and an alignment, the radix-4 FFT (exact
       DFT-4, twiddle from the 16-bit table with rounding, exact DFT-4),
       energy with the magnitude shift and saturation, the saturating
       accumulation over dwells with the first-dwell rule, the peak list with
       one-chip suppression and its tie rules, the noise sum, verify-mode
       capture, the 12-stage CORDIC and the soft-decision rule
   * - ``floating.py``
     - Theory: differential detection BER of DBPSK and Gray DQPSK against
       Eb/N0 and chip SNR, acquisition Pd and Pfa for K noncoherent dwells of
       an M-chip filter with the 16-bin FFT and the threshold for a given
       false-alarm rate per cell, and the early-late S-curve of both
       discriminators for rectangular and RRC chips

The fixed-point mode is vectorized, so a run of a few thousand samples checks
in about a second. Chip SNR is Ec/N0 after the chip matched filter, so
Eb/N0 = Ec/N0 x SF for DBPSK and Ec/N0 x SF / 2 for DQPSK.

The peak list is modelled as it streams past in offset order. A new offset is
dropped when a listed entry within two offsets outranks it; otherwise it
removes the listed entries within two offsets that it outranks and is inserted
by rank into the eight entries. ``fixed.peak_list_greedy`` gives the other
reading (global rank order with suppression), and ``check_acq.py`` says when
the RTL matches that one instead.

Checkers
~~~~~~~~

Unit benches call these as ``post`` commands. Each exits 0 only when at least
one item was compared and every item matched, and prints what it compared and
the first mismatches.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Command
     - Reads and compares
   * - ``python3 dv/model/check_acq.py {dir}``
     - ``acq_stim.txt`` and ``acq_rtl.txt``: dwell starts and reference
       phases of every run, FFT outputs of every sample inside a dwell, and
       final cells, noise sum, peak list and verify captures of every result
   * - ``python3 dv/model/check_cordic.py {dir}``
     - ``cordic.txt``: magnitude and phase of every vector
   * - ``python3 dv/model/check_plant.py {dir}``
     - ``chan_samples.txt`` and ``chan_truth.txt``: BER of an ideal receiver
       with known timing and carrier against theory
   * - ``python3 dv/model/check_scurve.py {dir}``
     - ``scurve.txt``: measured discriminator against the model S-curve

``check_acq.py`` also accepts ``verify <run> <i> <offset> <bin>`` lines in
``acq_stim.txt``. A ``capture`` line without its verify location is an error,
because the expected capture cannot be computed without it. FFT lines for
samples outside every dwell are counted and reported but not compared. The
reference phase and start of every dwell are checked against the rules of
``doc/units/acq.rst``: N/2 chips per dwell in periodic mode, always 0 in
triggered mode, the symbol anchoring in path mode, and the takeover rule
between two runs that follow each other without a gap.

Self-test
~~~~~~~~~

``python3 dv/model/test_model.py`` checks the model against independent
references and prints ``TEST PASSED``:

- the FFT against ``numpy.fft`` within the bound of its rounding steps;
- the CORDIC phase against ``atan2`` within 2 LSB for vectors of magnitude
  1,024 and above, and its magnitude against the CORDIC gain;
- both BER formulas against a Monte-Carlo run of the floating model;
- the Pd formula against a Monte-Carlo run of the FFT detector;
- peak-list, tie, path-mode and capture rules on small hand cases;
- the reset Gold code (m-sequences and three-valued cross-correlation);
- both checkers on model-made files, and their failure on planted
  differences.

Top-level testbench
-------------------

The testbench is plain SystemVerilog classes in the package
``tb_top_pkg`` (``dv/top/tb_top_pkg.sv``), one class per ``.svh`` file, and
the module ``tb_top``. Bulk stimulus uses ``$urandom`` seeded from ``+seed``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Class
     - Role
   * - ``tb_settings``
     - All test parameters, read from plusargs, the preamble formula and the
       guard time of the interface specification, and the detection
       thresholds for a false-alarm rate per cell
   * - ``tb_code``
     - Gold pair or random stored code, and the ``CODE`` word layout
   * - ``tb_transmitter``
     - Bursts of preamble, unique word and random data, differentially
       encoded with the Gray map, spread at any SF from 4 to 65,536 and any
       code period
   * - ``tb_channel``
     - RRC chip waveform (roll-off 0.35, span 8 chips), chip-rate offset,
       up to four paths with delay, complex gain and delay drift, carrier
       offset, AWGN at a chip SNR, gaps between bursts; writes the truth
   * - ``tb_front_end``
     - 12-bit quantizer and sample driver at a programmable rate of up to
       one sample per cycle; keeps the DUT's sample count across resets
   * - ``tb_apb_host``
     - APB4 setup and access phases, waits for ``PREADY``, records
       ``PSLVERR``
   * - ``tb_axis_sink``
     - Random or stalled ``TREADY``, checks that a stalled word holds still
   * - ``tb_scoreboard``
     - Parses data words, ``TKEEP``, reports and ``TLAST``, scores decisions
       against the transmitted bits, accounts for every burst and sequence
       number, and checks every report field it can know
   * - ``tb_registers``
     - Programs the shadow set, the stored code and the update request

The channel evaluates the RRC-shaped chip waveform at each sample time, which
is fractional resampling with an ideal interpolator. A chip-rate offset of
p ppm makes the chip period 2 / (1 + p 10^-6) samples. A carrier offset is
given in Doppler bins (chip rate / 1,024). The chip amplitude is chosen so
that each rail has an RMS of 300 LSB unless ``+amplitude`` is given.

Unless a test sets them, the testbench programs every level threshold for
10\ :sup:`-8` false alarms per cell (``+pfa``), computed as
``floating.acq_threshold_register`` does, and a unique word of 32 bits with
2 errors allowed. With 4,096 cells per search run, the default reset
threshold would give about one false hand-off per run. The unique-word
timeout is set to cover the preamble, the unique word and 16 symbols. A gap
between bursts is never shorter than the guard time of 128 cycles plus the
largest path delay.

The scoreboard matches a report to the transmitted burst whose first chip of
data symbol 0, on any path, lies within 2 samples of the time stamp. It then
checks the symbol count (all symbols for a complete burst, fewer for a
truncated one), the soft values (one or two per symbol, -31 to +31, unused
bytes 0), the bit decisions, the erasure count, the code phase at data symbol
0 and the frequency word (within half a bin of the channel's offset). A
unique-word miss, and a truncation that ends a burst before its time stamp,
have words 2 to 4 at 0, so they cannot be matched. The scoreboard checks
those words and counts the report as a hand-off without a burst of its own.
At the end every transmitted burst must have exactly one report or be covered
by a lost-burst summary, and it must be complete unless the test provokes
truncations (``top_sink_stall``). Sequence numbers must run without a gap, and
the statistics counters must agree with the stream. A burst that is still
open when the samples stop (a hand-off on the final noise) is not a failure,
and then ``HANDOFFS`` and ``BURST_SEQ`` count it too.

A cycle watchdog ends a hung test with ``TEST FAILED: watchdog``. Every test
prints its progress and counts its checks, and a test with no checks fails.

Files written for the model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every test writes two files into its work folder.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Lines
   * - ``chan_samples.txt``
     - ``<channel index> <i> <q>``, the quantized samples in order
   * - ``chan_truth.txt``
     - ``channel`` (ppm, carrier in cycles per sample, phase, chip SNR,
       amplitude, noise sigma, roll-off, span), ``path <p> delay <samples>
       gain <re> <im> drift <ppm>``, ``code gold ...`` or ``code stored
       <period> <words>``, then per burst ``burst`` (start of chip 0 in
       samples, format, lead chips, preamble, UW and data symbols),
       ``uwbits``, ``databits`` and ``data0 <burst> <path> <sample time>``

The DUT counts samples from the first one after reset, so DUT index n is
channel index n plus the channel index of that sample.

Running the tests
-----------------

Tests are listed in ``dv/model/model.tests`` and ``dv/top/top.tests`` in the
format of ``dv/tests.list``. The benches are ``tb_top`` (file list
``dv/top/tb_top.f``, which starts with ``-f rtl/snf.f``) and ``tb_plant``
(``dv/top/tb_plant.f``), which holds only the plant classes and needs no DUT.
The model self-test is registered with the bench ``python``, for which the
runner is to run the ``pre`` command alone and pass on exit 0. Until the
runner knows that bench, run the self-test by hand.

Test plan
---------

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Feature or corner case
     - Test
     - Checked
   * - DQPSK burst at SF 16, 100 ppm chip-rate offset
     - ``top_dqpsk_sf16_ppm``
     - decisions, report fields, statistics
   * - DBPSK and DQPSK with a short code (period 127)
     - ``top_dbpsk_short_code``, ``top_dqpsk_short_code``
     - as above
   * - DBPSK and DQPSK with a long code (period 262,143), triggered search
     - ``top_dbpsk_long_trig``, ``top_dqpsk_long_trig``
     - as above
   * - SF 4 at one sample per cycle, exactly once from data symbol 0, a
       second path 3 chips ahead of the main path
     - ``top_sf4_rate1_two_paths``
     - every symbol once and in order (zero bit errors), stamp on a path
   * - SF coprime to the code period (17 and 1,023)
     - ``top_sf_coprime``
     - as above
   * - SF 65,536
     - ``top_sf65536``
     - as above
   * - Symbol timing with the true boundary between hypotheses
     - ``top_timing_sf16`` (half-chip delay), ``top_timing_sf1000`` (31 lead
       chips and a half-chip delay)
     - as above
   * - Back-to-back bursts at the guard time
     - ``top_back_to_back``
     - as above, with a gap of 64 chips
   * - 256-chip preamble, M = 128, N = 64, K1 = 1, L = 1, period 31
     - ``top_preamble_256``
     - every burst received
   * - Preamble at the formula's length, alignment swept over four bursts
     - ``top_preamble_formula``
     - every burst received
   * - Doppler exactly between two bins
     - ``top_doppler_bin_edge``
     - every burst received, frequency word
   * - Two paths merging and splitting (path 1 drifts across path 0)
     - ``top_paths_merge_split``
     - decisions over the crossing
   * - A sample skipped or repeated while a finger is mid-dwell
     - ``top_dqpsk_sf16_ppm``, ``plant_dbpsk_stored`` (200 ppm)
     - at 100 ppm the chip timing slides by one sample every 10,000 samples,
       so a finger meets a skipped or repeated sample inside its dumps
   * - Sink stalled across several bursts, then released
     - ``top_sink_stall``
     - every burst accounted for by data, truncation code 1 or a summary
   * - Random AXI backpressure
     - ``top_backpressure``
     - stream stability, decisions
   * - Register write and update request during a burst
     - ``top_update_in_burst``
     - new data length only from the next burst, ``UPDATE_PENDING``,
       PSLVERR on shadow writes while pending, RW write acts at once
   * - Reset alone
     - every ``tb_top`` test
     - starts from reset
   * - Reset in mid-traffic, with an APB access and a sample in the first
       cycle after reset
     - ``top_reset_mid_burst``
     - outputs in reset, ``PREADY`` and ``ID`` in that cycle, sample count
       and sequence numbers restart, later bursts received
   * - APB error responses and register kinds
     - ``top_apb_errors``
     - reset values, unmapped and read-only PSLVERR, byte strobes, legality
       rules in order, request with cancel, stored-code and pending rules,
       W1C and ``o_irq``
   * - DLL S-curve, both discriminators
     - ``top_dll_scurve_power``, ``top_dll_scurve_dot``
     - shape within 2% and zero within 1/64 chip (``check_scurve.py``)
   * - Short BER smoke run
     - ``top_ber_short``
     - at most 12 errors in 4,000 bits at 1.5 dB above the ideal 1e-3 point
   * - Plant against theory
     - ``plant_dqpsk_sf16``, ``plant_dbpsk_stored``
     - ideal receiver BER within a 4-sigma interval of theory, allowing
       0.1 dB for the plant's pulse table and quantizer
   * - Scoreboard accepts a correct stream and catches planted faults
     - ``plant_scoreboard_self``
     - a flipped bit, a repeated burst, a sequence gap, a stamp 3 samples
       off and missing bursts are all caught

No functional coverage is collected yet. The cover points are the conditions
in the table, which the listed tests create by construction.

Performance targets
-------------------

The long runs are scripts under ``dv/top/`` that build ``tb_top`` into
``build/targets/`` and print the measured figure next to the target.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Script
     - Target
     - Method
   * - ``target_ber.py``
     - DQPSK BER at most 1e-3 at SF 16 and 100 ppm, 1.5 dB above the ideal
       Eb/N0, over 200,000 bits
     - scoreboard bit errors of 5-burst runs
   * - ``target_acq.py``
     - Pd at least 0.9 at 1e-4 false alarms per cell, 1.0 dB above the
       model's SNR, 1,000 bursts per point, at the bin centre, the bin edge
       and the bin edge with a quarter-chip timing error
     - triggered search with K1 = 1 and L = 1, so one cell sees each
       preamble; threshold from ``floating.acq_threshold_register``; a
       detection is a report matched to the burst
   * - ``target_rake.py``
     - rake gain at least 2 dB with two equal paths 3 chips apart
     - equivalent Eb/N0 of the measured BER, two paths against one
   * - ``target_dll.py``
     - S-curve within 2% of the model, zero crossing within 1/64 chip
     - DLL off, noise-free channel, ``NUDGE`` sweep read through ``DISC``,
       scale fitted

Status
------

The last full run of ``make test`` on this revision ran 162 tests: 152 passed
and 10 failed, and the 10 are the tests listed with their reasons in
``dv/known_failing.list``. Every unit test, the model self-test, the three
``tb_plant`` tests and 13 of the 23 ``tb_top`` tests pass. The top-level tests
that pass are ``top_dbpsk_short_code``, ``top_dqpsk_short_code``,
``top_sf_coprime``, ``top_dqpsk_sf16_ppm``, ``top_timing_sf16``,
``top_doppler_bin_edge``, ``top_back_to_back``, ``top_apb_errors``,
``top_reset_mid_burst``, ``top_update_in_burst``, ``top_backpressure``,
``top_sink_stall`` and ``top_ber_short``. The failing ones are:

- data symbol 0 one chip off in the code phase and time stamp
  (``top_dqpsk_long_trig``, ``top_dbpsk_long_trig``,
  ``top_paths_merge_split``);
- time stamps far outside 2 samples at SF 1,000 and SF 65,536
  (``top_timing_sf1000``, ``top_sf65536``);
- bursts missed with a 256-chip preamble or a preamble of the formula's length
  (``top_preamble_256``, ``top_preamble_formula``);
- no finger on the second path at SF 4 (``top_sf4_rate1_two_paths``);
- DLL S-curves 16.8 % and 23.3 % off the model, against a 2 % target, with the
  cause not yet found (``top_dll_scurve_power``, ``top_dll_scurve_dot``).

``make target-ber`` was run and met its target (BER 1.1e-4 over 200,000 bits
at the ideal Eb/N0 plus 1.5 dB). ``make target-rake`` was run and measured a
rake gain of 0.0 dB against 2 dB, because the second path gets no finger.
``make target-acq`` and ``make target-dll`` have not been run.

Open questions
--------------

These are not settled by the specification, and the tests named are blocked
or built on the stated assumption.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Question
     - Test
   * - Peak list: streaming or global suppression, and whether an entry
       pushed out of the list still suppresses its neighbours
     - ``check_acq.py`` peak lines
   * - Tie rule of the verify capture, and whether offsets wrap there and in
       the suppression
     - ``check_acq.py`` capture lines
   * - Verify locations are not in the ``acq_stim.txt`` format
     - ``check_acq.py`` capture lines
   * - Meaning of ``slip`` in ``acq_stim.txt`` and its effect on the
       reference phase
     - ``check_acq.py`` with slip
   * - Reference phase progression in path mode
     - ``check_acq.py`` path mode
   * - Sign convention of the frequency estimate (assumed: the channel's
       offset)
     - every ``tb_top`` scoring test
   * - Reference of the fine timing field and format of the SNR estimate
     - not checked
   * - ``DISC`` format and normalization of both discriminators, and the
       sign of ``NUDGE``
     - ``top_dll_scurve_*`` fit the scale and the sign
   * - Placement of the 16 symbol-timing hypotheses relative to the hand-off
     - ``top_timing_*`` cannot force the worst boundary
   * - Whether the gap at 0x06C inside the configuration range is unmapped
     - not accessed
   * - Whether an update stays pending on an enabled channel that receives
       no samples
     - ``top_apb_errors``

Mutation testing
----------------

A mutant is a deliberate one-line fault in the RTL, planted to check that the
unit tests notice it. The faults are listed in ``dv/mutants/table.tsv`` and are
applied only to copies of ``rtl/`` and ``dv/`` under ``build/mutants/``, never
to the RTL itself. Every unit has drawn its share, so the table holds all 30
rows, 15 of them in control logic.

Running the mutants
~~~~~~~~~~~~~~~~~~~

Run every row with ``make mutants``. ``ID`` and ``UNIT`` select rows and ``J``
sets the number of jobs, at most 4 (for example ``make mutants UNIT=snf_code``).
``python3 dv/mutants/run.py --list`` shows the rows.

``run.py`` first builds an unchanged copy in ``build/mutants/base/`` and runs
every test that the selected rows name. A test that fails there does not judge
any mutant. For each row it then copies ``rtl/`` and ``dv/`` into
``build/mutants/<id>/``, puts the new text on the row's line, builds the bench
with the Verilator flags of ``dv/run_tests.py`` and runs the row's tests. It
prints one line per row and a summary, writes ``build/mutants/results.tsv`` and
fails unless every row is killed or waived.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Result
     - Meaning
   * - killed
     - A test fails by a check (``TEST FAILED``), an assertion or the
       testbench's cycle watchdog
   * - survived
     - Every test passes
   * - waived
     - Survived and is listed in ``dv/mutants/waivers.tsv``, and eqy proves
       the unit unchanged when the waiver asks for a proof
   * - no build
     - Verilator cannot build the mutant
   * - line gone
     - The line no longer reads as the row's old text, so no fault is applied.
       When an edit above a drawn line only moves it, the row's line number
       is changed to follow the same text (M05 moved from line 160 to 175 of
       ``snf_frontend.sv``), and the row stays.
   * - timeout
     - A test ran 20 times longer than on the clean copy (at least 60 s), or
       a build or a proof ran over its limit
   * - error
     - A simulator error, a crash, a log without ``TEST PASSED`` or an eqy
       error
   * - no test
     - Every test of the row fails on the clean copy

A build error or a timeout is never a kill.

Drawing rows
~~~~~~~~~~~~

Rows are added by ``dv/mutants/draw.py`` once a unit's own tests pass::

    python3 dv/mutants/draw.py --unit snf_code --count 4 --seed 1

The script runs the unit's tests on a clean copy and draws nothing if one of
them fails. It sorts the lines of the unit's files into control and datapath,
draws the lines of each class with ``shuf -n``, and picks the operator and its
place on the line with ``shuf`` too. ``shuf`` reads its ``--random-source``
from SHA-256 blocks of the seed and a label, so the same seed and the same
table give the same rows. ``--dry-run`` prints them without appending. The
control share of a draw is chosen to keep the table as close to half control
as it can be. A row names every test of the unit's list whose bench file list
holds the row's file.

``snf_interp`` and ``snf_finger`` share the bench ``tb_interp_finger``, so
they are drawn together as the unit ``snf_interp_finger``. No module has that
name, so an eqy waiver cannot be proved for its rows.

A line is control when it is an ``if``, ``case`` or ``for`` header or a case
item, when its expression holds a comparison or a logical operator, or when the
name it assigns ends in a control word such as ``valid``, ``ready``, ``busy``,
``done``, ``start``, ``load``, ``count``, ``pos``, ``last`` or ``pointer``
(after dropping ``_r``, ``_nxt`` or ``_q``). The full word list is
``CONTROL_WORDS`` in ``draw.py``. Every other assignment or ``return`` is
datapath. Comments, declarations, port lists, instances, generate constructs,
the assertions inside ```ifndef SYNTHESIS`` and lines that no operator fits are
never drawn. Neither is a file generated by a script, such as
``snf_frontend_sincos.sv``, whose 257 table entries would otherwise crowd out
the unit's logic.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operator
     - Fault
   * - ``add_sub``
     - A binary ``+`` becomes ``-``, or the reverse
   * - ``invert``
     - ``!( )`` around an ``if`` condition, the condition of a ``?:`` or a
       Boolean expression
   * - ``eq_ne``
     - ``==`` becomes ``!=``, or the reverse
   * - ``lt_le``
     - ``<`` becomes ``<=`` in a comparison, or the reverse
   * - ``gt_ge``
     - ``>`` becomes ``>=``, or the reverse
   * - ``and_or``
     - ``&&`` becomes ``||`` and ``&`` becomes ``|``, or the reverse
   * - ``constant``
     - A literal plus one (a sized literal at its maximum minus one)
   * - ``index``
     - A bit or element index plus one
   * - ``drop_term``
     - The right operand of a ``+``, ``-``, ``&``, ``|``, ``^``, ``&&`` or
       ``||`` is removed
   * - ``swap_ternary``
     - The two arms of a ``?:`` are swapped
   * - ``reset_value``
     - A value assigned under ``!i_rst_n`` is replaced (``'0`` and ``'1`` or
       ``1'b0`` and ``1'b1`` are swapped, anything else becomes ``'0``)

Rules
~~~~~

- The table is committed before any of its rows is run. ``draw.py`` only
  appends rows. A row is removed only when its mutant does not build or its
  line is gone. The only edit allowed to a row is to append the name of a test
  written for its survivor.
- A survivor gets a new test that checks a documented requirement, or eqy
  proves it equivalent. At most two rows are waived, each with its reason.
- A waiver with ``eqy`` in its proof column holds only while ``run.py`` can
  prove the unit unchanged. The proof reads both versions with ``read_slang``
  as ``make elab`` does, so assertions are left out, and the ASAP7 RAM macros
  are black boxes. Partitions are cut at registers, ports and macros.
  ``python3 dv/mutants/run.py --prove --id <id>`` runs the proof alone.
- A unit's share is drawn as soon as its own tests pass, without waiting for
  the top level.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Units
     - Share
     - Drawn
   * - ``snf_code``
     - 4
     - M01 to M04, seed 1
   * - ``snf_frontend``
     - 3
     - M05 to M07, seed 1
   * - ``snf_carrier``
     - 2
     - M08 and M09, seed 1
   * - ``snf_acq``
     - 5
     - M10 to M14, seed 2
   * - ``snf_interp_finger``
     - 4
     - M15 to M18, seed 2
   * - ``snf_symbol``
     - 3
     - M23 to M25, seed 3
   * - ``snf_burst``
     - 2
     - M26 and M27, seed 3
   * - ``snf_dwell``
     - 3
     - M28 to M30, seed 3
   * - ``snf_out``
     - 2
     - M19 and M20, seed 2
   * - ``snf_regs``
     - 2
     - M21 and M22, seed 2

To make a unit ready for a draw, add its file patterns and test list to
``UNITS`` in ``draw.py``. ``snf_symbol``, ``snf_burst`` and ``snf_dwell`` were
drawn last, once their RTL was final.

Results
~~~~~~~

These results come from one run of ``make mutants J=2`` on all 30 rows, which
took 37 minutes (2,210 s) on a busy shared machine, about 6 minutes of it in
the eqy proof of M02. Two jobs are what a CI machine with two cores can run.
All 139 tests that the rows name passed on the clean copy. Each row of the
third draw (M23 to M30) was also run once before any test was added for it,
with ``python3 dv/mutants/run.py --unit``, and two of them survived that run
(M23 and M29).

.. list-table::
   :header-rows: 1
   :widths: 8 14 26 11 13 10 18

   * - Row
     - Unit
     - Line
     - Class
     - Operator
     - Result
     - Caught by
   * - M01
     - ``snf_code``
     - ``snf_code_jump.sv:169``
     - control
     - ``eq_ne``
     - killed
     - 18 of 19 tests
   * - M02
     - ``snf_code``
     - ``snf_code.sv:70``
     - control
     - ``and_or``
     - waived
     - none, proved equivalent
   * - M03
     - ``snf_code``
     - ``snf_code.sv:64``
     - datapath
     - ``drop_term``
     - killed
     - ``code_gold_upper_bits``
   * - M04
     - ``snf_code``
     - ``snf_code_gen.sv:117``
     - datapath
     - ``constant``
     - killed
     - 19 of 19 tests
   * - M05
     - ``snf_frontend``
     - ``snf_frontend.sv:175``
     - control
     - ``invert``
     - killed
     - 10 of 10 tests
   * - M06
     - ``snf_frontend``
     - ``snf_frontend_agc.sv:236``
     - control
     - ``lt_le``
     - killed
     - ``fe_reset``
   * - M07
     - ``snf_frontend``
     - ``snf_frontend_rrc.sv:139``
     - datapath
     - ``index``
     - killed
     - 10 of 10 tests
   * - M08
     - ``snf_carrier``
     - ``snf_carrier_fll.sv:86``
     - control
     - ``drop_term``
     - killed
     - ``car_fll_restart``
   * - M09
     - ``snf_carrier``
     - ``snf_carrier_afc.sv:79``
     - datapath
     - ``constant``
     - killed
     - 6 of 7 tests
   * - M10
     - ``snf_acq``
     - ``snf_acq_fft.sv:202``
     - control
     - ``index``
     - killed
     - 11 of 11 tests
   * - M11
     - ``snf_acq``
     - ``snf_acq_ref.sv:157``
     - control
     - ``add_sub``
     - killed
     - ``acq_path_sf_odd``
   * - M12
     - ``snf_acq``
     - ``snf_acq_fft.sv:190``
     - datapath
     - ``add_sub``
     - killed
     - 8 of 11 tests
   * - M13
     - ``snf_acq``
     - ``snf_acq_peaks.sv:92``
     - datapath
     - ``constant``
     - killed
     - 7 of 11 tests
   * - M14
     - ``snf_acq``
     - ``snf_acq_accum.sv:60``
     - datapath
     - ``index``
     - killed
     - 11 of 11 tests
   * - M15
     - ``snf_interp_finger``
     - ``snf_finger.sv:200``
     - control
     - ``invert``
     - killed
     - 14 of 16 tests
   * - M16
     - ``snf_interp_finger``
     - ``snf_finger_lock.sv:99``
     - control
     - ``constant``
     - killed
     - ``finger_lock_power``, ``finger_lock_power_random``
   * - M17
     - ``snf_interp_finger``
     - ``snf_interp.sv:332``
     - datapath
     - ``index``
     - killed
     - 16 of 16 tests
   * - M18
     - ``snf_interp_finger``
     - ``snf_finger_lock.sv:133``
     - datapath
     - ``constant``
     - killed
     - 16 of 16 tests
   * - M19
     - ``snf_out``
     - ``snf_out_write.sv:253``
     - control
     - ``drop_term``
     - killed
     - 14 of 15 tests
   * - M20
     - ``snf_out``
     - ``snf_out_write.sv:171``
     - datapath
     - ``reset_value``
     - waived
     - none, waived by reason
   * - M21
     - ``snf_regs``
     - ``snf_regs.sv:85``
     - control
     - ``lt_le``
     - line gone
     - none
   * - M22
     - ``snf_regs``
     - ``snf_regs.sv:82``
     - datapath
     - ``constant``
     - line gone
     - none
   * - M23
     - ``snf_symbol``
     - ``snf_symbol_finger.sv:187``
     - control
     - ``invert``
     - killed
     - ``symbol_sf4_join_at_step``
   * - M24
     - ``snf_symbol``
     - ``snf_symbol_finger.sv:85``
     - control
     - ``invert``
     - killed
     - 13 of 15 tests
   * - M25
     - ``snf_symbol``
     - ``snf_symbol_decide.sv:173``
     - datapath
     - ``invert``
     - killed
     - 15 of 15 tests
   * - M26
     - ``snf_burst``
     - ``snf_burst_snr.sv:113``
     - control
     - ``constant``
     - killed
     - 9 of 9 tests
   * - M27
     - ``snf_burst``
     - ``snf_burst.sv:286``
     - datapath
     - ``constant``
     - killed
     - 8 of 9 tests
   * - M28
     - ``snf_dwell``
     - ``snf_dwell_fingers.sv:61``
     - control
     - ``invert``
     - killed
     - 8 of 16 tests
   * - M29
     - ``snf_dwell``
     - ``snf_dwell_path.sv:363``
     - datapath
     - ``reset_value``
     - survived
     - none
   * - M30
     - ``snf_dwell``
     - ``snf_dwell_runs.sv:50``
     - datapath
     - ``reset_value``
     - killed
     - 16 of 16 tests

In total 25 rows are killed, M29 survives, M02 and M20 are waived, and M21 and
M22 are line gone, so ``make mutants`` fails on M21, M22 and M29. The lines of
M21 and M22 moved down by one in a change of ``snf_regs.sv`` (they now read at
lines 86 and 83), and their rows have not been moved to follow them, so no
fault was applied to either. The table holds 15 control and 15 datapath rows.

Of the first draw (M01 to M09), the first run with the tests as they stood
when the rows were drawn killed six rows. Three rows survived and were
handled as follows.

- M03 drops the mask from ``fill_b``. ``doc/units/code.rst`` says that
  polynomial and fill bits at the degree and above are ignored, but ``tb_code``
  always cleared them. The new test ``code_gold_upper_bits`` sets them in both
  polynomials and fills, and the generator chips then differ from the model.
- M08 stops ``fll_start`` from flushing the FLL. ``doc/units/carrier.rst`` says
  that ``fll_start`` sets the rate to 0 and that the first dump after a start
  only serves as a reference. Every carrier test sent ``fll_start`` right
  after a ``set_valid``, which clears the loop anyway. The new test
  ``car_fll_restart`` restarts a running FLL three times with ``fll_start``
  alone.
- M02 makes the degree range in ``cfg_legal`` always true. ``cfg_legal`` feeds
  only ``cfg_ok`` and the assertion ``a_cfg_legal``, and ``snf_code_gen`` reads
  ``cfg_ok`` only in assertions. The fault can therefore only let an illegal
  degree through without an assertion, and a passing test cannot apply an
  illegal degree. eqy proves the synthesized ``snf_code`` unchanged (490
  partitions), and the row is waived. The same proof reports 7 partitions that
  are not equivalent when it is run on M03, so the proof can fail.

M06 is caught through an out-of-range read, so its kill rests on the
simulator. The mutated loop reads bit 16 of the 16-bit ``agc_target``. The
language defines that read as X, and a four-state simulator would not take
the ``if``. Verilator takes the bit from the neighbouring ``agc_shift`` field
of the configuration, which is odd in some of the random configurations of
``fe_reset`` and ``fe_gaps``. With its seed in ``frontend.tests`` only
``fe_reset`` meets such a configuration.

Of the second draw, three rows survived and were handled as follows.

- M11 makes the pad counter of ``snf_acq_ref`` count up, so a path reference
  shorter than M is never completed. ``doc/units/acq.rst`` says that chips
  from index ``sf`` on are masked in path mode, but ``acq_path`` uses
  ``sf`` = M, so no test padded the reference. The new tests
  ``acq_path_sf`` (``sf`` = 64, M = 256) and ``acq_path_sf_odd``
  (``sf`` = 99) run path mode with a masked reference. The fault then trips
  the assertion ``a_reference_in_time``. These two tests have no
  ``check_acq.py`` step, because the checker does not model the mask. They
  rely on the testbench's own checks of the dwells, results and signal
  position.
- M16 shifts the prompt dump of the lock detector one bit further right
  before it is squared. The exponent makes up for the shift, so the per-chip power c moves only in its last bits, and
  the lock tests accept either outcome within 2 % of the threshold.
  ``doc/units/finger.rst`` gives c exactly, step by step. The new test mode
  ``+test=lock`` of ``tb_interp_finger`` compares every c inside
  ``snf_finger_lock`` with those steps, bit for bit, for code data with
  1,000-chip dumps (``finger_lock_power``) and random data with a random dump
  length (``finger_lock_power_random``). Both tests fail on the fault, and
  the first mismatches they print are 1 to 84 LSB.
- M20 sets the reset value of ``frame_words_r`` in ``snf_out_write`` to all
  ones. From reading the RTL, the register is cleared at every burst opening,
  and its value only leaves through ``o_desc_words``, which
  ``snf_out_desc`` stores only on a push. A push needs ``reserved_r``, which
  is set only at an opening, so no test can see the fault at the ports of
  ``snf_out``. eqy does not prove it equivalent.
  ``python3 dv/mutants/run.py --prove --id M20`` proves 264 of 265
  partitions and reports the partition of ``frame_words_r`` as not
  equivalent, because it cuts at the register and compares its next-state
  logic, reset value included. A proof that the reset value never reaches
  an output needs a sequential check from reset, which the eqy job of
  ``run.py`` does not make. M20 is waived on this reason alone (proof
  ``none`` in ``waivers.tsv``).

Of the third draw, two rows survived and were handled as follows.

- M23 inverts the condition under which ``snf_symbol_finger`` takes the
  validity of the mid-symbol integral, so it is taken in every cycle but the
  one after a mid-symbol dump and arrives one cycle late. Stage 1 reads it in the cycle after the next start chip,
  so the delay matters only when that start chip follows the mid chip in the
  next cycle and the validity changes between the two symbols. At SF 4 and
  one chip per cycle a one-chip step towards an earlier boundary gives such
  a start chip, and the validity changes at the first whole mid-symbol span
  of a finger. From reading the RTL, the loop ignores the update of that
  symbol, because it is below h + 3, so the fault does not reach the outputs
  of ``snf_symbol``. ``tb_symbol`` now judges from the flags it delivers
  which symbols and mid-symbol spans are whole under the rules of
  ``doc/units/symbol.rst`` (Finger integrators), and in every test it
  compares the product and timing-product validity of every finger event
  with them. The new test ``symbol_sf4_join_at_step`` names the hypothesis
  one chip after the true boundary (``+hyp_shift=1``), so that the loop steps
  once, and assigns a second finger 4 chips ahead just before the step, so
  that its first whole span ends on the shortened symbol. The test fails
  when that case does not occur (``+short_first=1``). The step's data symbol
  was found by running the scenario, so a change of the loop's timing can
  move the step away, and the test then fails on that check. On M23 it
  reports the timing products of finger 1 at symbol 58 as invalid.
- M29 sets the reset value of ``pair_r`` in ``snf_dwell_path`` to all ones.
  From reading the RTL, ``pair_r`` is read only in ``STEP_PAIR_NEXT`` and
  ``STEP_PAIR_WAIT``, through the finger pair, the weaker finger, the compare
  inputs and ``o_main``, which ``snf_dwell`` takes only with ``o_main_set``.
  Every way into ``STEP_PAIR_NEXT`` clears ``pair_r`` on the way, so its
  reset value never reaches an output and no test can see the fault. The eqy
  job of ``run.py`` cuts at registers and so compares the reset value
  itself, as for M20, and it was not run on M29. Both waivers are used, so
  M29 stays a survivor.

mcy was not used.

Formal proofs
-------------

The proofs run in SymbiYosys on single units, reading the RTL through Yosys's
``read_slang`` with ``FORMAL`` defined. Each unit has a property module in
``dv/formal/`` that is bound to it with ``bind``. Under ``FORMAL`` the module
holds each property as a clocked ``assert property`` of one expression, with
history kept in its own registers, because ``read_slang`` takes no implication
or sequence. Otherwise it holds the same property as concurrent SVA with
``|->`` and ``|=>``. The unit benches ``tb_out``, ``tb_regs``, ``tb_code`` and
``tb_acq`` list these modules, so every simulation of those benches checks the
SVA form. Run the proofs with ``make formal``, which runs
``dv/formal/run.py``, prints PASS or FAIL for each job and fails on anything
but a pass (a failed assertion, an error, a timeout or an unknown induction
result).

Every job starts in reset. A proof by k-induction holds for every cycle. A
bounded job holds only for the stated number of cycles after reset.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Job
     - Properties
     - Method
   * - ``snf_out_axis``
     - Every word taken by the stream buffer leaves once, in order and
       unchanged (a word chosen by the solver is followed through, and words
       in minus words out equals the occupancy). The word is held while
       TVALID is high and TREADY low.
     - k-induction, depth 4. Assumes the read stage never offers a word to a
       full buffer.
   * - ``snf_out``
     - With ``FIFO_DEPTH`` 16: no committed unread word is written, at most
       ``FIFO_DEPTH`` words are unread, reads take closed words at the read
       pointer, which steps by at most one, the running burst's report room
       is never taken by data, and the AXI4-Stream word is held under
       backpressure.
     - Bounded, 20 cycles. Assumes the burst framing rules of
       ``snf_out_write``.
   * - ``snf_regs``
     - The shadow set never changes while an update is pending, so a shadow
       write then has no effect. The active set changes only in the cycle
       after a pending update meets a dwell boundary or a disabled channel.
       PREADY is low in reset.
     - k-induction, depth 4.
   * - ``snf_code_jump``
     - A jump is busy for at most 99 cycles (the step counter reaches
       ``DONE_COUNT``), so command ready returns within that bound.
     - k-induction, depth 4.
   * - ``snf_acq_accum``
     - No accumulator bank is read and written in one cycle.
     - Bounded, 16 cycles. Assumes offsets start at 0 and step by one, back
       to 0 after a multiple of 8. Bank contents are left free.

Note that ``snf_out`` uses a package whose only change is ``FIFO_DEPTH`` 16,
which ``run.py`` writes to ``build/formal/``. At 1,024 words the RAM is made of
macros under ``SYNTHESIS``, and no fill state can be reached in a bounded
run. Its induction is not closed, so it is run bounded. The summary word that
the read stage expands into a report is read twice by design, so the no
duplication claim for ``snf_out`` is about the read pointer, not the stream
words. The ``snf_acq_accum`` assumption also allows windows shorter than the
64-offset minimum, which only adds behaviour.

Coverage
--------

Run ``make coverage`` to rebuild every unit bench into ``build/coverage/``
with Verilator's ``--coverage-line`` and ``--coverage-user``, run every test
except the top-level and plant tests (the instrumented ``tb_top`` takes over
20 minutes to compile), merge the data with ``verilator_coverage`` and print the report of
``dv/coverage/report.py``. The report counts only points in ``rtl/``. A
point of a source line is hit when any instance of its module hits it in any
test, so the unit benches add up.

Verilator reports two kinds of point. A line point is a block of statements
that always run together. A branch point is one arm of an ``if``, ``case`` or
``?:``. Both are reported per source file and in total, against the target of
90% each. A figure under the target is printed as such and does not fail the
target. The target fails only when nothing can be measured (no coverage data,
a line it cannot parse or a failed merge).

Points inside ```ifndef SYNTHESIS`` regions are excluded, because they are
assertion and checker code that is not in the netlist. This is the only
exclusion, and the report prints the number of excluded points per file.

The report also lists the RTL's cover properties with their hit counts, and
the rows of the test plan. A test plan row is counted as hit when every test
named in it passed in the same run. Because the top-level tests are left out
of the coverage run, every test plan row is reported as not run there, and
``c_gain_min`` of the AGC is the one cover property never hit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured by
   * - Line points of ``rtl/``: 97.8%
     - 90%
     - ``make coverage``
   * - Branch points of ``rtl/``: 95.9%
     - 90%
     - ``make coverage``
   * - Formal jobs passing
     - 5 of 5
     - ``make formal``
