Acquisition engine (snf_acq)
============================

The acquisition engine searches code phase and carrier offset at the same
time. Every input sample is requantized to 4 bits per rail and shifted into a
2,048-sample delay line. A matched filter of M = 64 x ``acq_segments`` chips
(64 to 1,024) at half-chip spacing correlates the line with a reference taken
from the acquisition code generator and delivers sixteen 64-chip segment sums
per sample. A 16-point radix-4 FFT over the segment sums turns them into 16
Doppler bins, and the squared magnitude of every bin is added into a map of N
offsets by 16 bins held in eight single-port RAMs. After K dwells the engine
reports the eight strongest cells, the sum of all cells and the position of the
last dwell, from which channel control derives the code phase and sample index
of every candidate.

The filter makes one evaluation per sample and the whole pipeline accepts one
sample per cycle, with or without gaps in ``i_valid``. The design follows the
matched-filter and FFT structure of "A Reconfigurable 100 Mchip/s Spread
Spectrum Receiver", section 3.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_acq``
     - Input register, evaluation slots, run and dwell sequencer, code-rate
       slip, held reference, result register
   * - ``snf_acq_ref``
     - Shadow and active reference (1,024 chips of weight and mask each),
       reference port requests, phase of r[0]
   * - ``snf_acq_filter``
     - Requantizer, delay line, 16 pipelined segment adder trees, segment
       order
   * - ``snf_acq_fft``
     - Radix-4 FFT with constant twiddles, squared magnitude, scaling
   * - ``snf_acq_accum``
     - Eight ``snf_ram_sp`` banks of 256 x 256, read-modify-write with a
       three-step write lag
   * - ``snf_acq_peaks``
     - Maximum over bins, sorted peak list, noise sum, verify capture

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``i_clk``
     - in
     - ``logic``
     - Clock
   * - ``i_rst_n``
     - in
     - ``logic``
     - Synchronous reset, active low
   * - ``i_valid``
     - in
     - ``logic``
     - Sample valid from the frontend
   * - ``i_sample``
     - in
     - ``sample_t``
     - Sample, 12-bit signed per rail
   * - ``i_index``
     - in
     - ``logic [47:0]``
     - Index of the sample on ``i_sample``
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Active configuration. The unit reads ``acq_segments``, ``acq_window``,
       ``acq_in_shift``, ``acq_mag_shift``, ``acq_slip``, ``triggered``,
       ``code_period`` and ``sf``.
   * - ``i_cmd``
     - in
     - ``acq_cmd_t``
     - Run command
   * - ``i_cmd_valid``
     - in
     - ``logic``
     - Command valid
   * - ``o_cmd_ready``
     - out
     - ``logic``
     - High while the engine is idle and the reference port is quiet
   * - ``i_abort``
     - in
     - ``logic``
     - Stops a run at once and returns to idle. While idle it drops the held
       reference.
   * - ``o_ref_req``
     - out
     - ``logic``
     - Request for two chips from ``GEN_ACQ`` in this cycle
   * - ``i_ref``
     - in
     - ``ref_chips_t``
     - Requested chips, ``chips[0]`` the earlier
   * - ``i_ref_code``
     - in
     - ``code_chip_t``
     - State of ``GEN_ACQ``. Only ``epoch`` is used, as the phase of the next
       chip a request delivers.
   * - ``o_result``
     - out
     - ``acq_result_t``
     - Run result, ``done`` pulses for one cycle

Samples and offsets
-------------------

Each rail is requantized as q = clamp(round(x / 2^s), -7, +7) with
s = ``acq_in_shift``. The requantizer works on the live configuration as the
samples arrive, so a change of ``acq_in_shift`` needs 2M samples before every
tap of the filter sees the new scale.

For a sample n the filter combines chip r[j] of the reference with q[n - 2(M-1-j)],
so the newest chip r[M-1] meets the sample n itself and r[0] the oldest tap.
Dwell d covers N = ``acq_window`` consecutive evaluations, and offset o of the
dwell is the evaluation of sample ``dwell_start`` + o. The reference phase of a
dwell is the code phase of r[0]. A cell at offset o of the last dwell therefore
means that the chip with code phase (``ref_phase`` + M - 1) mod P is centred on
sample ``dwell_start`` + o.

