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
       false-alarm rate per cell, the same threshold for the dwells of a
       round, which share samples, and the early-late S-curve of both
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
     - ``acq_stim.txt`` and ``acq_rtl.txt``: requantization shift of every
       stretch of samples against the rule of the acquisition engine guide,
       dwell starts and reference phases of every run, FFT outputs of every
       sample inside a dwell, and final cells, noise sum, peak list and verify
       captures of every result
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
- the false-alarm rate at the threshold of overlapping dwells against a
  Monte-Carlo run of back-to-back dwells (K = 3, M = 256, N = 64, 10\ :sup:`-2`
  per cell), which the gamma rule of independent dwells misses by a factor
  of 30;
- peak-list, tie, path-mode and capture rules on small hand cases;
- the reset Gold code (m-sequences and three-valued cross-correlation);
- both checkers on model-made files, and their failure on planted
  differences.

``python3 dv/model/fll_pullin.py --check`` (``fll_pullin``) checks the FLL
pull-in rule of the interface specification. It runs the loop arithmetic of
the carrier unit guide on synthetic noisy dumps, 100 times for each of the
first three rows of the rule's table at the largest spreading factor the row
serves, and passes when the noise comes within 0.8 to 1.25 times the rule's
standard deviation and at most 2 runs of 100 end over the limit. It also
checks that the pull-in first drawn for ``top_random_s107`` breaks the rule.

``python3 dv/model/lock_stats.py --check 0x01f2`` (``lock_stats``) derives
the reset ``LOCK.THRESH`` from the chi-square bound of the finger unit guide
(Lock detector) and fails when it differs from 0x01F2. It then estimates the
wrong-phase pass rate of a lock test at dump lengths of 4 to 65,536 chips,
100,000 tests each, and before symbol lock for twenty-two sets of dump length,
SF and ``LOCK.DWELL``, with the test lengths, thresholds, choice of sum and
hold of the finger unit guide, and fails when one lies more than 4 sigma above
0.1 or when such a finger is locked in more than 0.116 of its tests. The share
locked is not checked for the three sets at SF 4, where a miss before symbol
lock holds the counter. It fails too when a single path at 10 dB chip SNR
whose phase changes at every symbol passes neither the dump sums nor the
sub-dump sums in more than 0.001 of its tests at the worst alignment, at
fourteen points from 4-chip dumps at SF 8 to 256-chip dumps at SF 64. It also
prints the pass rates at the operating points of the path tests and at 4- and
8-chip dumps at SF 4, which it does not check.

The model tests of ``make test`` are listed in ``dv/model/model.tests``. One of
them, ``stamp_accuracy``, runs ``dv/model/stamp_accuracy.py`` with its default
200,000 bursts per point and seed 1, which takes about 30 s. It fails when a
row of its table differs from the table in Time stamp accuracy of the interface
specification. The bound columns must be equal, the share on the true chip must
lie within 4 sigma of both Monte Carlo runs plus the rounding of the printed
figure, and the 99.9% column must be equal. With ``--bursts`` below 200,000 the
99.9% column is printed but not compared. The script also compares its random
walk with 2 Q(sqrt(2Kρ)), the chip-level estimator with the walk, and two equal
paths with the bound.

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
   * - ``tb_random``
     - Draws the configuration, channel, SNR and events of one random seed
       (``+test=random``) and the bit errors and missed bursts its SNR
       explains
   * - ``tb_coverage``
     - Covergroups of the test plan's cover points, sampled by the random test
       and the event tests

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
between bursts is never shorter than the guard time of 24 samples and 104
cycles plus the largest path delay.

The scoreboard matches a report to a transmitted burst by order and arrival.
The candidates are the bursts after the last matched one whose data symbol 0
has reached the DUT when the report completes, and the report takes the
candidate whose data symbol 0 (on any path) lies nearest its time stamp. No
tolerance on the stamp decides the match, so a stamp error is one failure and
the rest of the report is still scored. A report can also complete before
data symbol 0 of the burst in progress has arrived, when its unique word was
matched in the preamble or the pull-in. With no other candidate, such a report
is taken for the burst in progress if its stamp lies inside that burst and
more than half a symbol from data symbol 0, and it is then a chance match
(below). Any other report without a candidate fails.

The scoreboard then checks the symbol count (all symbols for a complete burst,
fewer for a truncated one), the soft values (one or two per symbol, -31 to
+31, unused bytes 0), the bit decisions and the erasure count. It checks the
frequency word against the channel's offset within half a Doppler bin, the
accuracy that Burst report in the interface specification gives for a
preamble that meets the formula. A random seed of the short-preamble corner
outside its promise (see Random test) has its frequency words printed and
counted as excused instead. The word is also printed and counted as not
checked when the channel opened the reported burst (``burst_event.start``)
before the transmitted burst's first chip reached the DUT on its earliest
path. The channel then held a burst of an earlier hand-off through the whole
preamble and took the new burst up in ``REACQ`` or in that hand-off's
unique-word search, so no preamble was counted from the end of a guard and
Burst report gives no bound.

Erasures are bounded from the stimulus, because Burst report in the interface
specification gives them only to the symbols of a reacquisition gap and of a
fade gap, and a burst whose paths never fade has neither. Each matched burst
may erase no data symbol ahead of the first symbol that its stimulus takes
from a path, or none at all when the stimulus takes nothing. That first gap
symbol is the start of a fade (``+fade_atB``, ``+fade`` or
``+move_fade_symbol``) or of a path switched off (``+off_atP``). A path that
drifts or comes on is not a gap cause. The one excuse is a reacquisition. The
testbench notes every entry of the channel state to ``REACQ`` with the
sequence number of the burst, and each entry before the first gap symbol
allows up to 2T + ``LOCK_MAX`` x ``LOCK.DWELL`` + 4 erased symbols, with
T = ``REACQ.TIMEOUT``, plus ``+lock_allow`` once. These are the counted
symbols in ``REACQ``, the climb of the lock count on the returned path, two
REACQ runs of the fade gap after the return (the timeout must cover two runs)
and the four symbol starts after the gap ends. From the first gap symbol on,
the fade checks of the tests below apply. ``+max_erasures=N`` replaces the
bound with a total of N erased symbols over the test, and the random test
uses the bound as it stands. Without its ``+max_erasures=0``,
``top_erase_sf4_two_paths_reset`` fails the bound with 36 symbols erased and
no entry to ``REACQ``.

A directed test allows no bit error unless it sets ``+max_errors``. At SF 4 a
second path falls over the neighbouring symbols, and that interference is
neither Gaussian nor small, so an allowance from ideal detection at the chip
SNR would be 0 where the main finger alone makes errors. The SF 4 tests with a
second path therefore take their allowance from the model on the same
channel, the two paths, SF and chip SNR of the test::

    python3 dv/model/symbol_weight.py --allowance SF DELAY GAIN SNR BITS

DELAY is the second path's delay after the main path in chips (negative when
it comes first) and GAIN its amplitude. ``--dbpsk`` gives the allowance of a
DBPSK test, ``--more D:G`` adds a further path with its own finger, and
``--main-only`` gives the allowance of the main finger alone, for a path that
has no finger for much of the burst. The script runs the combining rule of
the symbol unit guide (Deskew and combining) on 200,000 symbols at the chip
SNR less the 1.5 dB that the BER target allows, and allows the smallest count
that a Poisson count of that mean exceeds with a probability below
10\ :sup:`-5`, as the random test does. Each test line in
``dv/top/top.tests`` names the command behind its allowance. The random test
keeps its own rule, which counts the other paths as noise in the effective
SNR. On the channel of ``top_sf4_rate1_two_paths`` that rule gives a BER of
1.6 x 10\ :sup:`-2` against the model's 5.2 x 10\ :sup:`-3`, so there it allows
more errors than the model. Other channels were not compared.

A match of the unique word where it was sent puts data symbol 0 within half a
symbol of its true place, because the frame takes the hypothesis nearest the
true boundary. A report whose time stamp lies further than that (SF/2 chips
plus 2 samples) from data symbol 0 of its burst on every path names another
symbol as data symbol 0. Its unique word was most likely matched by chance, in
the preamble, in the data or in the noise after the burst, so the scoreboard
counts it as a chance match and not as the burst's report. Its bits and bound
are not scored, and the burst stays without a report. A frame that the fine
timing moves more than half a symbol after a true match is counted the same
way (``top_random_s1``, K = 0). The frame is tracked at the start of the
report's last data symbol. When that point lies inside the burst, the stamp
and code phase must still name the same chip. After the burst the finger
follows noise and not the channel's chip clock, so no check of the stamp
applies.

The code phase and the time stamp of data symbol 0 are checked against the
burst's own bound from Time stamp accuracy in the interface specification. K
comes from the transmitted data symbols at the boundaries that the bank sums,
with the sample rate and the path delays deciding which late boundaries it
leaves out, and ρ from the channel's taps, the
chip SNR and the number of fingers in the report's mask, taken on the weakest
paths because the bench does not know which paths the fingers hold. The two
must also name the same chip, within 2 samples modulo the code period, which
is the only boundary check where no bound is given (K of 0, or a bound of
SF/2 chips or more). Each matched burst prints K, ρ, Kρ, the bound, the code
phase and stamp errors, and how many samples apart the chips they name lie. ``+data_fill=0`` sets every data bit to 0,
which gives bursts without a phase change in their data. A unique-word miss, and a truncation that ends a burst before its time stamp,
have words 2 to 4 at 0, so they cannot be matched. The scoreboard checks
those words and counts the report as a hand-off without a burst of its own.
At the end every transmitted burst must have exactly one report or be covered
by a lost-burst summary, and it must be complete unless the test provokes
truncations (``top_sink_stall``). Sequence numbers must run without a gap, and
the statistics counters must agree with the stream. A burst that is still
open when the samples stop (a hand-off on the final noise) is not a failure,
and then ``HANDOFFS`` and ``BURST_SEQ`` count it too.

The testbench also checks the guard time of every complete burst. It notes
the channel sample that is driven when the burst's end event pulses and when
the channel next enters ``SEARCH``, and once the report is matched it converts
the distance from the last sample of the last data symbol on the matched path
to cycles at the test's sample rate. The restart must come within 24 samples
and 104 cycles plus the delay of the latest path that a finger in lock
tracks, at most 64 chips, as the interface specification gives, all converted
to cycles at that rate. The testbench measures that delay from the fingers
themselves. It keeps the time and the symbol position of every finger's
latest chip, leaves out the chips of the 32 cycles after a symbol phase
command because they can carry either frame, and takes the largest distance
by which a finger in lock trails the main finger on the same chip at any
cycle from the main finger's last data chip (or the last data symbol, if that
comes first) to the end event. A finger that locks again after the main
finger has passed the end is waited for as well. The channel's paths are not used, because with
a short code the path search can give a finger where no path lies (channel
control guide, Limitations), and the receiver then waits for that finger as
the specification gives. The last sample includes the move of a
``+move_fade_symbol`` fade. Both figures and the finger lag are printed for
every burst.
``+burst_trace=1`` prints the steps of every burst end in ``snf_burst``: the
last data decision, where each finger stands, the time stamp, each finger
passing the last data chip, the end event, the SNR, the last report word and
the return to ``SEARCH``. ``+stamp_trace=1`` prints every chip that the time
stamp takes with its frame, chip count and the main finger's lock count, each
chip period record, each change of the lock count, the reacquisition gaps and
every new result. ``+acq_dump=1`` writes ``acq_dump.txt`` in the test folder
with every sample that enters the acquisition filter, its requantization
shift, the start and reference phase of every dwell, the first two segment
sums of every evaluation and the carrier word. For a cell of M = 128 chips,
``python3 dv/model/handoff_cell.py FOLDER START:OFFSET`` checks its segment
sums against the fixed-point model and compares the turn between them with
that of the transmitted chips, with and without the requantizer's clamp and
with noise of the recorded level. The transmitted chips are turned by the
carrier that the word in use leaves on the filter input, taken from the
dump's word lines and the channel's offset, and the script prints that
offset in bins. ``--extra-shift K`` requantizes the modelled cases K bits
more coarsely than the recorded shift. It fails when the segment sums differ
from the model.

Three settings exist for the path tests. ``+on_at1=S`` to ``+on_at3=S`` put
path 1 to 3 of every burst on the air only from data symbol S, and
``+off_at1=S`` to ``+off_at3=S`` take it off from data symbol S, so that a
path can appear, vanish or, with two of them, jump in the data.
``+main_path=P`` makes the scoreboard require that every matched report
names data symbol 0 on path P, and counts that path's SINR first in ρ.

Three settings exist for the time stamp tests. ``+move_fade_symbol=S``,
``+move_fade_symbols=N`` and ``+move_fade_chips=D`` fade every path of every
burst out for data symbols S to S + N - 1, and from the middle of the fade on
the paths arrive D chips later. The scoreboard still expects the stamp at
data symbol 0 where it was received, and it allows no bit error before
symbol S. It expects the same of a burst whose path comes back moved after a
fade (``+fade_at0`` and ``+move0``), because the stamp keeps the frame
measured before the fade. The stamp of a path that fades for good is not
checked. ``+index_preset=X`` holds the DUT's
sample count at X through the reset (a force on the frontend's count, released
after the last reset edge), so that a burst can be received across the wrap
of the 48-bit count, and the scoreboard expects the 64-bit stamp counted from
X. ``top_stamp_index_wrap`` presets the count so that the wrap falls 20
samples after data symbol 0 of burst 0, between the stamp and the chips that
it is computed from. With ``+test=event +event=abort``, ``+abort_after_uw=N``
disables the channel N cycles after the DUT's ``uw_found`` instead of halfway
through the data. ``top_stamp_abort_after_uw`` uses it at SF 65,536 and
200 ppm, so the report's stamp is carried back tens of thousands of chips
before a record that started at ``uw_found`` could exist.

A few settings exist for the acquisition tests. ``+arrival_dwell=D`` places
the first burst so that its first M chips complete in the middle of dwell D of
the search, counted from the first dwell after enable. The first dwell is taken
to start 584 samples after enable (8 samples to the first run and the long start
of 576), and the dwells to follow each other without a gap, so D = 2r + 1 is the
last dwell of round r when K1 = 2. ``+min_fingers=F`` makes the scoreboard
require at least F contributing fingers in every complete report.
``+max_fingers=F`` makes it require at most F, for a path that must get no finger.
``+handoff_terms=1`` adds the path and symbol terms to the preamble formula, as
the random test does. ``+soft_shift=S`` writes ``SYMBOL.SOFT_SHIFT`` (the loop
fields keep their reset values), and ``+soft_flat=T`` makes the scoreboard
compare, in every complete burst, the mean soft magnitude of the first
``+soft_head`` data symbols (6 unless set) with that of the rest, and fail
when they differ by more than the fraction T of the latter.
``+test=noise`` sends ``+noise_samples`` samples of noise only, keeps an update
request pending all the time and counts the search rounds by the updates they
apply (every new round is a boundary), then reads ``FALSE_ALARMS``. With a
second level that never passes (``+levels=2 +t2=ffff``), every level-1 crossing
of the peak list is a false alarm, so the test prints the crossings per cell
(N x 16 cells per round).

``+test=event`` runs one directed event, named by ``+event``, on a
configuration given by plusargs: ``levels``, ``ppm``, ``abort``, ``decoy``,
``overflow``, ``lost``, ``reset_between`` or ``reload``. These are the events
that the random seeds draw but reach only where a burst has already failed.
Each test samples its configuration, events, reports and polled states into
the covergroups, and checks what the interface specification requires after
the event (see the test plan). ``+k4`` to ``+k8`` and ``+t4`` to ``+t8`` set
the dwells and thresholds of levels 4 to 8.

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

Random test
~~~~~~~~~~~

