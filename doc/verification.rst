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
       phases, FFT outputs of every sample inside a dwell, final cells, noise
       sum, peak list, verify captures
   * - ``python3 dv/model/check_cordic.py {dir}``
     - ``cordic.txt``: magnitude and phase of every vector
   * - ``python3 dv/model/check_plant.py {dir}``
     - ``chan_samples.txt`` and ``chan_truth.txt``: BER of an ideal receiver
       with known timing and carrier against theory
   * - ``python3 dv/model/check_scurve.py {dir}``
     - ``scurve.txt``: measured discriminator against the model S-curve

``check_acq.py`` also accepts ``verify <i> <offset> <bin>`` lines in
``acq_stim.txt``. A ``capture`` line without its verify location is an error,
because the expected capture cannot be computed without it. FFT lines for
samples outside every dwell are counted and reported but not compared. The
progression of reference phases is checked in periodic mode with no slip
(N/2 chips per dwell) and in triggered mode (always 0); in path mode or with
slip the phases are taken from the RTL file.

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
     - All test parameters, read from plusargs, and the preamble formula of
       the interface specification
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

The scoreboard matches a report to the transmitted burst whose first chip of
data symbol 0, on any path, lies within 2 samples of the time stamp. It then
checks the symbol count (all symbols for a complete burst, fewer for a
truncated one), the soft values (one or two per symbol, -31 to +31, unused
bytes 0), the bit decisions, the erasure count, the code phase at data symbol
0 and the frequency word (within half a bin of the channel's offset). At the
end every transmitted burst must have exactly one report or be covered by a
lost-burst summary, sequence numbers must run without a gap, and the
statistics counters must agree with the stream.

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
     - as above; see open questions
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

Run and passing: ``python3 dv/model/test_model.py`` and the three
``tb_plant`` tests. ``tb_top`` was compiled only against a port-list stand-in,
because ``snf_top`` does not build yet, and every ``tb_top`` test then fails
with its own reason, as it should. No ``tb_top`` test and no target script has
been run on the design, so no figure is reported here. The checkers
``check_cordic.py`` and ``check_acq.py`` were run on the output of the unit
benches ``tb_cordic`` (20,193 vectors) and ``tb_acq`` (periodic mode, M of 128
and 256, N = 64, three and four dwells) and matched bit for bit. Verify
captures, triggered and path modes and slip have been checked only on
model-made files.

Open questions
--------------

These are not settled by the specification, and the tests named are blocked
or built on the stated assumption.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Question
     - Test
   * - Guard time between bursts (channel control section)
     - ``top_back_to_back`` uses 64 chips until it is known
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
   * - Time stamp of a unique-word miss report
     - false alarms are matched by it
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