Segment s sums the chips 64s to 64s+63 of the reference, the FFT gives
X[k] = sum over s of P_s e^(-j 2 pi k s/16) by two exact 4-point DFTs around a
twiddle multiply rounded to 14 fraction bits, and the energy of bin k is
min(65535, (re^2 + im^2 + h) >> m) with m = ``acq_mag_shift``. Bin k stands for
a carrier offset of k (k < 8) or k - 16 (k >= 8) bins of chip rate/1024. Every
step is bit-exact with the fixed-point model in ``dv/model``.

Runs and dwells
---------------

Issue a run with ``i_cmd_valid``. The command is taken in the cycle where
``i_cmd_valid`` and ``o_cmd_ready`` are both high, together with the
acquisition fields of ``i_cfg`` (``acq_in_shift`` excepted), which the run keeps
to its end. The first dwell starts with the sample whose index is ``i_index``
of the acceptance cycle plus the start latency below. The following dwells run
back to back, so dwell d+1 starts N samples after dwell d, or one sample earlier
or later when the code-rate slip moves the window. Once the last dwell of the
run has passed the pipeline, ``o_result.done`` pulses and ``o_cmd_ready``
rises in the same cycle.

.. list-table::
   :header-rows: 1

   * - Start latency
     - Samples
     - When
   * - Short
     - 16
     - The held reference is used as it is
   * - Long
     - 576
     - The run loads the reference or skips half a window for a new round

.. list-table::
   :header-rows: 1

   * - Event
     - Cycles after ``i_valid`` of the sample
   * - Filter evaluation of the sample
     - 2
   * - FFT output of the sample
     - 13
   * - Energy of the sample
     - 17
   * - Final cell of the sample (last dwell only)
     - 20
   * - ``o_result.done`` after the last sample of the last dwell
     - 25

The latencies grow by one cycle while the filter is one evaluation behind
(see the code-rate slip below).

Reference
---------

The reference is held twice. The active copy drives the filter and does not
change during a dwell. The shadow copy is prepared for the next dwell, and at
each dwell boundary the active copy takes the shadow. The chips come from
``GEN_ACQ`` two per cycle while ``o_ref_req`` is high, and the engine counts
the chips that arrive, so any fixed latency of the reference port up to 40
cycles is accepted. ``snf_code`` has a latency of one cycle. The phase of r[0]
is taken from ``i_ref_code.epoch`` in the first request cycle of a load and
advances by two, modulo P, for every pair that arrives later.

.. list-table::
   :header-rows: 1

   * - Mode
     - Selected by
     - Reference
   * - Periodic
     - ``triggered`` = 0, run mode search or verify
     - Advances N/2 chips at every dwell boundary. A new round skips a further
       N/2 chips before the first dwell.
   * - Triggered
     - ``triggered`` = 1, run mode search or verify
     - Fixed at the M chips loaded from ``GEN_ACQ``. Reset ``GEN_ACQ`` to
       phase 0 before the load, so the reference is the first M chips of the
       preamble.
   * - Path
     - Run mode ``ACQ_RUN_PATH``
     - M chips loaded at the start of every path run from ``GEN_ACQ``, which
       channel control copies from the main finger's generator. Chips from
       index ``sf`` on are masked. Fixed for the run, and only bin 0 is used.

In periodic mode offset o keeps one code-phase hypothesis for the whole run.
With a fixed reference (triggered and path modes) the hypothesis of an offset
moves by N/2 chips from one dwell to the next, so accumulate several dwells in
these modes only when N/2 is a multiple of P.

At the end of a periodic or triggered run the engine keeps its shadow copy.
The shadow of a periodic run then holds the reference of the dwell that would
have followed the last one. The next run uses this held reference with the
short start when all of the following hold, and loads M chips with the long
start otherwise:

- the previous run ended with a result (no reset, abort or path run since),
- ``i_abort`` has not been raised while idle since,
- the run is of the same mode (periodic or triggered) with the same
  ``acq_segments`` and ``code_period``,
- ``GEN_ACQ`` has not moved since the engine last requested chips.