``+test=random`` draws one configuration per seed with ``$urandom`` seeded
from ``+seed``, and prints it in lines beginning with ``random:`` before the
first sample is sent. Every quantity is drawn within the legal range of the
interface specification, and the mix leans toward the common cases.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Quantity
     - Drawn from
   * - Modulation
     - DQPSK in 60% of seeds, DBPSK otherwise
   * - SF
     - 4 (10%), a power of two from 8 to 256 (30%), any value from 5 to 300
       (25%), 257 to 4,096 (17%) and 4,097 to 65,535 (13%) log-uniform, and
       65,536 (5%)
   * - Code
     - A Gold pair of degree 4 to 24 from a table of primitive polynomials
       with random fills (70%), at the period 2\ :sup:`d` - 1 (70%) or a
       shorter one, never a longer one, which the interface specification
       forbids, else a random stored code of 8 to 4,096 chips. Now and then the bits above the degree are set. Periods
       are at least 8 chips, which the path search needs.
   * - Search
     - Triggered for 70% of periods above 4,096 chips and 10% of the others,
       periodic otherwise. In triggered mode the draw sets L to 1, and the
       level has one dwell unless N/2 is a multiple of P.
   * - Acquisition
     - M = 1,024 (70%) or 128 to 1,024 chips, N = 256 (70%) or 64 to 2,048
       in steps of 8, L = 1 (60%), 2 or 3, or 4 to 8, K\ :sub:`l` from 1 to
       4, thresholds for 10\ :sup:`-10` false alarms per cell with the
       overlap of the dwells of a round counted (Search in the channel control
       guide), so that a false hand-off, which holds the channel for a
       unique-word timeout, is rare in a seed. 4% of seeds take the
       short-preamble corner (M = 128,
       N = 64, K1 = 1, L = 1, period 31, pull-in of 2 dumps of 16 chips).
       Once the code is built, ``MAG_SHIFT`` is raised from its reset value
       of 8 where the rule of the interface specification (Search threshold
       and the burst's own energy) needs it. The test takes ρ\ :sub:`s` from
       the main path's code at whole-chip offsets with no pulse or carrier,
       which gave 9.64 and 21.89 for seeds 170 and 124 against 7.33 and 19.92
       from ``acq_self_noise.py``. 19 of seeds 1 to 200 get 9 to 11.
   * - Loops
     - FLL pull-in of 4 to 32 dumps of 16 to 256 chips at K1 = 4 and
       K2 = 8, the dot-product discriminator in 20%, early-late offset 8 to
       32. Where the pull-in leaves more than the limit of the interface
       specification (FLL pull-in) at the effective SNR, it is replaced once
       the whole configuration is drawn by 256-chip dumps, K1 = 2, K2 = 0 and
       the fewest steps (at most 3) that meet the limit. The preamble and
       ``UW.TIMEOUT`` grow to match, so such a seed can run past its budget.
       The ``$urandom`` calls and every other drawn field stay as they were.
   * - Preamble
     - The formula's length (8%), up to 64 chips more (17%), or 128 to 2,048
       chips more, as lead chips and whole symbols, at least one whole symbol.
       The draw uses the formula with the pull-in as F. Once the whole
       configuration is drawn, F becomes the longest of the pull-in, the
       preamble run with two or more paths and 2 SF - 1 chips (Preamble
       length in the interface specification), and the preamble and
       ``UW.TIMEOUT`` grow to match, with the same ``$urandom`` calls. e is
       taken as 0 from M = 512 and as 434 chips below. ``+draw_only=1`` stops
       after the settings lines, which give the preamble before and after.
   * - Unique word
     - 1 to 64 symbols (mostly 16 to 32 bits), random pattern, allowed errors
       as described below, timeout of the preamble, the unique word and 16 to
       48 symbols
   * - Data
     - 1 to 3 symbols (15%), otherwise log-uniform up to what the budget
       leaves, at most 4,000
   * - Bursts and gaps
     - 1 to 4 bursts, a first gap of 256 to 2,048 chips, later gaps of the
       guard time (25%) or up to 2,048 chips more
   * - Chip rate
     - Exactly +200 or -200 ppm (25%), uniform within 200 ppm otherwise
   * - Carrier
     - A bin edge (25%), within half a bin of 0 (30%), anywhere from -8 to +7
       bins otherwise
   * - Paths
     - 1 to 4. The main path lies 0 to 2 chips late, the others 1.5 to 30
       chips behind it with gains of 0.2 to 0.7 at a random phase. In 35% of
       multipath seeds path 1 starts 1.5 to 3 chips behind the main path and
       drifts twice that distance over the seed, so it merges with the main
       path and splits from it again.
   * - Sample rate
     - One sample per cycle (30%), 0.5 or 0.25 to 1, and one per cycle from
       SF 16,384 up
   * - Sink
     - Always ready (40%) or ready in 20% to 99% of cycles. 30% of seeds stall
       the sink for 2,000 to 300,000 cycles from a burst's data symbol 0, at
       most until the last sample.
   * - Events
     - A shadow write, an RW write and an update request with a new data
       length at data symbol 0 of a burst (35% of multi-burst seeds). A reset
       inside or after a burst (40% of seeds at one sample per cycle), not
       together with a stall. ``CTRL.ENABLE`` cleared and set again halfway
       through a burst's data (20%). The burst after a reset starts 8,192
       chips later to leave time to configure the channel, and the burst after
       an abort 2,048 chips later. After a reset inside a burst and after an
       abort it also starts later by the minimum preamble length and
       ``UW.TIMEOUT`` symbols, the cost that the interface specification gives
       for cutting a burst. A reset or an abort inside a burst is drawn only
       where the risk that the hand-offs on the rest of the burst match the
       unique word, at one per two ``UW.TIMEOUT`` symbols of its data plus
       one, stays below 10\ :sup:`-4`. Otherwise the reset falls after the
       burst and the abort is left out. A decoy burst whose unique word is
       inverted, with one data symbol (30% of the seeds whose unique word
       cannot be matched in the decoy or the noise after it).

The SNR is drawn from the operating point of the configuration. The operating
point is the larger of two chip SNRs. The first is where the floating-point
model gives an acquisition Pd of 0.9 for the drawn M and dwells, the drawn
carrier offset and a quarter-chip timing error, plus the 1.0 dB that the
acquisition target allows. The second is where ideal differential
detection reaches a BER of 10\ :sup:`-3`, plus the 1.5 dB that the BER target
allows. The effective SNR is the operating point plus a margin of 0 to 2 dB
(15% of seeds) or 2 to 8 dB. Paths other than the main one count as noise in
the effective SNR. When they would take more than half of it their gains are
scaled down, and the channel noise takes the rest.

The Pd model of the operating point takes the dwells as independent, at the
thresholds that the gamma rule gives for them. The thresholds that the test
writes are higher, because they count the overlap of the dwells, but the
operating point was left on the earlier rule so that every seed keeps its draw.
The burst Pd behind the allowances below takes the written thresholds, and
where the dwells of a level overlap it bounds the cell from below by the sum of
the K dwells aligned in phase, squared and divided by K. The test leaves
``SLIP`` at 0, so each verify level of that Pd meets its cell a quarter chip
plus the drift of the chip-rate offset since level 1 away from the path.
After every seed of ``make test`` and ``make regress``,
``dv/model/check_thresh.py`` compares each written threshold, printed in a
``random:`` line, with
``acq_round_threshold_register`` of the model.

Chip SNR is Ec/N0, so Eb/N0 is the chip SNR times SF over the bits per
symbol. The test then allows the bit errors and missed bursts that the
effective SNR explains, and the false hand-offs that the thresholds explain
over the seed's search runs. Each allowance is the smallest count that a Poisson (bit errors) or
binomial (bursts) count exceeds with a probability below 10\ :sup:`-5`, with
the ideal BER at the effective SNR less 1.5 dB and the model's Pd at the
effective SNR less 1.0 dB. The false hand-offs are counted from the false-alarm
rate of the least likely level, because the levels run on overlapping samples
as well. At margins above 2 dB both allowances are usually
0, but the Pd bound of overlapping dwells can raise the missed bursts
allowed (2 of 2 in ``top_random_s17`` at a margin of 4.03 dB).

The allowed unique-word errors are at most half of d - 1, where d is the
smallest distance between the unique word and a window of preamble zeros
followed by its own first bits, so that a match in the preamble needs more
errors than a miss. The risk of a miss or of a false match on any of the 16
hypotheses must stay below 10\ :sup:`-4` per burst. Otherwise the allowed
errors are lowered, the pattern is drawn again, and if need be the margin is
raised by 1 dB.

Each draw fits a budget of 300,000 cycles, about 25 s of simulation
(``+budget`` changes it), or 450,000 cycles at SF 65,536, so a large SF gives
few symbols. Beyond the scoreboard's rules the random test checks that:

- every burst is delivered complete unless an event may cut it (the abort,
  the reset, or the stall and the FIFO drain after it), with missed bursts and
  unique-word misses within the allowance, and no decoy is delivered;
- the unique-word misses and chance matches together are at most the missed
  bursts and false hand-offs allowed, plus one for a decoy and, for a burst
  cut by a reset or an abort, one more for every two ``UW.TIMEOUT`` symbols of
  its data, plus one, for the hand-offs on the rest of it. A hand-off that
  does not find the true unique word ends in one or the other;
- the chance matches alone stay within the count that a binomial draw over
  those hand-offs exceeds with a probability below 10\ :sup:`-5`. The risk per
  hand-off is a match in random symbols within one ``UW.TIMEOUT`` on any of
  the 16 hypotheses, plus the risk of a false match in the preamble that the
  unique word is drawn for. The burst of a chance match counts as missed;
- no burst is still open at the end, unlike in the directed tests. When one
  is open after the last sample, or the channel is in ``VERIFY`` or
  ``HANDOFF`` and may still open one, the test sends noise, 8,192 samples at a
  time, until it closes or for at most ``UW.TIMEOUT`` + 64 symbols plus the
  longer data length;
- a seed of the short-preamble corner (M = 128, N = 64) is excused its missed
  bursts and bit errors, and may take one hand-off without the unique word on
  each of its bursts plus one for every ``UW.TIMEOUT`` symbols of unique word
  and data, unless it runs at one sample per cycle or one every other cycle,
  at SF 16 or below and at 12 dB chip SNR or more. Preamble length in the
  interface specification promises these settings only with a 256-chip
  preamble at a high chip SNR and those two rates, which
  ``top_preamble_256_rate1`` and ``top_preamble_256`` show at SF 16 and 12 dB.
  Every other check of the scoreboard still applies;
- a burst around a stall that has no report of its own is covered by a
  lost-burst summary, or else counts as missed. A burst cut by the reset or
  the abort is excused as cut, even when it also lies around the stall, and
  needs no summary;
- ``DROPPED_WORDS`` is not 0 exactly when a report carries truncation code 1;
- the shadow write is accepted, the RW write acts at once, the request is
  pending while ``IN_BURST`` is 1, a shadow write is then refused, and the
  set is applied before the next burst's unique word;
- a reset holds every output at its reset value, an ``ID`` read and a sample
  in the first cycle after it complete, ``CTRL`` and ``HANDOFFS`` are cleared
  and the sample count restarts.

The test prints how many bursts, unique-word misses and chance matches it
excused or counted under each of these rules, in lines beginning with
``random:``.

The lock threshold follows the operating point, as you must set it for a low
chip SNR. The AGC holds the total power ahead of the chip filter at its
target, and the filter passes half of the noise, so with dumps of n chips the
main path's lock statistic (finger unit guide, Lock detector) has a mean of
(n + I + ν)/(1 + I + 2ν) times the AGC target power. Here I is the power of
the other paths and ν that of the noise, both relative to the main path, and
n is the shorter of ``DUMP.CHIPS`` and SF. The test writes ``LOCK.THRESH``
with half that mean (rounded, at least 1 LSB of the 8.8 value, at most the
reset value 0x01F2) and ``LOCK.DWELL`` with its reset value of 4. It writes
``LOCK`` only where the main path's share of the AGC target power,
1/(1 + I + 2ν), lies below 0.375, and otherwise ``LOCK`` keeps its reset
value. That is the condition of the share format used before, kept so that
every seed makes the same register writes and its stimulus keeps its timing.

A finger on a wrong code phase sees a mean of (1 + I + ν)/(1 + I + 2ν) at
every dump length. The ``random:`` lines print both means beside the
threshold. A written threshold lies below the wrong-phase mean when
n < 2 + I + ν (SF 4 below about -3 dB chip SNR with one path), and a wrong
code phase then passes most of its tests.

``SEARCH_CENTRE``, ``SLIP``, ``REACQ``, ``SYMBOL``, the AGC and the chip
filter keep their reset values or the bench defaults, and the channel has no
fading, so truncation code 2 is reached only when a decoy burst or a missed
path runs into the reacquisition timeout.

``make test`` runs the seeds 1 to 20 as ``top_random_s1`` to
``top_random_s20``, and a few more seeds that each stand for a traced cause of
a failure (``top_random_s21``, ``s23``, ``s45``, ``s53``, ``s55``, ``s57``,
``s61``, ``s63``, ``s64``, ``s65``, ``s66``, ``s80``, ``s81``, ``s84``,
``s88``, ``s107``, ``s110``, ``s125``, ``s144``, ``s148``, ``s163`` and
``s173``).
``make regress`` runs seeds 1 to 200 with 3 jobs through
``dv/top/regress.py``, which builds ``tb_top`` into ``build/regress/``
(``SEEDS`` and ``J`` change the count and the jobs). A failing seed stays in,
listed in ``dv/known_failing.list`` with its reason until its fault is fixed.
The draw depends on the code of ``tb_random``, so a change there draws new
configurations for the same seeds, and the list must be checked again.

To narrow a failing seed down, rerun it with ``+trace=1``, which prints every
change of ``STATUS.STATE`` with its sample and every report's status.
``+trace=2`` adds the carrier word ``FREQ`` and its distance from the channel's
offset in bins, and ``+trace=3`` adds every finger assignment, release and
change of lock, every channel state with the AGC gain and power estimate, and
every path run with its peak list and the delay of each candidate against each
finger. With ``+trace=2`` or ``+trace=3`` a seed can see another
noise draw, because their register reads change the order in which the
testbench processes draw their random numbers. ``+trace=1`` reads nothing
more and keeps the draw. ``+carrier_trace=1`` follows the carrier unit's
ports instead of ``FREQ``, so it also keeps the draw. It prints every carrier
command, every start and stop of the FLL and every move of the word, each with
its distance from the channel's offset in bins. ``+fine_dump=1`` writes the fine timing search of the
first burst to ``fine.txt`` for ``dv/model/check_fine.py``, and
``+fine_burst=N`` takes burst N instead, counted from 1 in the order of the
hand-offs. Rerun it also with ``+whole_symbols=1``, which moves the lead
chips of the preamble into one more whole symbol and keeps the rest of the
draw. ``+noise_seed=N`` keeps the configuration, the burst plan and the data
bits, and draws the noise and the sink's ready pattern from N, so you can tell
a fault of the configuration from one of a single noise draw.

Running the tests
-----------------

Run every test with ``make test``. The tests are listed in ``dv/tests.list``
and in every ``dv/**/*.tests`` file, in the format given at the head of
``dv/tests.list``. ``K`` selects the tests whose names contain a string and
``J`` sets how many tests run at once, by default one per core (for example
``make test K=acq_ J=2``). ``dv/run_tests.py`` builds each bench once into
``build/sim/<bench>/`` and starts its tests as soon as it is built, each in
its own folder ``build/tests/<name>/``. A test on the bench ``python`` is a
model self-test, for which only the ``pre`` command runs and its output must
contain ``TEST PASSED``. The run ends with ``N passed, M failed``. A test
listed in ``dv/known_failing.list`` still runs, is not counted in ``M`` and is
reported as FIXED when it passes.

The benches whose build and tests take longest are built first, and ready
tests are started longest first, so that the run does not end on one long
build or test. The times come from ``dv/test_times.tsv`` (a bench's build as
``build:<bench>``). A test missing there is taken to be as long as the longest
test of its bench, and a bench as slow to build as the slowest. The file sets
only the order. After adding long tests or benches, rewrite it with
``python3 dv/run_tests.py --coverage --save-times`` and commit it.

The C++ compiler runs behind ccache (Verilator's ``OBJCACHE``), with its cache
in ``build/ccache/``. A C++ file that Verilator writes again unchanged is then
taken from the cache, so an unchanged bench is rebuilt in a few seconds and
the Verilator runtime files are compiled once for all benches. Set
``SNF_CCACHE=0`` to build without it. When ccache is not installed, the first
line of the run says so and everything is compiled.

``make test COVERAGE=1`` builds the unit benches with line and user coverage
and ``tb_top`` with user coverage, and keeps every test's ``coverage.dat`` for
``make coverage``. Assertions stay on in these builds. CI runs the tests this
way, so the report needs no second run (see Coverage).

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
     - every symbol once and in order, at most the model's 27 bit errors in
       2,048 bits, stamp on a path
   * - SF coprime to the code period (17 and 1,023)
     - ``top_sf_coprime``
     - as above
   * - SF 65,536 with the carrier at a bin edge
     - ``top_sf65536``
     - as above
   * - SF 65,536, a one-symbol preamble and an FLL pull-in that runs on
       into a unique word of two phase turns (K2 = 6)
     - ``top_sf65536_pullin_uw``
     - as above
   * - Symbol timing with the true boundary between hypotheses
     - ``top_timing_sf16`` (half-chip delay), ``top_timing_sf1000`` (31 lead
       chips and a half-chip delay)
     - as above
   * - Back-to-back bursts at the guard time
     - ``top_back_to_back``
     - as above, with a gap of 64 chips
   * - 256-chip preamble, M = 128, N = 64, K1 = 1, L = 1, period 31, at one
       sample every other cycle and at one per cycle
     - ``top_preamble_256``, ``top_preamble_256_rate1``
     - every burst received, finger 0 started within N samples of the
       deciding dwell (``tb_handoff_probe``)
   * - The same at both rates, 40 dB and a carrier 5.3 bins from the search
       centre
     - ``top_preamble_256_offset``, ``top_preamble_256_rate1_offset``
     - as above, and the first FLL update after every hand-off within 8/4096
       turn of the channel's turn between two dumps (``tb_fll_probe``), which
       the FLL bias of the channel control guide gives (both are known
       failures, see Known issues)
   * - The same preamble with a second path 28.4 chips behind at gain 0.5,
       T1 = 0x1707
     - ``top_preamble_256_second_path``
     - every burst received
   * - Preamble at the formula's length, alignment swept over four bursts
     - ``top_preamble_formula``
     - every burst received
   * - Doppler exactly between two bins
     - ``top_doppler_bin_edge``
     - every burst received, frequency word within half a bin
   * - Period 127 with M = 1,024: a window of 128 offsets refused (rule 19),
       then four bursts at 8 dB with N = 256
     - ``top_short_code_window``
     - ``CFG_ERROR`` 19 and its interrupt, every burst received, frequency
       word within half a bin
   * - FLL off, 12 dB, preambles 1.2 times the formula plus 200 chips, the
       code of each burst starting where the search meets it while it fills
       the filter: P = 511 with M = 512 and N = 256 or 1,024, and P = 127
       with M = 256 or 1,024 and N = 256
     - ``top_carrier_m512_p511``, ``top_carrier_m512_n1024``,
       ``top_carrier_m256_p127``, ``top_carrier_m1024_p127``
     - every burst received, frequency word within half a bin. The preamble
       of ``top_carrier_m512_p511`` (1,736 chips) lies under the bound of the
       carrier check (1,864 chips).
   * - FLL off, DBPSK SF 16, P = 511, six bursts with drawn alignments: a
       hand-off 0.51 bin off at M = 512, N = 256 and 10 dB with the
       preamble of 1,859 chips (5 under the bound of the carrier check),
       whole cells at M = 128 and 8 dB with 1,529 chips (1 under the
       bound), and
       saturated hand-off cells at M = 512, N = 352, K\ :sub:`1` = 2 and
       10.1 dB with the bound's 2,648 chips and the search centre 0.07 bin
       from the carrier
     - ``top_carrier_check_m512``, ``top_carrier_check_m128``,
       ``top_carrier_check_saturated``
     - every burst received, frequency word within half a bin
   * - The placements of ``top_carrier_m512_p511`` at SF 256 with a
       preamble of 8 symbols, which meets the formula
     - ``top_carrier_sf256_p511``
     - every burst received, frequency word within half a bin
   * - The placements of ``top_carrier_m512_p511`` with the FLL at its reset
       values (16 dumps of 64 chips), and P = 255 with M = 256 and N = 256
       (a preamble run moved on) with the FLL off and at its reset values,
       preambles 1.2 times the periodic formula plus 200 chips. Those with
       the FLL on meet the bound of the carrier check, and the 1,122 chips of
       ``top_carrier_m256_p255`` lie under its 1,274
     - ``top_carrier_fll_m512_p511``, ``top_carrier_m256_p255``,
       ``top_carrier_fll_m256_p255``
     - every burst received, frequency word within half a bin
   * - DQPSK at SF 51, M = 256 and N = 1,848 over P = 1,023 with K\ :sub:`1`
       = 2, the FLL at 16 dumps of 17 chips with ``FLL.K1`` 4, 1 dB chip SNR
       and the carrier 2.4 bins from the search centre. Burst 1 is handed off
       from a part-filled cell 1.3 bins off whose preamble run's cell has not
       grown past 1.5 times the hand-off's in raw energy
     - ``top_carrier_fll_m256_n1848``
     - every burst received, frequency word within half a bin
   * - Two paths merging and splitting (path 1 drifts across path 0)
     - ``top_paths_merge_split``
     - decisions over the crossing
   * - One path at 10 dB chip SNR, DBPSK at SF 16, 16-chip dumps,
       ``LOCK.DWELL`` 1 and ``LOCK_MAX`` 2, a 16-symbol unique word with a
       phase change on every symbol (0xFFFF) or on the first (0x0001)
     - ``top_lock_short_uw_ffff``, ``top_lock_short_uw_0001``
     - every burst received, no erased symbol, ``LOCK_LOSSES`` 0
   * - The same with ``LOCK_MAX`` 1
     - ``top_lock_short_max1_uw_ffff``, ``top_lock_short_max1_uw_0001``
     - every burst received, no erased symbol, ``LOCK_LOSSES`` 0
   * - The same with ``LOCK.DWELL`` 1 and 4- or 8-chip dumps at SF 16 or 8,
       ``LOCK_MAX`` 1 or 2 and the unique word 0xFFFF or 0x0001
     - ``top_lock_dump4_sf16_max1_uw_ffff``,
       ``top_lock_dump4_sf8_max2_uw_0001``,
       ``top_lock_dump4_sf8_max1_uw_ffff``,
       ``top_lock_dump8_sf16_max2_uw_0001``,
       ``top_lock_dump8_sf16_max1_uw_ffff``,
       ``top_lock_dump8_sf8_max1_uw_0001``
     - every burst received, no erased symbol, ``LOCK_LOSSES`` 0. A loss of
       lock on the noise after the data, which comes before the end event at
       SF 8 with ``LOCK_MAX`` 1, must not count.
   * - The same at SF 4 with 4- and 8-chip dumps, ``LOCK_MAX`` 1 and 2 and
       both unique words
     - ``top_lock_dump4_sf4_max1_uw_ffff``,
       ``top_lock_dump4_sf4_max1_uw_0001``,
       ``top_lock_dump4_sf4_max2_uw_ffff``,
       ``top_lock_dump4_sf4_max2_uw_0001``,
       ``top_lock_dump8_sf4_max1_uw_ffff``,
       ``top_lock_dump8_sf4_max1_uw_0001``,
       ``top_lock_dump8_sf4_max2_uw_ffff``,
       ``top_lock_dump8_sf4_max2_uw_0001``
     - every burst received, no erased symbol, ``LOCK_LOSSES`` 0. Before
       the lock test after symbol lock covered 32 chips, single 4-chip symbol
       tests missed in the data and five of these tests failed.
   * - Bursts 45 dB over the noise between them, reset AGC settings, handed
       off with M = 512 and, with a code of period 31 and M = N = 64, early
       in the preamble while the gain is still falling
     - ``top_agc_quiet_channel``, ``top_agc_quiet_short_code``
     - every burst received
   * - Constrained-random configurations, channels and events
     - ``top_random_s1`` to ``top_random_s20``
     - every programmed symbol of every burst leaves exactly once or its
       report carries a truncation code, decisions and report fields against
       the truth, statistics, cover points below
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
   * - Search rounds in periodic mode with a short code (period 127) and a
       long code (period 131,071), K1 = 2, the first M chips of the burst
       complete in the last dwell of round 3 or in the first dwell of round 4,
       preamble of the formula's length
     - ``top_round_short_last``, ``top_round_short_first``,
       ``top_round_long_last``, ``top_round_long_first``
     - the burst received
   * - Level-2 verification of a candidate found in the last dwell of a round,
       period 127, K1 = K2 = 2, preamble of the formula's length
     - ``top_verify_stream``
     - the burst received
   * - Level-2 verification at the smallest window, N = 64 and M = 128, where
       the verify has the least time to be queued behind the next round,
       K1 = 1, K2 = 2, period 127, preamble of the formula's length
     - ``top_verify_n64``
     - the burst received
   * - Triggered search, SF 8, period 171, a unique word and data of five
       symbols (40 chips, far shorter than M), four bursts
     - ``top_trig_short_burst``
     - one report per burst, so the search after a burst end finds nothing in
       the samples from before it
   * - Path search at SF 4, 16, 64 and 1,000 with a second path of half the
       amplitude 3, 17 or 31 chips behind the main path
     - ``top_path_sf<SF>_d<delay>`` (12 tests)
     - at least two fingers contribute (report word 0), decisions (at SF 4
       the model's allowance for the second path's interference, 27 errors
       in 4,000 bits at 3 chips and 37 at 17 and 31 chips)
   * - Path search at SF 4 with a second path of half the amplitude 17 chips
       behind, a burst of 200 data symbols that ends before a symbol-anchored
       run can give the path a finger
     - ``top_path_sf4_short``
     - at least two fingers contribute, so the preamble run found the path,
       and up to 9 errors in 400 bits, the model's allowance. Without the
       preamble run only finger 0 contributes.
   * - Two equal paths 17 chips apart at 9 dB each, DBPSK, SF 16, period
       1,023, ``SYMBOL.SOFT_SHIFT`` 7, four bursts of 40 data symbols
     - ``top_rake_buffer_sf16``
     - both fingers contribute, and over the four bursts the mean soft
       magnitude of data symbols 0 to 5, which come from the product buffers,
       lies within 25% of that of symbols 6 to 17, which the combiner gives
       with equal weights. The other path's interference spreads the soft
       magnitudes from 2 to 9, and 25% is about three standard deviations of
       the ratio. With the main finger alone in the buffer the ratio is
       about 0.6.
   * - As above with 3 data symbols, all from the product buffers
     - ``top_rake_buffer_short``
     - both fingers named in every report
   * - DQPSK at SF 8, period 1,050, 13 data symbols, 12.5 dB, 78 ppm slow,
       carrier -4.37 bins, ``SYMBOL.SOFT_SHIFT`` 0, so that the soft values
       clamp and the unique-word correlations of the hypotheses around the
       boundary are equal
     - ``top_boundary_sf8_short``
     - no bit error, although the earliest of the equal hypotheses, up to 2
       chips early, is taken
   * - Bursts of one data symbol at SF 4,096 (DBPSK, -6 dB, alone or with a
       second path of half the amplitude 5 chips behind) and at SF 1,000
       (DBPSK, -3 dB), and of two data symbols at SF 1,000 with a second path
       3 chips behind, so that the last data symbol comes from the product
       buffers
     - ``top_guard_one_symbol_sf4096``, ``top_guard_one_symbol_sf4096_paths``,
       ``top_guard_one_symbol_sf1000``, ``top_guard_two_symbols_sf1000_paths``
     - every burst received, and the search restarts within the guard time
       after every burst, also where the step search's hypothesis lies after
       the aligned boundary
   * - Three bursts of one data symbol at SF 4 (DBPSK), 8 (DQPSK) and 16
       (DBPSK), Gold code of period 511, M = 512, N = 256, a unique word of
       16 symbols, 10 dB chip SNR, one sample per cycle, bursts 134 and 138
       samples apart, so that the unique word is found after the data symbol
       has ended
     - ``top_guard_buffer_sf4_dbpsk``, ``top_guard_buffer_sf8_dqpsk``,
       ``top_guard_buffer_sf16_dbpsk``
     - every burst received, and the search restarts within 128 cycles of the
       last sample
   * - DBPSK at SF 64, Gold code of period 511, M = 512, N = 256, the
       16-symbol unique word 0x0065 with two errors allowed, 2 dB chip SNR,
       one sample per cycle, 10 bursts of 60 data symbols or 16 bursts of
       one, so that a hypothesis half a symbol off can match the word 2 to 5
       symbols before its place, and the same with the word 0x001D, which
       differs from its shifts behind the preamble in 4 of its bits
     - ``top_uw_early_sf64``, ``top_uw_early_sf64_s1``,
       ``top_uw_early_one_symbol_sf64``, ``top_uw_early_one_symbol_sf64_s7``,
       ``top_uw_early_sf64_uw1d``
     - every burst framed on data symbol 0 and received without bit error
   * - Paths at the edges of the path window, 32 chips ahead of and behind the
       main path, SF 16
     - ``top_path_minus32``, ``top_path_plus32``
     - as above, no bit error
   * - The weaker path (0.45) first and the stronger (0.85) 20 chips later,
       SF 32, DBPSK and DQPSK, 8 dB for the sum, 16 bursts, a preamble of the
       formula without the path term, with the FLL off or 256 chips of
       pull-in, so that the preamble run's result can come after the unique
       word has begun
     - ``top_paths_sf32_weak_first_short_dbpsk``,
       ``top_paths_sf32_weak_first_short_dqpsk``,
       ``top_paths_sf32_weak_first_pullin_dbpsk``,
       ``top_paths_sf32_weak_first_pullin_dqpsk``
     - every burst received
   * - As above with a preamble below the carrier check's bound (52 and 51
       symbols, delay 12 and 18 chips), two bursts, so that burst 1 is handed
       off on the weaker path and the main role moves 2 to 4 symbols into the
       stronger path's unique word
     - ``top_paths_sf32_weak_first_move_pullin_dbpsk``,
       ``top_paths_sf32_move_in_word_dqpsk``
     - every burst received
   * - The weaker path first and the stronger 26 chips later at N = 128,
       M = 128 and a code of period 127 (N below 2P), SF 32, DBPSK, 10 dB,
       256 chips of pull-in, one burst with a 1,152-chip preamble that meets
       the carrier check's bound of 1,130 chips, where the main role moves 308
       samples into the stronger path's unique word
     - ``top_paths_weak_first_move_sf32_n128_dbpsk``
     - the burst received
   * - The weaker path (0.45) first and the stronger (0.85) 26 chips later,
       SF 32, DBPSK, 8 dB, 16 bursts with 256 chips of pull-in, where the
       second path biases the symbol timing loop's error by about a chip in
       burst 6
     - ``top_paths_sf32_weak_first26_late_step_dbpsk``
     - every burst received, with its code phase on the true chip
   * - A fade in the data of burst 0 that recovers (35 or 45 symbols) and a
       path that leaves burst 1 for good (``+fade_at1``), SF 16, 10 dB chip
       SNR, ``LOCK_MAX`` 4, ``LOCK.DWELL`` 2, ``REACQ.TIMEOUT`` 100, DBPSK
       with periodic search and DQPSK with triggered search
     - ``top_fade_gone_dbpsk``, ``top_fade_gone_dqpsk_trig``
     - burst 0 complete, no bit error outside the fade and no erasure from 48
       symbols after it (``+return_allow``). Burst 1 truncated with status 2
       and truncation code 2 within ``REACQ.TIMEOUT`` + ``LOCK_MAX`` x
       ``LOCK.DWELL`` + 4 symbols of the fade, and no symbol decided from
       ``LOCK_MAX`` x ``LOCK.DWELL`` + 4 symbols after the fade on
       (``+fade_allow``)
   * - The same path that leaves for good in a single burst, with
       ``PATH.THRESH`` 4.0, so that path runs in the gap put fingers on noise
     - ``top_fade_gone_noise_dbpsk``, ``top_fade_gone_noise_dqpsk_trig``
     - as burst 1 above, with up to 64 more symbols before the cut
       (``+lock_allow``) for the symbols in which a finger on noise is locked,
       which the timeout does not count
   * - A fade of 80 symbols from data symbol 50 at the reset ``LOCK`` and
       ``REACQ`` values, where the lock count climbs back to 16 after the
       path returns
     - ``top_fade_back_reset_lock``
     - complete, no bit error outside the fade and no erasure from 80
       symbols after it
   * - A fade of 41 symbols from data symbol 59 in which the path moves 1.07
       or 1.95 chips earlier or 1.07 or 1.7 chips later (``+move0``), DQPSK,
       SF 16, P = 511, ``LOCK.THRESH`` 0.5, ``REACQ.TIMEOUT`` 400 and 400
       data symbols, since a path run takes about 130 symbols
     - ``top_fade_early_107``, ``top_fade_early_195``, ``top_fade_late_107``,
       ``top_fade_late_170``
     - complete, no bit error outside the fade and no erasure from 160
       symbols after it (``+return_allow``)
   * - The same moves of 1.07 and 1.95 chips earlier and 1.7 chips later at
       the reset ``LOCK.THRESH``, ``REACQ.TIMEOUT`` 100 and 240 data symbols
     - ``top_fade_reacq_early_107``, ``top_fade_reacq_early_195``,
       ``top_fade_reacq_late_170``, and seed 15 of the earlier moves
       (``top_fade_reacq_early_107_s15``, ``top_fade_reacq_early_195_s15``),
       where the main role moves to a finger that already holds the path
     - complete, no bit error outside the fade and no erasure from 108
       symbols after it (``+return_allow``), which is two REACQ runs, the
       lead of the new finger and its climb to ``LOCK_MAX``
   * - A fade of 44 symbols from data symbol 47, shorter than the lock
       run-down at the reset ``LOCK`` values, in which the path moves 1.59
       chips earlier or 1.36 chips later, DBPSK, SF 16, P = 511,
       ``REACQ.TIMEOUT`` 144, and the earlier move at ``LOCK_MAX`` 4 and
       ``LOCK.DWELL`` 2
     - ``top_fade_flank_early_159``, ``top_fade_flank_late_136``,
       ``top_fade_flank_short_lock_early_159``
     - complete, every data symbol from the return right or erased
       (``+return_errors``), and none wrong or erased from 60 symbols after
       it
   * - Fades of 25 to 45 symbols from data symbols 40 to 80 with the path
       back 1.1 to 1.7 chips earlier or later, SF 16, P = 511, 10 dB, at the
       reset ``LOCK`` values (a fade too short to bring the lock count to
       half) and at ``LOCK_MAX`` 4 and ``LOCK.DWELL`` 2
     - ``top_fade_flank_short_early_118``, ``top_fade_flank_short_early_134``,
       ``top_fade_flank_short_late_135``, ``top_fade_flank_lock_late_134``,
       ``top_fade_flank_lock_late_146``, ``top_fade_flank_lock_late_162``,
       ``top_fade_flank_lock_late_163``
     - as above. In ``top_fade_flank_lock_late_162`` the path comes back 914
       samples after the start of a REACQ run's dwells, in the last 29 % of
       its samples, and that run finds it
   * - Four draws of the same fades from a random sweep of 50 (seeds 900 to
       949, fade start 40 to 80, length 25 to 45, move 1.1 to 1.7 chips
       either way, ``REACQ.TIMEOUT`` the fade plus 100 symbols), one at
       ``LOCK_MAX`` 4 and ``LOCK.DWELL`` 2 and three at the reset ``LOCK``
       values
     - ``top_fade_sweep_lock_909``, ``top_fade_sweep_reset_932``,
       ``top_fade_sweep_reset_941``, ``top_fade_sweep_reset_946``
     - as above
   * - Draws of the same fades from later sweeps, at ``LOCK_MAX`` 4 and
       ``LOCK.DWELL`` 2 and at the reset ``LOCK`` values
     - ``top_fade_sweep_lock_113``, ``top_fade_sweep_lock_179``,
       ``top_fade_sweep_lock_2079``, ``top_fade_sweep_lock_4009``,
       ``top_fade_sweep_reset_4028``, ``top_fade_sweep_reset_4060``,
       ``top_fade_sweep_lock_4077``, ``top_fade_sweep_reset_4082``,
       ``top_fade_sweep_reset_4088``, ``top_fade_sweep_lock_4105``,
       ``top_fade_sweep_lock_4131``, ``top_fade_sweep_reset_4146``,
       ``top_fade_sweep_reset_4150``, ``top_fade_sweep_reset_4222``,
       ``top_fade_sweep_lock_3069``, ``top_fade_sweep_lock_4245``
     - as above
   * - Two equal paths 3 chips apart at -2.843 dB chip SNR, SF 16, three
       bursts of 500 data symbols and no fade, where the main finger misses
       a lock test now and then
     - ``top_erase_sf16_two_paths_low``
     - no erased symbol, stamp replayed on the model's bank
   * - Noise only with a level 2 that never passes
     - ``top_noise_false_alarms``
     - no hand-off, search rounds counted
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
   * - Dwell tree of four levels of one dwell each
     - ``top_event_levels4``
     - ``VERIFY`` seen while polling, every burst received
   * - Chip rate exactly -200 ppm, SF 16
     - ``top_event_ppm_minus200``
     - every burst received, at least one of them long enough for a
       repeated sample
   * - ``CTRL.ENABLE`` cleared halfway through a burst's data, with an update
       request pending
     - ``top_event_abort``
     - report status 2 with truncation code 3 and fewer symbols than
       programmed, the pending set applied at once, ``IDLE``, the
       ``TRUNCATED`` interrupt, the next burst whole at the new data length
   * - Decoy burst with an inverted unique word and one data symbol, then a
       real burst
     - ``top_event_decoy``
     - decoy not delivered, at most one report of its own (unique-word miss
       or truncation code 2, no data, words 2 to 4 at 0) with its interrupt,
       the real burst whole
   * - Sink stalled over a burst of more than 1,024 data words (FIFO full)
     - ``top_event_overflow``
     - report status 2 with code 1, at least 1,019 data words before the
       overflow, the symbol count of the delivered words, ``DROPPED_WORDS``
       equal to the rest of the burst's words, the ``OVERFLOW`` and
       ``TRUNCATED`` interrupts, the next burst whole
   * - Sink stalled over two bursts, so the second finds no report room
     - ``top_event_lost``
     - the first burst as above, one summary (status 3, code 4, the lost
       sequence number, count 1) before the third burst's report,
       ``LOST_BURSTS`` 1 and none of the lost burst's words in
       ``DROPPED_WORDS``, the ``LOST_BURST`` interrupt, the third burst whole
   * - Reset between bursts at one sample per cycle
     - ``top_event_reset_between``
     - outputs in reset, ``ID`` and a sample in the first cycle after it,
       registers and statistics at their reset values, no stream word, the
       next burst received as sequence 0
   * - Verification levels placed from idle with a reloaded reference:
       N = 64, M = 128, L = 3 with one dwell a level, period 127, one sample
       per cycle, 1,024 chips of preamble margin
     - ``top_event_verify_reload``
     - a stay in ``VERIFY`` of at least the long start of 576 samples, no
       false alarm, the burst received
   * - Preamble of one symbol that holds the formula: DBPSK, SF 1,024,
       M = 128, N = 256, period 127, 448 chips of pull-in
     - ``top_event_one_symbol_preamble``
     - every burst received
   * - Every path fades for good inside the data, ``LOCK_MAX`` 4,
       ``LOCK.DWELL`` 2, ``REACQ.TIMEOUT`` 100, in DQPSK and in DBPSK, where
       the symbol timing steps a chip while the lock count runs down
     - ``top_event_reacq_timeout``, ``top_event_reacq_timeout_dbpsk``
     - report status 2 with code 2, between the fade symbol and fewer than
       the programmed symbols, 1 to ``REACQ.TIMEOUT`` + 24 erasures
       (``+lock_allow``, one finger assigned in the gap, locked through its
       16-symbol lead and ``LOCK_MAX`` x ``LOCK.DWELL`` symbols of tests,
       which the timeout does not count), ``REACQS``
       and ``LOCK_LOSSES`` counted, the ``TRUNCATED`` interrupt, no bit error
       before the fade, the code phase of data symbol 0 within its bound
   * - ``CTRL.ENABLE`` written in ``IDLE``, ``SEARCH``, ``VERIFY``,
       ``HANDOFF``, ``TRACK`` and ``REACQ``, reads of ``STATUS`` back to back
       after the write at four cycle offsets
     - ``top_event_enable_latency``
     - ``SEARCH`` and ``IDLE`` within the latencies of the ``CTRL`` row of
       the interface specification, sequence numbers without a gap
   * - Chip rates of one sample in 24 and 300 cycles, SF 16, M = 128, N = 64,
       period 127
     - ``top_rate_24``, ``top_rate_300``
     - decisions, report fields, statistics, guard time
   * - One sample in 2,700 cycles, one burst at SF 16, M = 128, N = 64,
       period 31 (so no carrier-check term), the 288-chip preamble of the
       formula, 8 unique-word and 4 data symbols, the filter filled in the
       first dwell
     - ``top_rate_2700``
     - as above
   * - Channel enabled before the first sample after power-up, from a random
       flop state, samples from 100 to 500 cycles later, M = 64 and M = 256,
       period 511, preambles 1.2 times the formula
     - ``top_event_early_enable_m64``, ``top_event_early_enable_m256``
     - both bursts received, no assertion (``a_reference_in_time``)
   * - Reset after a burst received at M = 1,024 with the samples stopped,
       ``ACQ.SEGMENTS`` 4 and the enable 100 to 500 cycles before the samples
       come back
     - ``top_event_reset_segments``
     - both later bursts received, no assertion
   * - ``i_rst_n`` low for one rising edge in ``IDLE`` with a set applied, in
       ``SEARCH``, in ``TRACK`` and in a burst's data, period 511, M = 256
     - ``top_event_reset_one_edge``
     - ``STATUS``, ``CTRL`` and ``DATA_SYMBOLS`` at their reset values after
       each, no assertion (``a_cfg_stable``), the two bursts after the last
       reset received
   * - ``SLIP`` of 2^24, -2^24, 2^31-1 and -2^31, ``CODE_PERIOD`` 1 and
       ``IN_SHIFT`` 12 to 15 requested in ``SEARCH``
     - ``top_event_illegal_sets``
     - ``CFG_ERROR`` 18, 2 and 17 with the interrupt and nothing pending, no
       assertion, both bursts received
   * - Stored code of period 4,096 loaded, then all 128 words written again
       with no byte strobe and the inverted value
     - ``top_event_code_strobes``
     - both bursts received on the first code
   * - Scoreboard accepts a correct stream and catches planted faults
     - ``plant_scoreboard_self``
     - an erased DQPSK symbol after an entry to ``REACQ`` counts as one
       erasure and two erased bits, not as a bit error. A flipped bit, a
       repeated burst, a sequence gap, a stamp 3 samples off, an erased
       symbol with no fade and no entry to ``REACQ``, and missing bursts are
       all caught

Cover points
~~~~~~~~~~~~

The directed tests above create their conditions by construction. The random
test and the ``top_event_*`` tests sample the test plan's cover points into
the covergroups of ``tb_coverage`` (``dv/top/tb_coverage.svh``), and
``make coverage`` reports every bin as hit or missed. An event test sorts its
configuration into the classes of the random draw, with its SNR margin taken
over the same operating point. A bin that is never hit is listed as missed, not
dropped.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Covergroup
     - Cover point
     - Bins and how they are seen
   * - ``cg_config``
     - SF class, SF coprime to the period, code kind, LFSR degree,
       modulation, search mode, levels, path count, Doppler, chip-rate offset,
       preamble, unique-word length and errors, data length, SNR margin,
       sample rate, backpressure, discriminator
     - One sample per seed from the drawn configuration. The Doppler bin
       ``bin_edge`` is an offset of exactly k + 1/2 bins.
   * - ``cg_event``
     - Register write during a burst
     - Shadow write, RW write and update request while ``STATUS.IN_BURST``
       reads 1, a shadow write refused while the set is pending, and the set
       applied before the next burst's unique word
   * - ``cg_event``
     - Reset
     - The initial reset of every seed, a reset while ``IN_BURST`` is 1, a
       reset between bursts, and an ``ID`` read and a sample in the first cycle
       after a reset
   * - ``cg_event``
     - FIFO full, lost burst, long stall, abort, decoy
     - ``DROPPED_WORDS`` above 0 at the end, a lost-burst summary, a sink
       stall of 20,000 cycles or more, ``CTRL.ENABLE`` cleared while
       ``IN_BURST`` is 1, a decoy burst that was not delivered
   * - ``cg_event``
     - Paths merging and splitting
     - From the channel's truth, for a burst delivered complete: the drifting
       path comes within one chip of the main path during the unique word or
       the data (merge), and is more than one chip away again at the end after
       being within one chip or crossing (split)
   * - ``cg_event``
     - A sample skipped or repeated while a finger is mid-dwell
     - From the channel's truth, for a burst delivered complete: the chip
       rate offset times the samples of its unique word and data is at least
       1, so the chip interval was one sample (skip, positive offset) or three
       samples (repeat, negative offset) at least once while finger 0 tracked
       it. The ports do not show where the finger's dumps start, so a skip
       that lands exactly on a dump boundary cannot be told apart from one
       inside a dump.
   * - ``cg_report``
     - Report status and truncation code, fingers that contributed
     - Every report taken by the scoreboard: complete, unique-word miss,
       truncated with code 1, 2 or 3, lost-burst summary with code 4, and 1 to
       4 fingers in the mask
   * - ``cg_state``, ``cg_transition``
     - Channel states and transitions
     - ``STATUS.STATE`` polled over APB every 7 to 8 cycles during the seed.
       A transition is a change between two polls, so a state shorter than a
       poll interval can be missed and its transition then shows as its two
       neighbours.

Performance targets
-------------------

The long runs are scripts under ``dv/top/`` that build ``tb_top`` into
``build/targets/`` and print the measured figure next to the target.

An erased symbol carries no decision, so the target runs count every bit of
it as a bit error (two bits a symbol in DQPSK, one in DBPSK). The same holds
for the symbols that no report delivered, those cut from a truncated burst
and every symbol of a burst without a report of its own, and the target runs
add their bits to the bits sent as well as to the errors. The scoreboard
prints both kinds apart from the wrong decisions, as erased bits and
undelivered bits in its summary line, and ``target_ber.py`` and
``target_rake.py`` show how many of their errors are of each kind. Symbols
that the channel no longer carries after a fade are not counted. The
``+max_errors`` limit of a test counts wrong decisions only.

.. list-table::
   :header-rows: 1
   :widths: 22 46 32

   * - Script
     - Target
     - Method
   * - ``target_ber.py``
     - DQPSK BER at most 1e-3 at SF 16 and 100 ppm, 1.5 dB above the ideal
       Eb/N0, over 200,000 bits
     - scoreboard bit errors, erased bits and undelivered bits of 5-burst
       runs
   * - ``target_acq.py``
     - Pd at least 0.9 at 1e-4 false alarms per cell, 1.0 dB above the
       model's SNR, 1,000 bursts per point, at the bin centre, the bin edge
       and the bin edge with a quarter-chip timing error
     - see below
   * - ``target_rake.py``
     - rake gain at least 2 dB with two equal paths 3 chips apart
     - Eb/N0 per path at BER 1e-3 with one finger (``PATH.WINDOW`` and
       ``REACQ_WINDOW`` of 1 chip)
       and with the rake, each interpolated in log BER between the two
       points of a 1.5 dB grid around it, 64,000 bits per point
       (``--runs 8``); ``--k1`` and ``--path-thresh`` set the level-1 dwells,
       which path runs use too, and the rake's path threshold
   * - ``target_dll.py``
     - S-curve within 2% of the model, zero crossing within 1/64 chip
     - DLL off, noise-free channel, ``NUDGE`` sweep read through ``DISC``,
       scale fitted

The acquisition target measures the detector, so each preamble must be seen
by exactly one cell and no earlier false alarm may keep the channel busy.
``target_acq.py`` therefore uses a triggered search of the long code with
M = 1,024, one dwell of N = 2,048 offsets and one level, at the threshold of
``floating.acq_threshold_register`` for 1e-4 per cell. Bursts of DBPSK at
SF 256 (so that the unique word is still read at these chip SNRs) follow each
other at the guard time. The search restarts at the end of a received burst,
and its first run loads the reference with the long start, so its one dwell
holds the moment when the first M chips of the next burst are in the filter.
A burst is counted only when the burst before it was received, and
burst 0 is never counted, because the filter is not yet full of samples in the
first dwell after enable. The preamble is 12 symbols, which leaves 2,048 chips
after the first M for the rest of the dwell, the hand-off and the FLL. The
requantizer shift is 7, which puts the noise at about 2 LSB rms.

Pd is the probability that the search hands off on the burst's own cell, so a
detection is a hand-off whose finger 0 starts on the burst's code phase within
one chip. The runs use ``+handoff_trace=1``, which prints the phase of the
jump of generator 0, and the expected phase is that of the channel chip centred
16 samples before finger 0's first sample, because a frontend output sample is
centred 16 samples back. The report is not needed, because a unique-word miss
after a hand-off on the right cell is not a miss of the detector. A log without
the jump phase (runs from before ``+handoff_trace=1`` was added) counts a burst
as detected only when a report's time stamp lies within half a symbol of its
data symbol 0. The scoreboard's match within 2 samples is not used there,
because at SF 256 and these chip SNRs the time stamp is often tens of samples
off (up to 108 samples were seen).

The bursts follow each other at the guard time, so the first dwell after a
restart holds the moment when chip M - 1 of the next burst is centred on a
sample only while the search restarts within the 24 samples and 104 cycles
that the interface specification allows after the last sample (128 cycles at
the target's one sample per cycle). That leaves 16 samples of margin.
A burst whose first hand-off comes from a dwell that starts after that moment,
by less than N/2 samples, was never in the first dwell, because the search
restarted late. Such a burst is left out of Pd and printed, and the point
fails on it, because the restart broke the interface specification. A dwell
that starts later than that belongs to a run after a first dwell without a
pass, and its burst counts as a miss.

You can score the finished runs of an earlier measurement again, without
building or simulating, with ``python3 dv/top/target_acq.py --score
build/targets/tb_top --points bin_centre``. Runs without a scoreboard summary
are listed and not counted.

The false-alarm rate per cell is measured on noise only with the same
threshold and M, using ``+test=noise`` with N = 256 and a second level that
never passes. The crossings are peak-list entries, so cells of one offset and
cells within two offsets of a stronger entry count once, and at most eight
count per round. The script prints the commit it measured.

Measured results
----------------

The results table of the README gives every figure with its commit and make
target. The paragraphs below give the conditions that do not fit there.
The BER and rake rows on commits before ``8ab33cb`` scored an erased symbol
as right, and the rake row on ``8ab33cb`` leaves out the bits of the symbols
that no report delivered.

``.ci/run`` on a clean clone of commit ``2779946`` passed every step in
1,117 s on 8 cores that a whole-top synthesis, a layout and a target run
shared (``make test COVERAGE=1`` 591 s, ``make mutants`` 426 s, the rest under
a minute each). ``make test`` ran 299 tests: 290 passed and 9 are the known
failures below. Pinned to two cores with ``taskset -c 0,1`` on a clone of
commit ``07866a9``, with the rest of the machine busy, the same script took
3,753 s (``make test COVERAGE=1`` 2,018 s, ``make mutants`` 1,460 s). That run
failed ``plant_scoreboard_self``, whose reports came before the bursts'
arrival, and four mutant rows whose lines had moved or gone, and both are
fixed on the later commit, so its four rows did not run.

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - Target run
     - Commit
     - Measured
   * - ``make target-ber``
     - ``1aeaaf2``
     - BER 1.65e-4, 33 errors in 200,000 bits (95% 1.17e-4 to 2.33e-4), at
       an Eb/N0 of 10.70 dB, the ideal plus 1.5 dB. No symbol was erased or
       left undelivered, and all 100 bursts were reported complete. 20 runs,
       3 jobs, about 5 minutes with the build.
   * - ``make target-rake``
     - ``1aeaaf2``
     - One finger reaches BER 1e-3 at 11.10 dB per path and the rake at
       7.57 dB, a gain of 3.53 dB. The rake's points are 3.82e-2 at 5.5 dB
       (2,000 of the 2,443 errors in the symbols of one burst without a
       report), 2.09e-3 at 7.0 dB and 2.97e-4 at 8.5 dB. No run erased a
       symbol. 8 runs per point, 3 jobs, about 6 minutes with the build.
   * - ``make target-ber``
     - ``407f374``
     - BER 1.85e-4, 37 errors in 200,000 bits (95% 1.33e-4 to 2.57e-4), none
       erased or left undelivered, every burst reported.
   * - ``make target-rake``
     - ``407f374``
     - One finger reaches BER 1e-3 at 11.52 dB per path and the rake at
       7.51 dB, a gain of 4.01 dB. The rake's 5.5 dB point had one burst
       without a report (2,000 of its 2,494 errors). No run erased a symbol.
   * - ``make target-acq`` (scripts with ``--jobs 2``)
     - ``ed88ce1``
     - Noise 8.55e-5 false alarms per cell (562 in 6,569,984 cells). Bin
       centre Pd 0.929 (952 of 1,025) and bin edge Pd 0.990 (1,002 of 1,012),
       but both points fail because 5 and 1 bursts were not held by the first
       dwell after a search restart later than the guard time. Bin edge with
       a quarter-chip error Pd 0.995 (1,014 of 1,019), met.
   * - ``make target-long-sf`` (``--runs 5 --step 2``)
     - ``ed88ce1``
     - Every burst received at -15 dB at SF 4,096, 16,384 and 65,536, with
       the carrier within 1/8 cycle per symbol. At -17 dB 1, 3 and 1 of 5.
       The script's verdict is a pass at -15 dB for all three.
   * - ``dv/top/target_stamp.py``
     - ``ed88ce1``
     - SF 1,000 at -6 dB, 100 bursts: 88.0% on the true chip against the
       model's 94.1%, 96.0% within one chip, none outside the per-burst
       bound, not met. SF 16 with two equal paths, 1,000 bursts (985
       matched): 74.8% on the true chip against the model's 85.0%, 93.7%
       within one chip, none outside the bound, not met. The model's figure
       for this point was 66.3% on ``cb4ce6a``, and why it moved was not
       traced. The SF 4,096 and 65,536 points were not run.
   * - ``make target-rake``
     - ``8ab33cb``
     - Gain 3.46 dB, with 400 of the 843 errors of the rake's 5.5 dB point
       and 40 of the 177 at 7.0 dB in symbols that the fade check erased on
       these steady paths before its erasure took only faint lock misses.
   * - ``dv/top/target_rake.py --runs 4``
     - ``d3ac034``
     - Gain 2.88 dB with the path threshold taken from path-cell statistics,
       half the runs of the full target.
   * - ``dv/top/target_rake.py --runs 2``
     - ``5b3bc79``
     - Gain 3.29 dB with the combining weight per finger, the same as the
       3.29 dB of the same short run before the weight, a quarter of the runs
       of the full target.
   * - ``dv/top/target_rake.py --runs 4``
     - ``37cf18f``
     - Gain 3.15 dB, with one finger at ``PATH.WINDOW`` and ``REACQ_WINDOW``
       of 1 chip. One finger reaches BER 1e-3 at 10.36 dB per path and the
       rake at 7.21 dB. No one-finger report was combined from more than one
       finger. Seed 216 at 7.0 dB ran to its end. 2 of the 16 rake bursts at
       5.5 dB got no report. Half the runs of the full target.
   * - ``dv/top/target_rake.py --runs 2``
     - ``37cf18f``
     - Gain 3.63 dB, with one finger at ``PATH.WINDOW`` and ``REACQ_WINDOW``
       of 1 chip. One finger reaches BER 1e-3 at 10.84 dB per path and the
       rake at 7.21 dB. No one-finger report was combined from more than one
       finger, and every burst was reported. A quarter of the runs of the
       full target.
   * - ``make target-dll``
     - ``19bfc40``
     - Power discriminator 0.51% of the peak off the model, zero crossing at
       +0.0007 chip. Dot product 0.62%, zero crossing at +0.0006 chip. Both
       with ``MAG_SHIFT`` 12, so that the noise-free acquisition peak does not
       saturate.
   * - ``make target-long-sf``
     - ``92c5e7f``
     - Not met, and not run again with the boundary bank or the new
       received rule. The points are in the interface specification (Long
       spreading factors).
   * - ``make target-acq``
     - ``a829c9f``
     - Met at every point (table below). Not run again on the path threshold,
       the carrier fraction or the triggered tree.
   * - ``dv/top/target_stamp.py --bursts 100``
     - ``cb4ce6a``
     - SF 16 with two equal paths 3 chips apart at -2.84 dB per path: 96 of
       100 bursts matched, 81.2% on the true chip against the model's 66.3%,
       99.0% within one chip, none outside the per-burst bound. SF 1,000 at
       -6 dB with the reset ``LOCK.THRESH`` of that commit (0x0030 in the
       share format): 33.0% on the true chip against
       the model's 94.1%, 2 bursts outside the bound. A tenth of the bursts
       the target asks for, and the SF 4,096 and 65,536 points were not run
       (about 38 hours with 2 jobs).
   * - ``dv/top/target_stamp.py --bursts 100 --points sf1000``
     - ``2743527``
     - SF 1,000 at -6 dB with ``LOCK.THRESH`` 0x000e (share format): 100 of 100 bursts
       matched, 86.0% on the true chip against the model's 94.1%, 98.0%
       within one chip, 100% within the 99.9% figure of 2 chips, none outside
       the per-burst bound. Not within the 3 points the target asks for.
   * - ``dv/top/target_stamp.py --bursts 30 --points sf1000``
     - ``85423cc``
     - SF 1,000 at -6 dB with the reset ``LOCK.THRESH``: 30 of 30 bursts
       matched, 90.0% on the true chip against the model's 94.1% (92.1% on
       the boundaries the bank can sum), 100% within one chip, none outside
       the per-burst bound. Too few bursts to decide the 3 points the target
       asks for.

``make target-acq`` was run in full on commit ``a829c9f`` with 3 jobs, and no
run stopped.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Point
     - Chip SNR (model)
     - Measured
   * - Bin centre
     - -17.35 dB (-18.35 dB)
     - Pd 0.905, 924 of 1,021 bursts (95% 0.885 to 0.921)
   * - Bin edge
     - -13.43 dB (-14.43 dB)
     - Pd 0.937, 948 of 1,012 bursts (95% 0.920 to 0.950)
   * - Bin edge, quarter-chip timing error
     - -12.46 dB (-13.46 dB)
     - Pd 0.961, 1,021 of 1,062 bursts (95% 0.948 to 0.971)
   * - Noise only, threshold 0x0936
     - none
     - 8.96e-5 false alarms per cell, 915 crossings in 10,207,232 cells of
       2,492 rounds (95% 8.40e-5 to 9.56e-5), target 1e-4

``make target-acq`` on commit ``f68d32e`` measured Pd 0.879 at the
bin centre by the earlier rule, which counted every burst after a received one
and took a report as the detection: 883 of 1,005 bursts (95% 0.857 to 0.897).
Each of the 122 missed bursts had a hand-off during the burst, and its report
was a unique-word miss (95), a chance match (26) or a report that no burst
explains (1). A chance match lies more than half a symbol from data symbol 0,
but in the traced runs below each of the 12 came after a hand-off on another
cell, so none was a stamp error of a burst's own report. Scored again with ``dv/top/target_acq.py --score``, 47 of those bursts
were not held by the first dwell, because the search restarted 148 to 458
cycles after the last sample of the burst before. The other 958 give Pd 0.922
(883 received, 95% 0.903 to 0.937), and the point fails on the 47 late
restarts. These logs have no jump phase, so a detection there is a received
burst. A rerun of 6 of the seeds with ``+handoff_trace=1`` found every missed
burst in them handed off on another cell, 46 to 934 chips off, and every
received burst on its own code phase. Their reruns repeated the original runs
exactly, and their 72 counted bursts give the same score by either rule.
The same run, by the earlier rule, measured Pd 0.985 at the bin edge (989 of
1,004, 95% 0.975 to 0.991), 0.995 at the bin edge with a quarter-chip error
(1,020 of 1,025, 95% 0.989 to 0.998), and 8.73e-5 false alarms per cell on
noise (572 level-1 crossings in 6,553,600 cells, 95% 8.04e-5 to 9.47e-5), so
those three points pass. They were not scored again with ``--score``.

``dv/top/target_acq.py --points bin_centre --bursts 40 --jobs 2`` on commit
``b6cb821``, with the jump phase, gave Pd 0.929 (39 of 42 bursts, 95% 0.810 to
0.975), and 4 more bursts were not held by the first dwell, so the point
fails. On this RTL the two rules differ. One burst was received after a
hand-off 594 chips off its code phase, because the preamble run moved the main
finger onto it, and counts as a miss. Another was handed off on its own code
phase, missed its unique word and counts as detected.

``make regress`` passed 144 of 200 seeds on commit ``455c098`` with 3 jobs in
43.1 minutes, and 5 more are known failures of ``make test``. The replay of
the boundary bank passed on every passing seed. No seed lost or duplicated a
symbol, none crashed and none reached the runner's wall-clock limit. The
failing seeds are counted once, under their first failure. The bench rules of
Random test (chance matches, cut bursts inside a stall, the short-preamble
corner) were written after this run.

.. list-table::
   :header-rows: 1
   :widths: 60 10 30

   * - First failure on commit ``455c098``
     - Seeds
     - Cause, where traced
   * - Time stamp and code phase name different chips
     - 25
     - stamp kept the nominal chip period (56, 87, 103, 110, 128 and others);
       a chance match of the unique word after the burst (23, 51, 61, 64,
       110, 136, 164, 191)
   * - Missed burst
     - 19
     - a pull-in that breaks the FLL rule (57, 65, 67, 88, 92, 97, 113, 144,
       147, 159, 190); the burst's own energy in the noise sum (55, 124, 141);
       a false hand-off at the first decision after enable (31, 58, 156)
   * - Code phase of data symbol 0 outside its bound
     - 6
     - the bank off below SF 256 (21, 66); a winner half a symbol from the
       boundary with a 3-symbol unique word (125)
   * - Frequency word more than half a bin off
     - 2
     - the short-preamble corner outside its promise (57, 190)
   * - Time stamp outside its bound
     - 1
     - not traced (43)
   * - A report with no transmitted burst
     - 1
     - not traced (116)
   * - Bit errors beyond the model's allowance
     - 1
     - not traced (117)
   * - A burst still open after its timeouts
     - 1
     - the bench stopped its drain in ``HANDOFF`` (30)

``make regress`` passed 178 of 200 seeds on commit ``f68d32e`` with 3 jobs in
42.7 minutes, and 4 more (1, 17, 84 and 107) are known failures of
``make test``. The table sorts all 22 by first failure. "Traced" means a rerun
with ``+trace=1``, "model" a run of ``dv/model/acq_self_noise.py`` on the
drawn code, window and path, and the other seeds were classed from the
hand-off and report lines of their logs against the channel's burst plan.
The scoreboard then had no candidate for a report that completes before data
symbol 0 of the burst in progress. It now has one (see Top-level testbench), which
changes the first failure of seed 23 alone (to its stamp and code phase).

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - First failure on commit ``f68d32e``
     - Seeds
     - Cause
   * - A report that no transmitted burst explains
     - 1, 23, 54, 61, 64, 74, 77, 87, 103, 126, 136, 164, 173, 191, 194
     - the report of the burst before comes before the end of its last data
       symbol and the search hands off on its rest (61, 64, 77, 173 and 191
       traced, the others from their logs, with the deciding dwell 92 to 53,719 samples
       before or up to 1,150 samples after the burst's end); a unique word
       matched early on an unlocked main finger after ``REACQ`` (23 traced).
       In 173, also traced, the first burst's stamp lies exactly one symbol
       early as well (see Known issues)
   * - Missed bursts beyond the model's Pd
     - 55, 63, 84, 124, 141
     - the burst's own energy in the noise sum, lowest peak 11.2, 17.4 and
       14.3 times the mean cell against T\ :sub:`1` = 23.03 (55, 124 and 141,
       model); a hand-off on the rest of burst 0 that keeps the channel
       through burst 1 (63 traced); a unique word missed on a locked main
       finger after a path run (84, known)
   * - Time stamp and code phase name different chips
     - 107
     - hand-offs on the rest of every burst before the next one arrives (from
       its log, not traced further)
   * - Bit errors beyond the model's allowance
     - 17
     - burst 1 after the reset reported with 2 bit errors and a zero value,
       burst 0 with its stamp a symbol early (traced, see Known issues); the
       hand-off on noise after the reset known before did not recur

``make regress`` passed 191 of 200 seeds on commit ``59e96ca`` with 3 jobs in
26.8 minutes, and 4 more (17, 55, 84 and 173) are known failures of
``make test``. Since ``f68d32e`` a complete burst ends only after every finger
has passed its last data chip, and the first search after reset waits for 2M
fresh samples, so every seed of the first row of the table above passes apart
from 173, and so does seed 63. A product that floors to 0 now gives +1 and is
scored, where the scoreboard skipped a zero value before, so a data symbol
that carries almost no energy now shows as a bit error.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - First failure on commit ``59e96ca``
     - Seeds
     - Cause
   * - Bit errors beyond the model's allowance
     - 65, 86, 117
     - one data symbol of a burst of 1 to 6 data symbols is decided wrong at
       a model BER below 1e-13, with soft values near 0 (from the logs; see
       Known issues)
   * - Time stamp and code phase name different chips
     - 25
     - a chance match of the 1-symbol unique word one symbol early, whose
       stamp and code phase name chips 5.5 samples apart (from the log, not
       traced)
   * - Missed bursts beyond the model's Pd
     - 141
     - the burst's own energy in the noise sum (model)

Known issues
------------

Every test named here fails and is listed in ``dv/known_failing.list`` with a
one-line reason, so it runs in ``make test`` without failing it. A pass is
reported as FIXED, and the line then goes. The other items are limits of the
design that a test, a target run or a reading of the RTL shows but that do
not fail a test.

Time stamp and boundary
~~~~~~~~~~~~~~~~~~~~~~~

The boundary behind the time stamp is placed by the fine timing search and
then by the boundary bank (symbol unit guide, Fine timing and Boundary bank).
The bank runs at every SF from 4 to 65,536 and sums the data transitions of
the fingers in lock at ``uw_found``, not those of the unique word. Below SF 256 its frame
point lies 2\ :sup:`8 - floor(log2 SF)` - 1 symbols earlier than from SF 256
on, so a burst of fewer data symbols than that plus 3 gets no bank move, and
its boundary rests on the fine search alone. ``top_random_s21`` (SF 104) and
``top_random_s66`` (SF 128) landed a chip off on commit ``dbb658e`` where
their bound is 0 chips. Both now end on the true chip after a bank move of one
chip and are in ``make test``.

The accuracy rule of the interface specification counts the changes at
boundaries 1 to F - 1, the ones the bank sums. The scoreboard cannot see where
the bank arms, so a bank armed in the last quarter of data symbol 0 sums one
change fewer than the rule counts, and its bound is then slightly too tight.

``make target-stamp`` is not met. At SF 1,000 and -6 dB the reset
``LOCK.THRESH`` of the share format before the lock statistic was normalized
to the dump's noise floor lay above the finger's share of the prompt power, so
the script wrote 0x000e in that format for that point, as
``top_timing_sf1000`` did. Both now keep the reset value, and the target has
been run again only on 30 bursts of the SF 1,000 point (table above). With
0x000e 86% of 100 bursts landed on the true chip on
commit ``2743527``,
against the model's 94.1%. The gap was traced on 60 bursts of that point
(``dv/top/target_stamp.py`` plusargs with ``+bank_dump=1``, seeds 1001 to
1006, 10 bursts each, on the RTL of commit ``109c182``, whose bank takes no
timing step or overrun path at this point and so sums as before). The chips reach
the bank at -6.0 dB chip SNR, no data symbol is erased and no timing step is
taken. A floating-point estimator on the same chips and transitions picks the
bank's candidate in 58 of the 60 bursts, and the 8-bit direction costs one
burst. The loss lies in the transitions the bank sees. The model sums all 15
changes between the 16 data symbols, but the bank can sum boundaries 1 to 13
at most. Boundaries 14 and 15 are decided after the start of symbol 15, where
the report takes its frame. Boundary 1 was never summed, because the
alignment lands at ``chip_in_sym`` 492 to 710 of data symbol 0, which then
gave no direction. The bank now takes that direction. On the same 60 bursts
52 landed on the true chip before the change and 54 after it. The model
restricted to boundaries 1 to 13 puts 91.9% on the true chip, which the
script prints for information, so a design that keeps the report's frame
rule cannot reach 3 points of the 94.1% that the target compares with. The
full 100-burst run was not repeated.

``top_random_s1`` (SF 65,536, one preamble, one unique-word and one data
symbol, -9.3 dB chip SNR): the unique word matches at hypothesis 3, about 3.6
segments after the true boundary, and the fine search walks seven steps later
on one measurement per hypothesis, so the frame lands 40,602 chips late. The
only chip the stamp unit takes is then the first of the new frame (chip 35,654
of data symbol 0). The unit now computes that chip again at every chip period
record (burst unit guide, Time stamp), where it used to keep the nominal 2
samples per chip. The seed still fails, because the main finger runs ahead of
its path. Its chip period measures 127.93/64 samples from 64 to 4,096 chips,
about 550 ppm short of the channel's, and its code phase at the chip taken is
2.2 chips off the channel's. With that period the stamp and the code phase
name chips 31 samples apart, against 8.6 samples with the nominal period. The
late unique word and the one bit error remain as well.

Since a complete burst ends only after its last data chip, ``top_random_s1``
passes. Its stamp is 10.49 samples and its code phase 5 chips off the true
chip, and the two name chips 0.49 samples apart. No second report follows.
Which later chip or period record the stamp now takes was not traced.

Of the seeds of ``make regress`` on commit ``455c098`` whose first failure
was a time stamp or code phase, 25 were run again with the stamp change and
the start flag. Seeds 56, 87, 103, 110 and 128 now pass. In seeds 47, 54, 86
and 195 the stamp and code phase of the first burst now agree and another
failure remains. Seeds 23, 25, 43, 51, 61, 64, 74, 77, 85, 93, 125, 136, 164,
191, 194 and 198 still fail on their stamp or code phase, most of them at SF
4,097 or more with one data symbol and a frame set late. They were not traced,
apart from seed 23 (burst unit guide, Limitations). With the stamp change alone the
same results were found for seeds 47, 54, 56, 86, 87, 103, 110, 128 and 195.

``top_random_s5`` passes at the revision of the step search (symbol unit
guide, Fine timing). Whether that change or an earlier one made it pass was
not checked, and the paragraph below describes the failure as it was
traced.

``top_random_s5`` (DQPSK, SF 1,179, four paths, two of them 25 and 27 chips
behind the main path at 0.45 of its amplitude): the pull-in that the random
test now derives lengthens the preamble from 4,100 to 14,596 chips, and bursts
0 and 1 now end on 3 and 4 fingers where they ended on finger 0 alone. They
land 888 and 689 samples early, outside their bounds, with 2 bit errors in
burst 1. Why the boundary moves with the added fingers was not traced.

``top_random_s8`` (SF 32, stored code of period 23, four paths) passes since
the bank runs below SF 256. The symbol timing loop still steps the correct
boundary one chip early at data symbol 182, and the bank, which sums 2,966
transitions in the frame of its arm, moves it back by one chip at the frame
point, so the report is on the true chip.

The bias behind the loop's step in ``top_random_s8`` was traced. The
alignment is exact from data symbol 2 to 181, then the symbol timing loop
steps the correct boundary one chip early and never back. The loop's input is
biased from the first data symbol on, not late in the burst. On the true
boundary the main finger's error e/E x SF/2 averages -0.67 chip over data
symbols 4 to 181, in windows of 30 symbols between -0.12 and -0.95 chip. The
other three paths carry the same phase change 2.9, 20.3 and 25.6 chips after
the main path, inside or next to the finger's mid-symbol window, and with a
code of period 23 their despread residue averages to the code's periodic
correlation at those lags rather than to zero. A noise-free calculation of e
and E on this channel and code (``python3 dv/model/stl_multipath.py``) gives
-0.68 chip on the true boundary, 0 for the main path alone, and +0.19 chip
with the boundary one chip early, against +0.15 measured after the step. A
bias beyond half a chip makes the sum W grow, so the loop steps once its noise
test passes and then stays, because +0.19 chip lies inside half a chip. Fingers 1
to 3 sit on code phases with no path and add errors of up to 7 chips in the
few dozen symbols in which they are locked after their assignment, which
brings the step forward. No change was made, because the bias comes from the
discriminator and not from the loop.

``symbol_fine_sf65536_noisy`` (DBPSK, SF 65,536, -13.5 dB chip SNR, 6-symbol
unique word): the four measurements of the winner spread by tens of chips,
the alignment is 5 chips off, and the bank sums the one data transition it
sees and ends 4 chips off. The model agrees with every step. With four
measurements at this SNR the model puts 63% of alignments more than a chip
off (symbol unit guide, Limitations), so the test's 1-chip tolerance is not
met on most seeds.

``top_lowsnr_single_path_2009``, ``_2006`` and ``_101`` (DQPSK, SF 16, one
steady path at -5.75 to -5.9 dB chip SNR, 3 bursts of 500 data symbols, no
erasure and no loss of lock allowed) were traced with ``+trace=3``, which
prints every symbol phase command with its source. In one burst of each the
alignment at the unique word ends a chip off (137 or 139 where 138 is true),
and neither the symbol timing loop nor a flank move steps the frame. The
finger stays on its path throughout, because its code phase keeps the same
offset from the channel's up to the loss of lock. The alignment equals the
model (``check_fine.py`` on a ``+fine_dump=1`` run of seed 2009, whose first
burst is the chip-off one), and the model's step search is a chip or more off
in 31% of bursts at -5.9 dB (symbol unit guide, Limitations). On the chip-off
frame of seed 2009 the main finger's mean prompt power on 16-chip symbol
dumps was 464 against 595 and 641 in the two bursts on the true frame (a
scratch monitor of the dumps, not in the bench), its lock test failed 31 of
47 tests (``+trace=4``), and the fade check erased from the fourth failure in
a row on. In seed 2009 the lock ran out and the REACQ timeout truncated
burst 0 at 393 symbols, before the bank's frame point. In seeds 2006 and 101
the bank moved the frame back by one chip at its frame point, but inside the
gap, so the report kept the frame from before it (interface specification,
Burst report). Note that ``+trace=3`` changes the outcome of these two seeds
on the same binary (190 and 68 erased symbols against 142 and 215 without
it), which was not traced, so their traces show a neighbouring run with the
same chip-off alignment. Seeds 2012 (-5.95 dB) and 2021 (``LOCK_MAX`` 8,
-5.53 dB) of the same line fail in the same way, one chip early and late, and
are not in the test list. The error thus comes from the specified estimators and from
the lock test's margin on symbol dumps at this SNR, not from a fault in a
loop, and the RTL was not changed. The bit-error allowances are those of
``symbol_weight.py --allowance 16 0 0 SNR 3000 --main-only`` for the one
finger.

``top_lowsnr_single_path_3017`` (the same line at -5.34 dB with ``LOCK_MAX``
12) was traced with ``+trace=4``, ``+fine_dump=1`` and ``+bank_dump=1``, and
the traced run gave the same reports as the plain one. In burst 0 the
unique-word winner is hypothesis 1, which lies on the true boundary. The
estimates of hypotheses 2, 3 and 4, one to three chips after it, are 0, 0 and
+1 where -1 is expected, so the step search scores the step from hypothesis 4
to 5 at 5 against 0 and 1 at the true step, takes hypothesis 5, and the
alignment ends 4 chips late (code phase 142 for 138). ``check_fine.py`` agrees
with every measurement, estimate and the command. No loop step or bank move
follows. The main finger then missed 14 of 16 lock tests (``+trace=4``), so
its count fell from 12 to 0 by sample 8,851, and the REACQ timeout truncated
the burst at 193 symbols, long before the bank's frame point at data symbol
483. The model's replay of the bank's windows up to the loss of lock had its
best candidate at -3 chips, but the report keeps the frame of the alignment
(interface specification, Burst report). The model of the step search puts
0.83% of bursts four or more chips off at this SNR (symbol unit guide,
Limitations), and the model of the lock test misses 0.67 of the tests on a
frame four chips off (finger unit guide, Lock detector), so this is the same
limit as in seed 2009. The report with sequence number 1 that follows is not
burst 0 again. It comes from a hand-off at sample 21,687 on the last data
symbols of burst 0, which is on the air up to sample 22,410 and whose code the
finger follows until its lock runs out after the burst. The REACQ timeout
truncates it before any unique word, so it has no data and no time stamp
(interface specification, Bursts).

The symbol timing loop needs 8 differences of its updates before its first
decision. At SF 1,000 and -6 dB chip SNR a burst of 16 data symbols gets no
step, and no prior for the noise sum helped (symbol unit guide, Symbol timing
tracking).

Acquisition and path search
~~~~~~~~~~~~~~~~~~~~~~~~~~~

After every hand-off a preamble run correlates the whole reference on the
preamble and gives the second path a finger whose first chip comes 3,584
samples after finger 0's assignment (channel control guide, Preamble run).
The run is made only with a code period of at least M - 1 chips, because a
shorter code repeats in the reference, and its side lobes gave
``top_random_s81`` (P = 58) a finger with no path. The run's cells still hold
the main path's side lobes, the same in every run, and in the model a cell
more than 1.5 chips from both paths passed in 6 of 200 runs at SF 1,000 and
-6 dB chip SNR (interface specification, Path search). With a preamble shorter than the path term of the preamble length (interface
specification), the symbol-anchored runs find the path instead, and they now
start about 2,600 samples later than before.

A path more than half the code period from the main finger is framed a whole
period off (channel control guide, Limitations). In ``top_random_s356``
(DBPSK SF 16, stored code of period 48, paths 29.6 chips behind the main
path) a scratch monitor of the deskew inputs showed that the second finger's
products of symbol m + 3 agree in sign with the main finger's products of
symbol m in 1,165 of 1,175 symbols. Before the agreement check of the symbol
unit (symbol unit guide, Deskew and combining) burst 3 had 20 bit errors from
symbol 106 on, where that finger became ready and joined the sum, and
``top_paths_sf16_behind29_p48`` (two equal paths, period 48) had 498 of 2,000
bits wrong. With the check ``top_random_s356`` passes with no bit error, and
``top_paths_sf16_behind29_p48`` has 2 bit errors, in data symbols 2 and 3 of
burst 1. A scratch monitor of the column reads showed the second finger left
out of the sum on every symbol of both bursts, and the first symbol combined
in burst 1 is data symbol 4, so the two symbols are decided before it. The
commit before the check gives the same two errors among its 498, and their
cause was not traced, so the test stays in ``dv/known_failing.list``.
``top_paths_sf16_behind29_p64`` passes with the period raised to 64. Of the
random draws of seeds 1 to 400 (``+draw_only=1``), 35 place a path within 32
chips of the strongest path but more than P/2 chips from it, and only seed 356
also has P a multiple of SF. The unit test ``symbol_weight_sf16_fold`` gives
a second finger the symbol labels of 3 symbols later and fails without the
check, and ``symbol_weight_sf16_short_code`` requires a second finger of the
right frame to be taken in.

The drop of the symbol unit (symbol unit guide, Deskew and combining) keeps
SF 4 with a half-amplitude second path at the error rate of the main finger
alone. A path closer in amplitude is not covered. In the model at SF 4, 10 dB
chip SNR and a second path of 0.7 amplitude 3 chips behind, the weak finger's
SINR lies only about 2.4 octaves below the main finger's, so it is mostly kept,
and the rule gives a BER of 2.0 x 10\ :sup:`-2` against 1.6 x 10\ :sup:`-2` for the
main finger alone (20,000 symbols). At delays below SF the interference in the
two fingers comes from the same chips, and no weight per finger removes that.
The drop also costs most of the gain of a weak path in noise at SF 16 and -2
dB, and about half of it at SF 64 and -8 dB, because the SINR of a weak finger
is underestimated there.

The combining weight of each finger (symbol unit guide, Deskew and
combining) reaches a finger only after its first 16 symbols, so a burst
shorter than that combines its fingers with equal weights. In
``top_path_sf4_d17`` the second path's finger is dropped for all but 18 of
1,989 symbols, and the burst ends with 13 bit errors. The shifts alone gave
14 on the commit before the drop, and equal weights gave 41 before the shifts.

``top_path_minus32`` (SF 16, the weaker path 32 chips ahead of the stronger
one) passes since the main finger follows the stronger path of the preamble
run (channel control guide, Main finger). Acquisition hands off on the weaker
path (finger 0 assigned at sample 3,196), the preamble run's result at sample
5,569 gives the stronger path finger 1 with start index 6,590, and finger 1
becomes the main finger at its first chip (sample 6,628), before the unique
word (8,256 to 8,768 on that path). The burst is received on the stronger path with no bit
error and the stamp on data symbol 0 (``+trace=3``). Before the change finger
0 kept the main role, lost lock inside the unique word, and the burst ended by
the unique-word timeout. ``dwell_main_move`` checks the move and the cases that
must leave the main finger alone.

``top_random_s84`` (SF 4, period 255, M = 832, a second path 6.15 chips
behind at amplitude 0.31): burst 2 is handed off on the weaker path. In the
deciding dwell the later path lies on offset 4, and the stronger one about 8
offsets before offset 0, outside the window. Finger 0 then despreads the weak
path with the strong one as interference, its hypothesis decisions are random
from the first symbol on, and the unique word is missed (best 5 errors, 1
allowed). The path run finds the stronger path, but its finger starts after
data symbol 0 of that burst, and with a period below M - 1 there is no
preamble run, so the main finger cannot move before the unique word. The
finger's assignment does not disturb the main finger's chips. This was traced
with ``+fine_dump=1 +fine_burst=3`` and a scratch monitor of the search
results.

Seed 109 of ``make regress`` (SF 8, period 20) and, before the combining
weight, ``top_random_s81`` (SF 4): the path search gives a finger a code phase
with no path, 4 to 15 chips from the main path, and its product adds bit
errors where none are allowed. ``top_random_s81`` passes with the weight,
which makes such a finger's product small, and seed 109 was not run again.
The weight reaches a finger only after its first 16 symbols. From merge
``f100f9a`` on, whose growth rule moved the hand-offs of ``top_random_s81``,
its third finger was assigned at data symbol 1,303 of burst 0 on a side lobe
16 chips behind the path and combined at equal weight until it was ready.
Its product at data symbol 1,307 (-751, -65) cancelled the main finger's
(741, -157), and the symbol was decided with one bit error where none is
allowed. A finger that is not ready is now dropped while another finger is
ready (symbol unit guide, Deskew and combining). The symbol was found with
``+trace=3`` and a temporary monitor of the deskew buffer's writes and sums.

The random test used to draw its thresholds for K independent dwells. The
dwells of a round share M - N/2 chips of samples, so a noise cell of
``top_random_s17`` (M = 768, N = 136, K1 = 3) behaves nearly like one dwell.
Its threshold of 0x09B7 let noise pass at 2.9 x 10\ :sup:`-5` per cell, and
the 0x07ED of ``top_random_s14`` (K1 = 4, M = 1,024, N = 256) let it pass at
1.0 x 10\ :sup:`-4`. The test now writes the threshold of the overlapping
dwells (0x154D for ``top_random_s17``). With the new thresholds the two
level-1 false alarms of burst 1 in ``top_random_s14`` (cells 9.69 and 8.98
times the mean against 0x07ED) are gone.

``top_random_s17`` (SF 4,761 at -11.83 dB chip SNR, a Gold code of period 31,
N = 136, three paths) now fails on burst 1 alone. Burst 0 is received, and no
hand-off follows the reset after it. Burst 1 is handed off with its code
phase 10 chips and its stamp 19.81 samples before the main path, which is
where path 1 lies one code period back (21.25 chips behind the main path at
amplitude 0.35). It is reported with 2 bit errors where none are allowed.
The same report came before the fill wait of the first search and the wait
for the last data chip, and why the hand-off takes that copy was not traced.
The false hand-off after the reset that this seed once showed came with the
threshold for independent dwells (0x09B7), and the stale delay line was not
its cause (see the paragraph on the delay line below).

Before the fill wait of the first search, seed 17 set the
frame of burst 0 one symbol early. The unique word was found on hypothesis 13,
every data decision came one symbol before its data symbol ended on the air,
the report was scored as a chance match one symbol off, and the search handed
off on the rest of burst 0. The first search now starts later, and burst 0 is
received. The early frame was not traced and may come back with another draw.

``top_random_s17`` (SF 4,761 at -11.83 dB chip SNR, a one-symbol preamble,
pull-in of 16 dumps of 64 chips): both hand-offs come on the bursts, but
neither unique word is found, and a chance match of the 8-bit unique word
0xff is reported 73,034 samples off. The report's frequency word lies about
0.13 bins from the drawn carrier, about 0.6 cycle per symbol at this SF. The
interface specification gives FLL settings at SF 4,096 and above only for a
65,536-chip preamble. This was not traced further. After each burst the
channel alternates between ``TRACK`` and ``REACQ`` on noise until the burst
ends. That followed from the rules of the time: at the ``LOCK.THRESH`` of
0x0004 that the test wrote in the share format of the time, a finger on noise
passed some lock tests (see Random test), and REACQ returned to ``TRACK``
whenever a finger was locked. REACQ now returns to ``TRACK`` only when a
finger holds its path (channel control guide, Lock loss and reacquisition),
and this seed was not traced again.

``top_random_s14`` passes at the revision of the step search (symbol unit
guide, Fine timing). Whether that change or an earlier one made it pass was
not checked, and the paragraph below describes the failure as it was
traced.

``top_random_s14`` (SF 68, L = 3, a preamble of exactly the formula's
length): every burst is received with no bit error, but burst 1 lands a chip
off at Kρ 34.1, where the bound is 0 chips. This is the limit of the
boundary bank below SF 256 (see Time stamp and boundary).

The delay line of the acquisition engine's matched filter is the only state
that keeps its content over a reset. The frontend's root-raised-cosine line,
the AGC, the FFT pipeline and the peak list are reset, the first run after
reset loads its reference, and the first dwell of a run writes the
accumulator without reading it. The first search after reset or power-up used
to correlate up to 2M - 576 samples from before the reset, and in
``top_random_s17`` the strongest cells of the first round after power-up,
all in bin 0, reached 8.84 times the mean cell, against 5 to 8 times in the
rounds that followed. The engine now takes a command from idle only when its
first dwell will find 2M samples from after reset in the line (acquisition
engine guide, Runs and dwells). Without that wait ``acq_reset_m1024`` fails:
its first dwell reaches 1,470 samples back into the signal before the reset,
the strongest cell is 158 times the mean cell of the noise, and
``check_acq.py`` finds a dwell that needs samples from before the reset.
The wait does not remove the false hand-off after the reset of
``top_random_s17`` as it was traced on commit ``aaa9047``. There the reset
fell about 4,100 samples after the last chip of burst 0, so the line held
noise alone, and with the wait applied to that commit the search still
handed off on noise after the reset. That commit wrote the threshold for
independent dwells (0x09B7), which lets noise pass at 2.9 x
10\ :sup:`-5` per cell.

``top_preamble_256_rate1_offset`` (M = 128, N = 64, P = 31, one sample per
cycle, 40 dB chip SNR, carrier 5.3 bins from the search centre): finger 0
starts 60 or 61 samples after every deciding dwell, and the first FLL update
of each of the 8 hand-offs lies within 7/4096 turn of the channel's turn,
where the bias takes off 18 to 43 units. Bursts 3, 5 and 6 are handed off
from part-filled cells, with a peak energy of about 2,100 against about 3,400
for a whole cell, in bin 2 or 3, and end with frequency words 2.43 to 2.80
bins off the carrier, although every bit is right. ``ed88ce1``, run with the
same settings and without the hand-off check, hands off burst 1
from such a cell (2,654, bin 6) and ends it 0.82 bins off, so the growth rule
of the search lets part-filled cells through at this SNR and offset whatever
the hand-off time.

``top_preamble_256_offset`` runs the same at one sample every other cycle.
Every burst is received, but on hand-off 4, from a part-filled cell in bin 2,
the first FLL update lies 10/4096 turn from the channel's turn, over the
probe's limit of 8. Its raw angle lies 11 units above the turn where the bias
takes off 21, so that dump lagged by about half of what the bias rule gives.
The other first updates of the run lie within 3 units. The probe weights the
prompt points by the chip magnitudes and finds the two dumps 31.96 samples
apart, so neither a timing step nor an amplitude ramp explains the
difference, and its cause was not traced.

Three tests that pass on ``ed88ce1`` fail after the hand-off change, with
every burst received and no bit error. In ``top_erase_sf16_two_paths_low``
and ``top_stamp_sf16_two_paths_moved`` the unique-word alignment of burst 0
now comes out right on its own, so the boundary bank names no move and
``check_stamp_replay.py`` finds none to replay, where on ``ed88ce1`` the bank
moved the boundary by one chip. ``top_fade_flank_early_159`` erases 3 data
symbols after the 60 that the return allows. It was not traced.

``top_preamble_256`` (M = 128, N = 64, P = 31, 12 dB chip SNR) receives every
burst with its bits and stamp right. The first cell of each burst that the
flat rule passes holds 97 of its 128 chips. The growth rule of the search
refuses it and the first whole cell, which is still compared with a
part-filled one, so seven of the 8 bursts are handed off two rounds later
and one three rounds later (``+handoff_trace=1``), each from a whole cell,
and every word lies within 0.12 bin of the carrier. Before that rule both
neighbours of the part-filled cell lay within 7% of the peak, so the
three-point fraction followed small changes of the energies, and burst 5
ended 0.77 bins off.

The growth rule once refused peak 0 alone and let a weaker peak of the same
round pass. In random seeds 104, 135, 176 and 196 of ``make regress``
(windows that rule 19 widened to 2P or a few offsets more, chip SNR 5 to
13 dB) the strongest cell of a round grew, and a cell 1.5 or 2.5 chips from
it in the same bin, or a code sidelobe 11 chips away, passed T\ :sub:`1` below
1.5 times the round before. Detection chose that cell, finger 0 despread it
with the path 1.5 chips or more away, and the unique word was missed. In
seed 92 the cell that passed was the path 20.3 chips behind the main path,
and a chance match of the 3-symbol unique word one symbol early followed.
This was read with a scratch monitor of the detection verdicts and
``+handoff_trace=1``. Now no peak of a growing round passes, and the five
seeds pass. ``top_growth_sidelobes`` (P = 255, N = 512, 8 dB) missed 3 of its
8 bursts this way before the change.

``top_random_s171`` (L = 8, N = 1,048, -200 ppm) missed bursts 1 and 2. The
first candidate of burst 1 (28,318 at level 1) held about 30,000 through
level 5 and fell to 8,136 at level 7 and 10,435 at level 8 (K = 2), when the
chip-rate offset had moved the path 0.84 and 1.05 chips from its cell. The
random test leaves ``SLIP`` at 0, and a verify level measures the offsets of
the round that found the candidate (Code-rate slip in the acquisition engine
guide). The tree started again and handed burst 1 off in its unique word, and
the unique-word timeout held the channel through burst 2. The random test's
Pd now moves the cell of each verify level by the drift since level 1, from
the worst timing of a quarter chip, so the seed is allowed its misses. Other
long trees at a high chip-rate offset gain allowance too. Seed 14 (L = 3,
N = 1,024, 200 ppm, 0.51 chip at level 3) now allows 3 missed bursts where
it allowed none.

Seed 124 of ``make regress`` (P = 11, N = 256) has R\ :sub:`s` of 17.4 to
19.1 from ``acq_self_noise.py`` against T\ :sub:`1` = 23.03, as seeds 55 and
141, and is listed in ``dv/known_failing.list``.

The level test compares a peak with T\ :sub:`l` times the mean cell of the
window, and that mean contains the burst itself: every copy of the path when
the code period is shorter than N/2 chips, the code's periodic sidelobes,
the other paths, and a main lobe of 16/S bins. At a high chip SNR the ratio
of the peak to the mean then no longer grows with the SNR (Search threshold
and the burst's own energy, in the interface specification).
``dv/model/acq_self_noise.py`` computes it without noise on the peak. It
gives 11 to 19 for seeds 55, 124 and 141 of ``make regress`` (stored codes
of period 10 to 15 at N = 256), below the T\ :sub:`1` of 23.0 that the random
test draws. The engine's results, read by a monitor in a scratch build, put
the best peak at 19.5 to 23.0 times the mean in the filled rounds of seed 124,
and at 16.8 to 18.4 in the verify captures of seed 141. Seed 55 was not read
from the RTL. No legal window would meet the rule for these codes, because
the script gives 11.7, 13.0 and 17.5 for seeds 55, 141 and 124 at N = 64,
the smallest ``ACQ.WINDOW``.

``top_random_s325`` (DBPSK SF 11,932, a stored code of period 18, M = 128,
N = 88, three paths) has a preamble above the formula but breaks the same
rule. ``acq_self_noise.py`` gives 10.9 to 14.2 over the four sample phases
against the T\ :sub:`1` of 16.45 that the test draws, and 11.4 to 16.0 at
N = 40, the smallest window that rule 19 allows for this period. In a scratch
build the strongest cell of the rounds on the burst read 11.3 to 23.5 times
the mean, so level 1 passed 33 times, and the best candidate of 32 level-2
runs read 14.9 to 23.0 against T\ :sub:`2` = 23.03. The 33rd candidate was
handed off, and finger 0 started 292 chips before the unique word, inside the
last preamble symbol. The first word symbol then has no reference on finger 0
(Preamble length in the interface specification), and the 2-symbol word 0x3
matched by chance on its second symbol and data symbol 0, one symbol late.
The test scores the burst of a chance match as missed, and the seed is listed
in ``dv/known_failing.list``.

``top_random_s88`` (Gold code of period 31, M = 128, N = 64, two paths) was
traced with the draws that the random test made before it derived the FLL
pull-in. Its 759-chip preamble then gave 16.5 to 21 from
``acq_self_noise.py`` and 15.9 to 21.1 times the mean in the 15 rounds read
by the monitor, so burst 2 was handed off in its unique word. With the
derived pull-in the same seed draws a 3,031-chip preamble, the dwell that
hands off burst 2 ends about 840 chips into it, and the test passes. The
limit is unchanged, but no seed test now stands for it.

``top_random_s144`` (SF 1,968, triggered search) once drew a preamble of 657
lead chips and one whole symbol. The hand-off came 433 chips after the only
whole preamble symbol began, so no hypothesis had the reference for the first
unique-word symbol and the word could not match. The formula now has the
2 SF - 1 term for it (Preamble length in the interface specification). With
the pull-in derived after the draw the seed draws 13,121 chips and passes.

The report of a burst can come before the last sample of its last data
symbol, although its stamp is right. The channel is then back in ``SEARCH``
while the symbol is still on the air, and the search hands off on its rest.
Such a hand-off ends in a unique-word miss or in a chance match of a short
unique word, often after the burst, and the report that follows matches no
transmitted burst. In ``top_random_s64`` (SF 21,513, one data symbol) the
channel enters ``SEARCH`` at sample 176,228, 13,942 samples before the end of
the symbol, and hands off at 179,340. In ``top_random_s61`` (SF 65,536) it
enters ``SEARCH`` 1,412 samples before the end, and the dwells of M + N/2
chips that follow still hold the end of the burst. In ``top_random_s63`` the
hand-off on the rest of burst 0 runs into the 47-symbol unique-word timeout,
and burst 1 passes unseen. All three were traced with ``+trace=1``. In the
regression of commit ``f68d32e`` 13 more seeds show a hand-off inside or just
after the last data symbol of the burst before it (see the table above).
Seeds 77, 173 and 191 of them were traced as well, and in each the channel
enters ``SEARCH`` 1,420 to 4,791 samples before the end of the symbol.

``top_random_s23`` (SF 3,830, a 2-bit unique word with no error allowed,
-9.32 dB chip SNR) loses lock on every finger in the preamble of burst 0
(``REACQ`` from sample 18,967). Finger 1 finds the path again at sample
35,143, but the main finger stays finger 0, which is unlocked. The unique
word is then matched 1.14 symbols early, and the report completes at sample
47,120, before data symbol 0 arrives (47,549). Its stamp and code phase name
chips 8 chips apart modulo the code period of 31, because finger 0 no longer
follows the path. Burst 1 goes through ``REACQ`` as well. Why every finger
unlocks was not traced, because ``+trace=3`` draws other noise.

In ``top_random_s173`` (SF 4,335, a 1-symbol unique word) the stamp of
burst 0 lies exactly one symbol before data symbol 0, but the report
completes 0.44 symbol into the true data symbol 0. A unique word matched a
symbol early would have ended the burst about 0.44 symbol sooner, so the
stamp and the end of the burst do not describe the same frame. The burst's
only data symbol has both soft values 0, which Output stream in the interface
specification reserves for erasures in a reacquisition gap, yet the report
counts no erasure and the channel never left ``TRACK`` in that burst. That
symbol came from the product buffer on a winner 2,085 chips before the
boundary, and it is decided right since the buffer is read on the hypothesis
of the step search (see Carrier below).
``top_random_s17`` shows the same one-symbol offset in its first burst. Its
five soft values give bits 1, 1 and 1 in places 0, 1 and 3 and are 0 in
places 2 and 4, where a frame one symbol early expects 0 bits, again with no
``REACQ``. Neither was traced further.

A data symbol could leave with soft values of 0 outside any reacquisition
gap, which the report did not count as erasures. The clamp of the symbol unit
guide (Decisions) shifts the product right arithmetically, which takes a small
positive value to 0 and a small negative one to -1, while Output stream in the
interface specification keeps the value 0 for erasures. On the RTL before the
change, 10 of the 32 random seeds of ``make test`` (``top_random_s5``,
``s11``, ``s14``, ``s16``, ``s18``, ``s21``, ``s53``, ``s65``, ``s125`` and
``s163``) and the directed tests ``top_path_sf1000_d17``, ``top_sf65536`` and
``top_sf65536_pullin_uw`` delivered such zeros and passed, because the
scoreboard skipped a zero value and checked only that the erasures counted
were at most the all-zero symbols (``top_random_s11`` had 61 all-zero symbols
of 387). A product that floors to 0 now gives +1, and the scoreboard checks
that the all-zero symbols equal the erasures counted and that no other value
is 0. With the bench's own decision rule changed the same way, the unit tests
``symbol_fine_half_early``, ``symbol_fine_half_late``,
``symbol_weight_sf4_noisy_finger`` and ``symbol_sf16_noisy_steady`` fail on
the RTL before the change and pass on it, and ``top_random_s11`` now reports
no all-zero symbol.

Seed 124 (SF 4, abort and stall in burst 0): after ``CTRL.ENABLE`` is set
again at sample 6,572 the channel stays in ``SEARCH`` through the whole of
burst 1 (about samples 19,800 to 24,500 by the burst plan), which starts later
than the cost of cutting a burst, and verifies first on burst 2 at sample
25,597 (``+trace=1``). Burst 1 is missed where the Pd allows none.

Next to a strong main path the mean cell of a path run is biased, because
half-chip cells hold less of the main path than whole-chip cells (1.07 to
1.22 times the mean with the raised-cosine pulse). The threshold takes 9/8 for
it, so at 20 dB chip SNR a stray finger is still possible at SF 4.

Channel control takes the symbol phase command pulse, so a command given in
the cycle before it presents a path run no longer starts the run off the
symbol boundary (``dwell_paths_sf16_sym_late``, ``dwell_paths_sf17_sym_late``,
``top_path_rake_s216``). A command in the cycle before a code jump is loaded
is left to the watch of the main finger's chips, and no test gives one in that
cycle.

``top_erase_sf4_lock8_two_paths_3024`` (DQPSK, SF 4, ``LOCK_MAX`` 8, a second
path 5.7 chips behind at 0.98 amplitude, 9.36 dB chip SNR) was traced with
``+trace=3`` and ``+trace=5``. Both fingers stay on their paths in both
bursts, at the same code phases against the channel. The bursts differ in the
AGC gain held at the hand-off, 1.284 in burst 0 and 1.185 in burst 1, which
puts the data at 1.14 and 0.95 of the target power (the power of the written
channel samples times the square of the gain). The power estimate stood at
1.06 and 1.29 of the target at the two hand-offs, inside the 3 dB band, so
the gain was held as the frontend unit guide (Freezing) specifies. Over 256
samples the power of these channel samples varies with a standard deviation
of about 6 % of its mean. The main finger's lock statistic averages 2.49 in
burst 0, where 14 % of its tests miss the reset threshold of 1.945, and 2.06
in burst 1, where 43 % miss. In burst 1 the second finger averages 1.92 and
misses 55 %, so both counters run down, and the channel enters ``REACQ`` three
times. ``lock_stats.py --paths`` gives the model's margin (finger unit guide,
Lock detector). A scratch monitor of every lock test (not in the bench) put
the statistic over the held level at 2.17 and 2.06 on average for the fingers
on the first and second path in seeds 1 to 20, 6 % and 9 % below that model.
A floating-point calculation of the chip chain accounts for most of the gap.
The other path, 0.3 chip off the chip grid, adds 0.88 of its power rather
than all of it (means 2.26 and 2.21), the cubic interpolator loses about 5 %
of the second path, which lies 0.4 sample off the sample grid, and a DLL
jitter of 0.085 chip rms costs about 3 % of the own path's part. About 2 %
remains on the first path, as on one burst of a single path at this SNR, and
was not traced. With ``+lock_thresh=1b4`` (1.703), 12 % below the reset
threshold and less than the ratio of the two held levels, the seed passes. The failure is thus the
margin of the specified lock test with an equal second path at SF 4, and the
RTL was not changed. Neither the AGC nor the lock pipeline was replayed bit for
bit on this run.

The same line was run on commit ``ed88ce1`` with seeds 1 to 60. In seeds 1
to 20, traced with the monitor, the held level in the data lay between 1.05
and 1.14 of the target in burst 0 and between 0.97 and 1.03 in burst 1.
``check_fine.py`` on ``+fine_dump=1 +fine_burst=2`` runs of seeds 11 and 19
agrees with every measurement, estimate and command of the alignment, so a
chip-off alignment comes from the specified step search.

The line was run again with seeds 1 to 60 and ``+trace=3``, on commit
``406672d`` and on the RTL with the boundary bank's early point. Seeds 7, 29 and 54
miss the unique word of burst 1 on both, which was not traced. Of the other
117 bursts, the alignment at the unique word ends a chip off in 12, 2 of 60
in burst 0 and 10 of 57 in burst 1. With the other path counted as noise the
chip SINR of each finger is -0.3 dB, and the model of the step search puts
6.2 % of bursts a chip off at -0.5 dB and 4.5 % at 0 dB, and none at 9.36 dB
with one path (``python3 dv/model/fine_stats.py --search --sf 4 --snr 9.36 0
-0.5``, 2,000 bursts a point). The design's rate is about twice that, and
most of it falls in burst 1, which the AGC holds at the lower level.
With the same seeds 1 to 30 on commit ``406672d`` and the second path moved
(``+delay1=3.3`` and ``+delay1=8.5``) the alignment ends off in 3 of 60 and
1 of 55 bursts, one of the three 2 chips off, and with one path
(``+paths=1``) in none of 60, so the chip-off alignments come with the second
path and depend on its delay. What sets burst 1 apart at 5.7 chips was not
traced. Both bursts carry the same code phase and unique word
(``code_start`` 0), and they differ in the held level and the carrier. At 3.3
and 8.5 chips most draws also lose lock on the true frame, and 3 and 4 bursts
are truncated with the frame on the true chip, which was not traced either.

Before the early point, 45 of the 60 draws pass. In seed 57 (burst 0) and
seed 3 (burst 1) the timing loop steps the frame back onto the boundary. In
the other ten chip-off bursts (seeds 11, 19, 30, 34, 41, 44, 48, 49 and 60 in
burst 1, seed 27 in burst 0) the channel enters ``REACQ`` 74 to 154
symbols after the alignment and the ``REACQ`` timeout truncates the burst.
On a frame a chip off every symbol dump of a finger holds a chip of the next
symbol, and ``lock_stats.py --paths 4 9.36 0.98 231 --lock-max 8 --slip 1``
gives the fingers on the two paths a mean of 1.63 and 1.60 of the AGC target
power against the threshold of 1.945, so they miss 0.77 and 0.78 of their
tests at the target (finger unit guide, Lock detector). In seed 11 both
fingers stay on their paths through ``REACQ``, 5 chips apart, and lock and
unlock several times without reaching ``LOCK_MAX``. A REACQ run finds no path
that is not already held, every symbol decided in ``REACQ`` is erased and
gives the timing loop no update, and the bank's frame point (data symbol
1,786) lies far past the timeout, so the frame stays a chip off until the
burst is cut. Seeds 35 and 42 lose lock on the true frame in burst 1 and
erase 260 and 331 symbols, as seed 3024 does.

With the early point (symbol unit guide, Boundary bank) 53 of the 60 draws
pass, and no burst is truncated. The bank moves the frame of every one of the
12 chip-off alignments by a chip at the early point, and the frame point then
finds nothing left to move. Seeds 41 and 60 lose lock on the true frame later
in burst 1, 646 and 172 symbols after the early move, and erase 140 and 565
symbols, as seeds 35 and 42 do. ``top_erase_sf4_lock8_two_paths_align_11``
(seed 11) fails on the RTL before the change, with burst 1 truncated and its
code phase a chip early, and passes on it. Its bank replay checks the early
move against the model. At 3.3 and 8.5 chips (seeds 1 to 30) the early point
keeps the three bursts whose alignment is a chip off, and the truncated bursts
fall from 6 and 5 to 4 and 4. The burst 2 chips off at 3.3 chips (seed 20,
burst 1) is still truncated, because the early move went one chip later rather
than back, which was not traced. The scoreboard's K still counts the few
boundaries decided while the bank waits at its early point, out of at least
30, so its bound can be slightly tighter than the rule of the interface
specification.

``top_fade_sweep_lock_4243`` (DBPSK, SF 16, ``LOCK_MAX`` 4, path back 1.51
chips earlier) decided one data symbol wrong 12 symbols after the return
before the hand-off and bank changes of this release were merged, and passes
with them, because the noise on the path's chips falls differently. The
first REACQ run starts 683 samples after the fade check opened, less than
2M - N/2, and its own cell passes, so the check closes when the main finger
reaches ``LOCK_MAX`` on the side lobe of the moved path. The finger then
misses two tests faintly while its DLL pulls it towards the path, and the
symbol decided before the erasure starts again was wrong. This is the close
after a stale run in the channel control guide (Limitations), which the test
keeps in the suite.

Carrier
~~~~~~~

The random test now replaces a drawn pull-in that breaks the rule of the
interface specification (FLL pull-in). In ``top_random_s107`` (DQPSK, SF
7,218, carrier on a bin edge, one data symbol a burst) the four bursts then
ended within 0.0003 bin of the carrier and were received, but a fifth report
followed. A monitor in a scratch build showed the cause. The unique-word
correlations of hypotheses 13, 14, 15 and 0 were equal (8), so the rule took
hypothesis 13, about 1,680 chips before the boundary in burst 0. The
only data symbol then came from the symbol unit's product buffer on that
hypothesis, so its decision, and with it the end of the burst, came up to
7,100 samples before the symbol ended on the air. The search that followed
handed off on the rest of the symbol, and the 2-symbol unique word was
matched by chance in the noise. A complete burst now ends only once every
finger has passed the last chip of its last data symbol in the aligned frame
(burst unit guide, Data), and the test passes with four reports. The stamps
of bursts 1 to 3 also moved to within 2 samples, against 6 to 61 samples with
the early end. The stamp of burst 0 stays 782 samples off, with the code
phase naming the same chip, as before the change. A monitor in a scratch build
of the changed RTL shows bursts 1 and 3 ending 12 samples after the main
finger's last data chip, as the burst unit guide gives. In bursts 0 and 2 the
last data decision itself comes about 190 and 250 samples (DUT index) after
the last data sample on the air, so the search restarts later than the
128 cycles of the guard time in the interface specification. Where that
decision comes from was not traced.
The data symbols that come from the buffer were then still integrated on
the winning hypothesis. The fine dump (``+fine_dump=1``) of three more seeds
with bursts of one data symbol shows how far that can be. In
``top_random_s173`` (SF 4,335) the winner, hypothesis 1, lay 2,085 chips
(0.48 symbol) before the aligned boundary, and in ``top_random_s65`` (SF
9,904, burst 1) hypothesis 13 lay 3,033 chips before it. Both decided their
only data symbol with one bit wrong. The symbol unit now reads the buffer on
the hypothesis that the step search takes (symbol unit guide, Unique word and
handover), and both symbols are right. ``symbol_buffer_half_early`` and
``symbol_buffer_half_late`` name a winner 7 hypotheses from the boundary at
SF 4,096, and on the RTL before the change each decides a buffer symbol
wrong. In ``top_random_s86`` (SF 22,022, period 31) the winner lay 86 chips from the
boundary and the only data symbol was still decided 10 where 11 was sent.
Since the growth rule of the search hands that burst off from a whole cell
the symbol is right. What turned its phase before was not traced.

The guard-time check of the testbench fails ``top_sf65536``,
``top_sf65536_pullin_uw`` and the random seeds 73, 84, 132, 146 and 184
(``dv/known_failing.list`` gives each figure). With ``+burst_trace=1`` the burst unit takes 10 cycles
from the last data decision to ``SEARCH``. In bursts of one or two data
symbols, and at SF 65,536, the last data symbol comes from the symbol unit's
product buffer, because no finger gives a product of that symbol on the new
frame. The buffer now ends its symbols on the aligned frame instead of on the
step search's hypothesis, which can lie up to SF/16 chips after the aligned
boundary, so the decision comes 30 and 32 cycles after the main finger enters
the next symbol in the two SF 65,536 tests. Their frame is 45 and 46 chips
late, because the alignment puts the boundary there, and the end follows the
main finger to the last data chip of that frame. Both tests use seed 18 and
the same burst timing, so their chips carry the same noise, and on the two
unique-word changes that the fine timing measures this noise puts both
measurements of the hypothesis that the step search takes 43 to 48 chips
late. The same runs at +10 dB chip
SNR align on the true chip, and seeds 1 to 12 of ``top_sf65536`` end -31 to
+7 chips off (symbol unit guide, Limitations, and ``dv/known_failing.list``).
With F = 1 the bank sums no change, and the interface specification gives no
bound on such a frame, while its guard time counts from the true last
sample. In ``top_random_s6`` (SF 16)
the unique word is found after the only data symbol, and the end waited 21
cycles for the time stamp until the end event stopped waiting for it. The four ``top_guard`` tests with one or two data
symbols at SF 4,096 and 1,000 restart the search 93 to 103 cycles after the
last sample. Before the buffer followed the aligned frame, 10 of their 20
bursts took 131 to 336 cycles against guards of 128 to 138. The lagging
second finger of ``top_dbpsk_short_code`` was out of lock, and the
combiner and the end of a burst no longer wait for a finger out of lock. A product of the main finger now also hands the symbol
that the buffer has not given yet to the combiner, which ends the SF 2,047
bursts of ``top_guard_sf2047`` in time. With these changes and the guard in
samples and cycles, 13 of the 21 tests that failed the check pass it
(``top_dbpsk_short_code``, ``top_dqpsk_short_code``, ``top_trig_short_burst``,
``top_round_short_first``, ``top_round_short_last``, ``top_verify_stream``,
``top_stamp_one_symbol`` and the random seeds 4, 7, 13, 15, 81 and 125). The
plant's scoreboard self-test has no DUT, so it runs no guard check.

Random seed 383 (``top_random_s383``, DQPSK SF 128, -6.53 dB chip SNR) fails
the guard in the same way from the boundary bank. Burst 1 has 6 data
symbols, so the bank sums boundaries 1 and 2, and only boundary 1 carries a
change, a quarter turn (K = 0.5, Kρ = 0.11, no bound). With ``+trace=1
+fine_dump=1 +fine_burst=2`` the step search puts the boundary on the true
chip as ``dv/model/check_fine.py`` computes it, and the bank then moves the
frame 24 chips late, to the edge of its range, as its model replay in
``dv/model/check_stamp_replay.py`` also gives. The stamp is 48.29 samples
off, the end follows the frame, and the search restarts 205 cycles after the
last sample against a guard of 152. The ideal estimator puts 0.23% of bursts
on the edge of a 24-chip range at that Kρ, and ``+noise_seed=2`` ends the
same burst 15 chips late.

Eight seeds of a later ``make regress`` missed the guard time. In seeds 46,
136, 189 and 191 (Gold periods 31, 62 and 127, a stored code of period 60,
one path) the path search had given fingers where no path lies, and the
latest of them in lock trailed the main finger by 16, 26, 21 and 26 chips.
With ``+burst_trace=1`` the last data decision of seeds 46, 136 and 189 came
31 cycles after that finger's start chip, as the symbol unit guide gives,
and the end event 6 cycles after the decision. In seed 191 the decision came
in time, and the end event waited 68 cycles more for that finger to pass the
last data chip, as the burst unit guide gives. The specification extends the
guard by the delay that a finger in lock tracks, so the testbench now takes
that delay from the fingers (see Top-level testbench), and the four seeds
pass.

In seeds 73, 132, 146 and 184 (SF 4 and 16, one data symbol) and in burst 0
of seed 84 the unique word is found after the data symbol has ended, and the
symbol comes from the product buffer. The step search, the alignment command
and the buffer read now follow ``uw_found`` by the latencies of the symbol
unit guide, and the seeds restart the search within the guard time. The
``top_guard_buffer`` tests repeat the case at SF 4, 8 and 16 with one sample
per cycle.

Random seed 70 (DQPSK SF 16, Gold period 98, a unique word of 25 symbols with
1 error allowed, one data symbol) still restarted the search 132 cycles after
the last sample, 4 cycles past the guard of 128. The scratch monitor of the
symbol unit's ports showed ``uw_found`` 78 cycles after the last sample, the
command and the first read symbol 26 cycles later, the decision 18 cycles
after that, the end event 6 cycles after the decision and ``SEARCH`` 4 cycles
after the end event. The unique-word correlator now adds two levels of its
tree in each stage (verdicts 6 cycles after the decision), the end event waits
only for the output unit to count the last symbol (3 cycles after the
decision), and channel control enters ``SEARCH`` with the first finger
release (1 cycle after the end event). Seed 70 (``top_random_s70``) then
restarts 122 cycles after the last sample, and the ``top_guard_buffer`` tests
restart 115 to 118 cycles after it. Where seed 70 loses the 4 to 7 cycles of
margin that those tests keep was not traced, and no shorter step search or
buffer read was built. With the earlier end event the clear can
drop the boundary bank's direction of a window after the last data symbol
while it is in the bank's 3-cycle pipeline (burst 1 of
``top_paths_sf8_vanish_dqpsk``), so the bank replay of
``dv/model/check_fine.py`` no longer expects a direction whose chip came less
than 3 cycles before the clear.

Note that ``+trace=3`` changes the random run. With it seed 191 restarts the
search 114 cycles after its last sample instead of 178, and burst 3 of seed
46 after 172 cycles instead of 219, while ``+burst_trace=1`` alone leaves
seed 191 at 178. The figures here come from runs without ``+trace``. From
``+trace=2`` on, the polling loop also reads ``FREQ`` over APB, which is the
likely cause, but this was not traced.

In ``make target-long-sf`` on commit ``92c5e7f``, at SF 65,536 and -15 dB
chip SNR, the FLL leaves 4 of 5 bursts more than 1/8 cycle per symbol off,
while at -13 dB all 5 are within 0.1 cycle. The loop of the carrier unit
guide explains part of this. With the target's K2 = 6 the rate rings, and from
a hand-off half a bin off the 205 dumps end with a mean error of 0.059 cycle
per symbol and a standard deviation of 0.081 cycle at -15 dB (0.065 at
-13 dB), so about one burst in five lies beyond 1/8 cycle at -15 dB. With
K2 = 0 the same pull-in leaves a mean of 0.005 and a standard deviation of
0.045 (``dv/model/fll_pullin.py``). A dump that holds a data transition no
longer steps a settled loop (carrier unit guide, FLL), but each change of main
finger still drops the FLL's coherent sum and its reference. The target has
not been run again.