A periodic run that reuses the held reference and has ``new_round`` set skips
N/2 chips more and takes the long start, so its first reference is N chips
after the reference of the previous run's last dwell. ``new_round`` has no
effect on a run that loads. Between two runs the samples of the gap are not
accumulated, so offset o of the next run means the hypothesis of offset o + G
of the previous run, where G = ``dwell_start`` of the new first dwell minus
(``dwell_start`` of the last dwell + N). Channel control subtracts G from the
verify locations.

While a run uses ``GEN_ACQ``, no other command may move it (assertion
``a_generator_still``).

Accumulation
------------

Offset o lives in bank o[2:0] at address o[10:3], one 256-bit word per offset
with bin k in bits 16k+15:16k. Each step reads the word of its own offset and
writes the word it read three steps earlier, which is always in another bank
because N is a multiple of 8. The sum is saturated at 65,535. The first dwell of
a run writes the energy without reading, and the last dwell reads without
writing, so no bank is searched after a run. A read can never need a write that
is still pending, because the three pending words belong to the three previous
offsets and N is at least 64. The engine therefore has no forwarding path and
``a_no_pending_read`` checks the claim.

Results
-------

During the last dwell each final word passes once through the maximum over the
bins, the peak list, the noise sum and the capture units.

.. list-table::
   :header-rows: 1

   * - Result
     - Rule
   * - Best bin of an offset
     - The largest of the 16 bins, the lower bin on a tie. Bin 0 alone in path
       mode.
   * - Peak list
     - Eight entries sorted by energy, the earlier offset ahead on a tie. The
       offsets stream past in rising order. A new offset is dropped when a
       listed entry at most two offsets before it ranks at least as high.
       Otherwise that entry leaves, and the new offset is inserted by rank
       when it beats the last entry or the list has room. Offsets do not wrap.
   * - Noise sum
     - Sum of all N x 16 final cells, 32 bits
   * - Capture (verify mode)
     - For every candidate in ``verify_mask``, the largest cell with offset
       within one of ``verify_location.offset`` and bin within one of
       ``verify_location.bin`` modulo 16. On a tie the earlier offset wins,
       then the lower bin number. Offsets outside 0..N-1 do not exist.

.. list-table::
   :header-rows: 1

   * - Field of ``o_result``
     - Content
   * - ``done``
     - One-cycle pulse per finished run, none after an abort
   * - ``mode``
     - Run mode of the command
   * - ``peak[i]``
     - Search and path runs: peak list entry i. Verify runs: capture of
       candidate i, with ``valid`` low for a candidate not in the mask or with
       no offset in the window.
   * - ``noise_sum``
     - Noise sum
   * - ``ref_phase``
     - Code phase of r[0] in the last dwell
   * - ``dwell_start``
     - Index of the sample at offset 0 of the last dwell

The fields hold until the next ``done``. Every unused peak entry reads 0.

Code-rate slip
--------------

``acq_slip`` is a signed rate in offsets per dwell in Q8.24 and must stay below
one offset per dwell in magnitude. The engine keeps its integral, which starts
at one half at the start of a run, so the window follows the drift rounded to
the nearest offset. At every dwell boundary the rate is added, and when the
integral crosses a whole offset upward the next dwell starts one sample later
(that sample is evaluated but not accumulated), and when it crosses downward
the next dwell starts one sample earlier. Set ``acq_slip`` to -e x N x 2^24
for a chip-rate offset e (positive when the chips arrive faster than nominal).

A backward move evaluates the last sample of a dwell a second time with the
next dwell's reference. The filter does this one sample late, using the odd
taps of the delay line, until a cycle without ``i_valid`` lets it catch up. At
least one cycle without a sample must therefore pass between two backward
moves, which holds at 500 Msps on a 533 MHz clock (assertion
``a_lag_limit``).

Configuration rules
-------------------

These are checked at each acceptance by assertions in ``snf_acq``.

.. list-table::
   :header-rows: 1

   * - Field
     - Legal values
   * - ``acq_segments``
     - 1 to 16
   * - ``acq_window``
     - Multiple of 8 from 64 to 2,048
   * - ``i_cmd.dwells``
     - 1 to 512
   * - ``acq_slip``
     - Magnitude below 2^24
   * - ``code_period``
     - At least 2
   * - ``acq_in_shift``
     - 0 to 11
   * - ``sf``
     - At least 1 in path mode

Assertions
----------