``top_random_s13`` with another noise draw reports a frequency word 0.73
bins off in one burst, with no bit errors.

With two paths at M = 128 (two segments) and a code of period 127, one cell
gives too noisy an estimate of the carrier, so the carrier check averages the
hand-off's estimate with those of the preamble run's centre cell and of its
strongest cell, which lies on the stronger path after a hand-off on the
weaker one. ``top_paths_freq_word_m128_fll_dqpsk`` (FLL on, 8 dB, preamble at
the bound), ``top_paths_freq_word_m128_fll_off_dqpsk`` (FLL off, 10 dB,
preamble at the bound) and the four lines
``top_paths_freq_word_m128_fll_off_dqpsk_s102`` and ``_s104`` and
``top_paths_freq_word_m128_fll_dqpsk_s103`` and ``_s105`` (10 dB, preambles
1.2 times the bound plus 200 chips) report every frequency word within half a
bin, and the first two have no bit error. So do
``top_paths_freq_word_m128_fll_dqpsk_s706`` (8 dB) and
``top_paths_freq_word_m128_fll_off_dqpsk_s180`` (10 dB). With the preamble
run two bits coarser than the search instead of three, these two report
words 0.63 and 0.57 bin off, because the clamp shrinks the run cells' estimates toward the
word in use (Path mode in the acquisition engine guide).
``top_paths_freq_word_m128_fll_dqpsk_shift6_s141`` and
``top_paths_freq_word_m128_fll_off_dqpsk_shift6_s152`` run the 10 dB cases
at ``IN_SHIFT`` 6. Every word of both lies within half a bin.

Configuration
~~~~~~~~~~~~~

The reset ``LOCK.THRESH`` of 0x01F2 keeps a single path locked down to about
-13 dB chip SNR with 64-chip dumps, and lower once the dumps follow longer
symbols. Below that the random test writes half the main path's lock
statistic instead (see Random test). Shorter symbol dumps need more. At SF 16
a single path at -5.9 dB chip SNR misses about a third of its tests on the
true frame and about half with the frame a chip off. At SF 4 a second path at
a quarter of the main path's power loses lock once the dumps follow the
symbols, because a 4-chip dump leaves it close to the floor (finger unit
guide, Lock detector).

Random seeds
~~~~~~~~~~~~

``make regress`` on ``b0cbc36``, the release before the Gold-period fix of the
random draw, passed 149 of 200 seeds in 28.7 minutes with three jobs, and 13
more failed as known. Of the 38 other failures, 27 miss the guard time, nearly
all in bursts of one or two data symbols at an SF of several thousand, whose
last data symbol the symbol unit takes from its product buffer on the step
search's hypothesis, up to SF/32 chips after the aligned boundary. Nine seeds
(92, 104, 124, 135, 160, 170, 171, 176 and 196) miss more bursts than the
model's detection probability allows, several of them with windows that
legality rule 19 widened to twice a short period, and were not traced. Seeds
136 and 187 report a stamp and a code phase that name different chips; both
drew a Gold period above 2\ :sup:`d` - 1, which the draw no longer makes, and
were not run again. Seed 7 drew such a period too. Its code repeats its chips
31 chips after the path, the path search gave a second finger to that copy,
and the burst end waited for it. With the draw fixed it passes.