Each module ends with concurrent assertions, which are not compiled under
``SYNTHESIS``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_no_command_lost``, ``a_one_run``
     - Every accepted command ends in a result or an abort, and no command is
       taken while a run is open
   * - ``a_done_known``
     - No X on ``o_result`` while ``done`` is high
   * - ``a_lag_limit``, ``a_reference_in_time``
     - The filter is at most one evaluation behind, and the first reference is
       in place before the first dwell
   * - ``a_generator_still``
     - ``GEN_ACQ`` stays where the last request left it during a run
   * - ``a_window_legal``, ``a_segments_legal``, ``a_dwells_legal``,
       ``a_slip_legal``, ``a_period_legal``, ``a_path_symbol``,
       ``a_mode_legal``, ``a_in_shift_legal``
     - Configuration rules above
   * - ``a_one_access``, ``a_no_pending_read``
     - One access per bank and cycle, and no read of an offset with a pending
       write
   * - ``a_no_overlap``, ``a_swap_ready``, ``a_no_stray_chips``,
       ``a_pending_range``, ``a_live_load``
     - Reference operations only on a complete shadow copy, no chips without a
       request, reference port latency within range
   * - ``a_twiddle_range``, ``a_energy_known``
     - Twiddle outputs fit stage B, no X on the energies
   * - ``a_list_ordered``, ``a_offsets_rise``
     - The peak list stays sorted with entries more than two offsets apart, and
       offsets reach it in rising order

Verification
------------

The testbench ``dv/unit/tb_acq.sv`` runs ``snf_acq`` alone with a model of the
reference port that holds the chip sequence, answers ``o_ref_req`` with two
chips after a programmable latency and shows its next phase on
``i_ref_code.epoch``. It makes its own stimulus: random code chips at two
samples per chip with a chip-rate offset, a carrier offset, Gaussian noise and
12-bit quantization, placed so that the signal falls on a chosen offset. It
writes ``acq_stim.txt`` and ``acq_rtl.txt`` in the test folder for
``python3 dv/model/check_acq.py {dir}``, which compares dwell starts, reference
phases, the FFT of every evaluation, the final cells, the peak list, the noise
sum and the captures bit for bit. The FFT lines come from the FFT output of
``snf_acq``, the cells from the final words of the accumulator, and in verify
runs the peak lines from the peak list inside ``snf_acq_peaks``.

The testbench checks on its own the start latency, the spacing and reference of
every dwell against its own slip integral, the carry-over of the reference
between runs, every ``o_result`` field, the peak list, noise sum and captures
against the final cells, that the signal is found at its offset and bin, and
that ``done`` pulses once per run and never after an abort. Only the last run
of a test is written to the files. The tests are listed in
``dv/unit/acq.tests`` and run with ``python3 dv/run_tests.py -k acq_``. Each
takes under three seconds with its checker.

.. list-table::
   :header-rows: 1

   * - Test
     - Emphasis
   * - ``acq_n64_full_rate``
     - N = 64, M = 256, six dwells at one sample per cycle, then a run on the
       held reference
   * - ``acq_m1024``, ``acq_m128``
     - M = 1,024 and M = 128
   * - ``acq_short_code``
     - P = 127 below M = 256, carrier 2.5 bins, a new round on the held
       reference
   * - ``acq_triggered``
     - Triggered mode, then a run on the held reference
   * - ``acq_ppm_plus``, ``acq_ppm_minus``
     - +200 and -200 ppm chip rate with the slip on, N = 2,048, 5 % gaps
   * - ``acq_verify``
     - A search and then a verify run on its eight peaks
   * - ``acq_gaps``
     - 30 % random gaps in ``i_valid``
   * - ``acq_path``
     - Path mode with M = 64 and ``sf`` = 64
   * - ``acq_abort``
     - A run aborted during its second dwell with a three-cycle reference
       latency, then a full run

Limitations
-----------

- The symbol anchoring of path mode is not implemented. Path dwells run back
  to back like the others and the reference stays fixed for the run.
- Masking of chips past ``sf`` in path mode is not compared by
  ``check_acq.py``, whose configuration line has no ``sf``. The path test uses
  ``sf`` = M.
- Offsets near the start of a window cannot be verified when the gap G between
  two runs is larger than their offset.
- Only the elaboration check of Yosys has been run on the unit. No synthesis
  or timing figure exists for it.