Sign-off
~~~~~~~~

The rake target's one-finger runs set the path threshold to 0xFFFF up to
``d13341f``, but the preamble run's cells pass even that threshold, so 13 of
the 16 bursts at 8.5 dB per path in ``dv/top/target_rake.py --runs 4`` were
reported with two fingers. They now write ``PATH.WINDOW`` and
``REACQ_WINDOW`` to 1 (interface specification, Path search). The same run
stopped at 7.0 dB with the rake on seed 216, where ``a_path_boundary`` in
``snf_acq_seq`` fired because a symbol phase command came in the cycle before
the path run was presented. Channel control now takes the command pulse, and
``top_path_rake_s216`` runs that seed.

The line and branch figures come from the unit benches only, and the AGC's
cover property ``c_gain_min`` is never hit (see Coverage). The proofs of
``snf_out`` and ``snf_out_data`` are bounded and that of ``snf_regs`` is
k-induction (see Formal proofs). The whole-top synthesis misses timing, most
units are not laid out, and the top tests have not run on the netlist of the
latest synthesis. The implementation guide gives these figures (Whole top,
Layout and Testing the netlist).

Mutation testing
----------------

A mutant is a deliberate one-line fault in the RTL, planted to check that the
unit tests notice it. The faults are listed in ``dv/mutants/table.tsv`` and are
applied only to copies of ``rtl/`` and ``dv/`` under ``build/mutants/``, never
to the RTL itself. Every unit has drawn its share of the 30 rows, 15 of them in
control logic. M33 replaces the row of M18, whose line is gone (see Results).

Running the mutants
~~~~~~~~~~~~~~~~~~~

Run every row with ``make mutants``. ``ID`` and ``UNIT`` select rows and ``J``
sets the number of rows run at once, by default one per core (for example
``make mutants UNIT=snf_code J=2``). ``python3 dv/mutants/run.py --list``
shows the rows.

For each row, ``run.py`` copies ``rtl/`` and ``dv/`` into
``build/mutants/<id>/``, puts the new text on the row's line, builds the bench
with the Verilator flags of ``dv/run_tests.py`` and ``--output-split 500``, and
runs the row's tests one at a time. It stops at the first test that kills
the mutant. The test that killed the row last time runs first, and the others
follow shortest first.
``dv/mutants/killers.tsv`` holds these tests. It is written by
``python3 dv/mutants/run.py --record-killers`` and only sets the order, so a
mutant that another test kills is still killed. The run then prints a note to
record the killers again. A row that survives has run every one of its tests.

Each test is also run once, on first use, on an unchanged copy in
``build/mutants/base/``. A test that fails there judges no mutant, and its time
there sets the mutant's time limit. The clean bench is built before the
mutant's, so the C++ files that the fault leaves unchanged come from the
compiler cache. The small split keeps the testbench's initial process, which
Verilator cannot split and which is the largest file of ``tb_acq``,
``tb_burst`` and ``tb_dwell``, in a file that a fault in the RTL does not
change. Rows are started one bench at a time, the largest bench first, so the
clean builds of all benches start early. The rows in
``dv/mutants/waivers.tsv`` go first, because a survivor runs every one of its
tests, and their eqy proofs start at once, next to the tests. A proof counts
only for a row that survives.

``run.py`` prints one line per row and a summary, writes
``build/mutants/results.tsv`` with the outcome of every test that ran and
fails unless every row is killed, proved equivalent or waived.

``make mutants J=4`` on 8 cores shared with other runs, starting from an empty
compiler cache, took 1,142 seconds (3,170 CPU seconds). Every killed row was
killed by the first test it ran.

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
   * - equivalent
     - Survived, is listed in ``dv/mutants/waivers.tsv`` with proof ``eqy``,
       and eqy proves the unit unchanged
   * - waived
     - Survived and is listed in ``dv/mutants/waivers.tsv`` with proof
       ``none`` and a reason
   * - no build
     - Verilator cannot build the mutant
   * - line gone
     - The line no longer reads as the row's old text, so no fault is applied.
       When an edit above a drawn line only moves it, the row's line number
       is changed to follow the same text (M05 moved from line 160 to 175 of
       ``snf_frontend.sv`` and M17 from line 332 to 334 of
       ``snf_interp.sv``), and the row stays.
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
  proves it equivalent. At most two rows are waived on a reason alone. A row
  proved equivalent by eqy is not counted as a waiver.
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
     - M15 to M18, seed 2 (M18 since removed)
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

The row of M18 (an exponent constant at ``snf_finger_lock.sv:133``) was
removed from the table when the lock statistic changed from
\|P\|\ :sup:`2`/n\ :sup:`2` to \|P\|\ :sup:`2`/n, because its line is gone.
Its result below is from the run before that.

These results come from one run of ``make mutants J=2`` on all 30 rows, which
took 37 minutes (2,210 s) on a busy shared machine, about 6 minutes of it in
the eqy proof of M02. Two jobs are what a CI machine with two cores can run.
All 139 tests that the rows name passed on the clean copy. The Line column
gives each row's line as it stands in the table now. Each row of the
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
     - ``snf_code_jump.sv:204``
     - control
     - ``eq_ne``
     - killed
     - 18 of 19 tests
   * - M02
     - ``snf_code``
     - ``snf_code.sv:71``
     - control
     - ``and_or``
     - equivalent
     - none, proved equivalent
   * - M03
     - ``snf_code``
     - ``snf_code.sv:65``
     - datapath
     - ``drop_term``
     - killed
     - ``code_gold_upper_bits``
   * - M04
     - ``snf_code``
     - ``snf_code_gen.sv:132``
     - datapath
     - ``constant``
     - killed
     - 19 of 19 tests
   * - M05
     - ``snf_frontend``
     - ``snf_frontend.sv:182``
     - control
     - ``invert``
     - killed
     - 10 of 10 tests
   * - M06
     - ``snf_frontend``
     - ``snf_frontend_agc.sv:253``
     - control
     - ``lt_le``
     - killed
     - ``fe_reset``
   * - M07
     - ``snf_frontend``
     - ``snf_frontend_rrc.sv:168``
     - datapath
     - ``index``
     - killed
     - 10 of 10 tests
   * - M08
     - ``snf_carrier``
     - ``snf_carrier_fll.sv:168``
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
     - ``snf_acq_ref.sv:195``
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
     - left the table
     - its line is gone
   * - M14
     - ``snf_acq``
     - ``snf_acq_accum.sv:60``
     - datapath
     - ``index``
     - killed
     - 11 of 11 tests
   * - M15
     - ``snf_interp_finger``
     - ``snf_finger.sv:262``
     - control
     - ``invert``
     - killed
     - 14 of 16 tests
   * - M16
     - ``snf_interp_finger``
     - ``snf_finger_power.sv:88``
     - control
     - ``constant``
     - killed
     - ``finger_lock_power``, ``finger_lock_power_random``
   * - M17
     - ``snf_interp_finger``
     - ``snf_interp.sv:403``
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
     - ``snf_regs.sv:86``
     - control
     - ``lt_le``
     - killed (line gone in the run above, before the row followed its line)
     - none
   * - M22
     - ``snf_regs``
     - ``snf_regs.sv:83``
     - datapath
     - ``constant``
     - killed (line gone in the run above, before the row followed its line)
     - none
   * - M23
     - ``snf_symbol``
     - ``snf_symbol_finger.sv:202``
     - control
     - ``invert``
     - killed
     - ``symbol_sf4_join_at_step``
   * - M24
     - ``snf_symbol``
     - ``snf_symbol_finger.sv:85``
     - control
     - ``invert``
     - left the table
     - its line is gone
   * - M25
     - ``snf_symbol``
     - ``snf_symbol_decide.sv:236``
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
     - ``snf_burst.sv:552``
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
     - ``snf_dwell_path.sv:1053``
     - datapath
     - ``reset_value``
     - waived
     - none, waived by reason
   * - M30
     - ``snf_dwell``
     - ``snf_dwell_runs.sv:50``
     - datapath
     - ``reset_value``
     - killed
     - 16 of 16 tests
   * - M31
     - ``snf_acq``
     - ``snf_acq_seq.sv:207``
     - control
     - ``eq_ne``
     - killed
     - ``acq_n64_full_rate``
   * - M32
     - ``snf_symbol``
     - ``snf_symbol_finger.sv:265``
     - datapath
     - ``add_sub``
     - killed
     - ``symbol_sf1000_pull_in``
   * - M33
     - ``snf_interp_finger``
     - ``snf_interp.sv:189``
     - datapath
     - ``index``
     - killed
     - ``finger_sf4_step_on_start``

In that run 25 rows were killed, M29 survived, M02 was proved equivalent, M20
was waived, and M21 and M22 were line gone, because their lines had moved down
by one in a change of ``snf_regs.sv``. Their rows now follow their lines (86
and 83), and M29's row follows its line to 365 after a change above it. M29
is waived on its reason below. In the run of ``.ci/run`` on this revision 27 rows were killed, M02 was proved equivalent and M20 and M29 were waived, so ``make mutants`` passed in 1,266 seconds on 8 cores. The table holds 15 control and
15 datapath rows. M15's row now follows its line to 215, below the finger's
start flag, and has not been run again since that change.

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
  the first mismatches they printed were 1 to 84 LSB. Since c became
  \|P\|\ :sup:`2`/n both stop earlier, at the assertion ``a_product_floor``,
  because the shifted dump leaves a nonzero product below 2\ :sup:`26`
  (checked with the fault applied to a copy by hand, not by a mutant run).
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
  move the step away, and the test then fails on that check. That has
  happened twice. Once the bank ran at SF 4, its -1 move at data symbol 55
  of the 120 took the error out before the loop could step. With 200 data
  symbols on commit ``109c182`` the loop stepped at cycle 341, after the
  assignment at data symbol 61 but before the finger's first whole symbol.
  The handover has since moved from data symbol 15 to 21, and the loop now
  steps at cycle 345, inside the first whole span. With 200 data symbols the
  bank's early point (symbol unit guide, Boundary bank) then took the error
  out at data symbol 35, so the test runs 128 data symbols, which leave the
  bank without an early point and let the loop step before the frame point.
  It still kills M23 on the RTL with the early point.
  ``symbol_bank_sf4_join_at_move`` has the bank's move meet the same case.
  Once the product buffer read started ahead of the alignment command, the
  handover came two symbols earlier. At 120 data symbols the loop then
  stepped 3 cycles after the bank's frame point chip, before the bank's
  move was due, and the bank found nothing left to move. That test
  therefore runs 108 data symbols with the join at data symbol 47. On M23
  the two tests report the timing products of finger 1 at symbols 63 and 49
  as invalid.
- M29 sets the reset value of ``pair_r`` in ``snf_dwell_path`` to all ones.
  From reading the RTL, ``pair_r`` is read only in ``STEP_PAIR_NEXT`` and
  ``STEP_PAIR_WAIT``, through the finger pair, the weaker finger, the compare
  inputs and ``o_main``, which ``snf_dwell`` takes only with ``o_main_set``.
  Every way into ``STEP_PAIR_NEXT`` clears ``pair_r`` on the way, so its
  reset value never reaches an output and no test can see the fault. The eqy
  job of ``run.py`` cuts at registers and so compares the reset value
  itself, as for M20, and it was not run on M29. M29 is waived on this
  reason (proof ``none``), the second waiver on a reason alone after M20.

mcy was not used.

M13 and M24 left the table because their lines are gone: the peak list now
carries the neighbouring bins of each peak, and a finger also starts a symbol
at the next symbol index. M31 and M32 were drawn in their place with seed 4
(``dv/mutants/draw.py --unit snf_acq`` and ``--unit snf_symbol``) and run
with ``python3 dv/mutants/run.py --id M31 M32``, which killed both with the
first test it ran. The draw now leaves out enum members, which it took for
assignments that never end, and known failures, which cannot pass its
baseline. The line and fault of every row still in the table are also
candidates of the corrected script.

M18 left the table when the lock statistic changed, because its line is gone.
M33 was drawn in its place with seed 33 (``dv/mutants/draw.py --unit
snf_interp_finger``), committed, and run with ``make mutants ID=M33``, which
killed it by an assertion in ``finger_sf4_step_on_start``, the second test it
ran. The test list of M32 no longer names ``symbol_bank_sf16_off``, which left
the symbol tests when the boundary bank came on at every SF, because
``run.py`` stops on a test that is in no test list.

Formal proofs
-------------

The proofs run in SymbiYosys on single units, reading the RTL through Yosys's
``read_slang`` with ``FORMAL`` defined. Each job binds a property module from
``dv/formal/`` to its unit. Under ``FORMAL`` the module holds each property as
a clocked ``assert property`` of one expression, with history kept in its own
registers, because ``read_slang`` takes no implication or sequence. Otherwise
it holds the same property as concurrent SVA with ``|->`` and ``|=>``, or as a
reference queue. The unit benches ``tb_out``, ``tb_regs``, ``tb_code`` and
``tb_acq`` list these modules, so every simulation of those benches checks the
SVA form in Verilator. Note that ``read_slang`` drops the concurrent assertions
inside the RTL, so only the property modules are proved.

Run the proofs with ``make formal``, which runs ``dv/formal/run.py``, prints
PASS or FAIL for each job and fails on anything but a pass. A failed assertion,
an error, a timeout and an undecided proof (induction not closed and no
counterexample in the base case) all fail it.

Every job starts in reset. Each job decides its properties in one of three
ways:

- an unbounded proof by PDR (``abc pdr``), which holds for every cycle and
  returns a counterexample of any length when a property fails;
- k-induction, which holds for every cycle when it closes, and finds a
  counterexample only within its depth;
- a bounded check, which holds only for the stated number of cycles after
  reset.

``make formal J=2`` took 5 minutes 48 seconds on a heavily shared machine, of
which 1 minute 34 seconds was CPU time.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Job
     - Properties
     - Method
   * - ``snf_out_axis``
     - Every word taken by the stream buffer leaves once, in order and
       unchanged (a word chosen by the solver is followed through, and words
       in minus words out equals the occupancy). The word is held while
       TVALID is high and TREADY low.
     - Unbounded, PDR. Assumes the read stage never offers a word to a full
       buffer.
   * - ``snf_out``
     - With ``FIFO_DEPTH`` 16: no committed unread word is written, at most
       ``FIFO_DEPTH`` words are unread, reads take closed words at the read
       pointer, which steps by at most one, the running burst's report room
       is never taken by data, and the AXI4-Stream word is held under
       backpressure. While TREADY is high, a closed word never waits 6
       cycles for the read pointer.
     - Bounded, 20 cycles. Assumes the burst framing rules of
       ``snf_out_write``.
   * - ``snf_out_data``
     - With ``FIFO_DEPTH`` 16: every data byte placed by a symbol leaves the
       stream once, in its place, unchanged and before the last word of its
       frame, and at most the bytes that the FIFO, the word in flight and the
       stream buffer hold are inside the unit.
     - Bounded, 14 cycles. Assumes the framing rules, and marked data (see
       below).
   * - ``snf_regs``
     - The shadow set never changes while an update is pending, so a shadow
       write then has no effect. The active set changes only in the cycle
       after a pending update meets a dwell boundary or a disabled channel.
       PREADY is low in reset. A read is held for exactly one wait state,
       PSLVERR is raised only with PREADY, and read data is driven only in
       the cycle after the wait.
     - k-induction, depth 8.
   * - ``snf_code_jump``
     - A jump is busy for at most 99 cycles (the step counter reaches
       ``done_count_r``, at most 98 for any configuration), so command ready
       returns within that bound.
     - Unbounded, PDR.
   * - ``snf_acq_accum``
     - In every cycle each accumulator bank sees at most one access, a read
       or a write, and its port enable and write enable carry exactly that
       access.
     - Unbounded, PDR. Assumes offsets start at 0 and step by one, back to 0
       after a multiple of 8, in any cycles. Bank contents are left free.

The ``snf_out`` jobs read a package whose only change is ``FIFO_DEPTH`` 16,
which ``run.py`` writes to ``build/formal/``. At 1,024 words the RAM is made
of macros under ``SYNTHESIS``, and no fill state can be reached in a bounded
run. Their induction is not closed, so they run bounded. The summary word that
the read stage expands into a report is read twice by design, so the no
duplication claim of ``snf_out`` is about the read pointer, and that of
``snf_out_data`` is about data bytes, not report words.

``snf_out_data`` follows one data byte chosen by the solver. Because the unit
only moves data values and report words and never branches on them, every
other data value and every report word is assumed to be 0 and the chosen
value nonzero, so any byte that is lost, repeated, reordered or changed shows
as a wrong byte at the chosen place, or as a frame whose last word leaves
while the byte is still inside. A byte takes at least 7 cycles from the burst
opening to the stream, so 14 cycles cover a burst of a few words with its
report. Each further cycle about doubles the run time, and 14 cycles keep
``make formal`` within its time. A word closes 7 cycles after reset at the
earliest, so the progress bound of ``snf_out`` is checked for gaps that start
up to cycle 14. The simulation form in ``tb_out`` checks the same properties
with the full 1,024-word FIFO on every test, with a reference queue of the
data bytes and their frames.

The ``snf_acq_accum`` assumption allows windows shorter than the 64-offset
minimum, which only adds behaviour. Steps may come in any cycles, which
covers the code-rate slip (a skipped sample that is not accumulated, and a
repeated sample that is evaluated one cycle late). The property reads the
banks' read and write requests and their ports, not the bank numbering, so it
holds for any bank scheme that keeps those signals.

Planted faults
~~~~~~~~~~~~~~

The faults below are deliberate test bugs that check each job can find a
fault. ``make formal-faults`` (``dv/formal/faults.py``) applies each one to a
copy of the job's sources under ``build/formal/faults/``, never to ``rtl/``,
and counts it as found only when the job returns a counterexample. A pass, an
undecided proof or a timeout is a miss and fails the target. The target is
not part of CI.

.. list-table::
   :header-rows: 1
   :widths: 6 16 44 34

   * - Fault
     - Job
     - Change
     - Result of ``make formal-faults``
   * - F1
     - ``snf_code_jump``
     - ``done_count_r`` 7 steps later, so a jump outlasts its bound
     - found, ``f_jump_bound`` at step 102
   * - F2
     - ``snf_out_axis``
     - a word that arrives while the skid entry moves to the head is dropped
     - found, ``f_count`` at step 5
   * - F3
     - ``snf_regs``
     - a shadow write is accepted while an update is pending
     - found, ``f_shadow_frozen`` at step 4
   * - F4
     - ``snf_regs``
     - the active set is loaded without a dwell boundary
     - found, ``f_active_on_apply`` at step 6
   * - F5
     - ``snf_out_data``
     - the second value of a DQPSK pair is replaced by the first
     - found, ``f_track_value`` at step 7
   * - F6
     - ``snf_out_data``
     - the last data byte of a burst is left out of TKEEP
     - found, ``f_track_frame`` at step 12
   * - F7
     - ``snf_out_data``
     - the read side's check for a closed word is off by one
     - found, ``f_track_value`` at step 4
   * - F8
     - ``snf_out``
     - the FIFO is read at the commit pointer
     - found, ``f_read_in_order`` at step 5
   * - F9
     - ``snf_acq_accum``
     - a read goes to the bank being written
     - found, ``f_one_access`` at step 7
   * - F10
     - ``snf_out``
     - reads wait for the burst's descriptor, so closed words stall
     - found, ``f_progress`` at step 14
   * - F11
     - ``snf_regs``
     - a read is answered with no wait state
     - found, ``f_read_wait`` at step 2
   * - F12
     - ``snf_regs``
     - read data is driven in the wait cycle
     - found, ``f_data_after_wait`` at step 3

Before this change, ``snf_out_axis``, ``snf_regs`` and ``snf_code_jump`` ran
k-induction at depth 4, and a fault that needs more than 4 cycles to show
came back undecided. Every fault above is found by the jobs as they stand.
F6 and F10 were also applied by hand to copies of the RTL and run through the
``out_*`` tests of ``tb_out``, to check the simulation forms. The frame check
of ``snf_out_data_props`` failed 14 of the 15 tests on F6, and
``a_progress`` failed 8 of the 15 on F10.

Coverage
--------

Coverage is measured on the run of ``make test COVERAGE=1`` (see Running the
tests), in which every unit bench is built with Verilator's
``--coverage-line`` and ``--coverage-user`` and ``tb_top`` with
``--coverage-user`` alone, because with line coverage it takes over 20
minutes to compile. ``make coverage`` merges the data with
``verilator_coverage`` and prints the report of ``dv/coverage/report.py``.
Line and branch points are counted only in ``rtl/`` and come from the unit
bench tests. The covergroup bins come from the random seeds and the
``top_event_*`` tests (``COV_TOP_TESTS`` in the ``Makefile``). A point of a
source line is hit when any instance of its module hits it in any test, so
the unit benches add up.

The run records a digest of every file under ``rtl/`` and ``dv/`` (except
``dv/test_times.tsv``) and of the build flags in
``build/tests/coverage_run.json``. ``make coverage`` uses the
run only while that digest matches and no test was left out, and otherwise
runs ``make test COVERAGE=1`` itself first. A test that fails does not fail
the report, but a test that passed without leaving its ``coverage.dat`` does.

Verilator reports two kinds of point. A line point is a block of statements
that always run together. A branch point is one arm of an ``if``, ``case`` or
``?:``. Both are reported per source file and in total, against the target of
90% each. The covergroup bins are reported one by one, as hit or missed, and
every bin must be hit. ``make coverage`` fails when line or branch coverage is
under 90%, when a bin is missed, or when nothing can be measured (no coverage
data, no covergroup bin in the ``tb_top`` data, a line it cannot parse or a
failed merge). The test plan rows are reported but do not decide the target,
because a row that names a known failing test stays missed.
``python3 dv/coverage/report.py --self-test`` checks the verdict on made-up
figures. ``--partial`` prints the report of a run that left tests out and
always fails, because such a run does not measure the target.

Points inside ```ifndef SYNTHESIS`` regions are excluded, because they are
assertion and checker code that is not in the netlist. This is the only
exclusion, and the report prints the number of excluded points per file.

The report also lists the RTL's cover properties with their hit counts, from
the unit benches and ``tb_top`` together, and the rows of the test plan. A
test plan row is counted as hit when every test named in it passed in the
same run, which holds every test, so the rows of the directed top-level and
plant tests are counted too. The random row is hit only when both seeds it
names pass.

The random seeds alone miss ten bins: L of 4 to 8, exactly -200 ppm, an
abort inside a burst, a decoy burst, FIFO full, a lost burst, a reset between
bursts, and the report kinds lost-burst summary, truncated by an abort and
truncated by overflow. They can also miss a preamble of one symbol that holds
the formula and a burst truncated by the reacquisition timeout. The stall,
abort and decoy events are drawn in these seeds but land where the DUT has
already failed to deliver the burst, or the stall ends before the FIFO fills.
The ``top_event_*`` tests create each of these twelve bins directly, the last
two in ``top_event_one_symbol_preamble`` and ``top_event_reacq_timeout``.

``make test COVERAGE=1 J=4`` on 8 cores shared with other runs took 1,032
seconds (3,200 CPU seconds), and ``make coverage`` after it took 4 seconds.
The instrumented simulations used 9% more CPU time than plain ones on
``tb_top`` and 19% more on the unit benches. The verdicts were those of a
plain ``make test`` (248 passed, 24 known failing), and the simulation logs
matched line for line apart from Verilator's closing timing lines, except
that of ``top_sf65536``, which had hit the 300 s limit in the plain run on
the loaded machine. The run hit all 101 bins. ``c_gain_min`` of the AGC stays the one cover property never hit.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured by
   * - Line points of ``rtl/``: 97.6%
     - 90%
     - ``make coverage``
   * - Branch points of ``rtl/``: 95.8%
     - 90%
     - ``make coverage``
   * - Covergroup bins of ``tb_top``: 101 of 101 (100%)
     - every bin
     - ``make coverage``
   * - Formal jobs passing
     - 6 of 6
     - ``make formal``
