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
of every candidate. A periodic search runs as a stream of rounds with no gap in
samples, and the result of one round is read out while the next accumulates.

The filter makes one evaluation per sample and the whole pipeline accepts one
sample per cycle, with or without gaps in ``i_valid``. The design follows the
matched-filter and FFT structure of "A Reconfigurable 100 Mchip/s Spread
Spectrum Receiver", section 3.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_acq``
     - Input register, evaluation slots, bin mean of path runs, result
       register
   * - ``snf_acq_seq``
     - Run and dwell sequencer, command queue, start index, code-rate slip,
       held reference, reference operations, requantization shift
   * - ``snf_acq_ref``
     - Shadow and active reference (1,024 chips of weight and mask each),
       reference port requests, symbol anchoring, phase of r[0]
   * - ``snf_acq_filter``
     - Requantizer, delay line, 16 pipelined segment adder trees, segment
       order
   * - ``snf_acq_fft``
     - Radix-4 FFT with constant twiddles, squared magnitude, scaling
   * - ``snf_acq_accum``
     - Eight ``snf_ram_sp`` banks of 256 x 256, read-modify-write with a
       three-step write lag
   * - ``snf_acq_peaks``
     - Maximum over bins, sorted peak list, noise sum, verify capture,
       result registers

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
     - High while the engine is idle, the reference port is quiet and the
       delay line holds enough samples from after reset (see Runs and
       dwells), and while a run is open and can queue a command (see Command
       queue)
   * - ``i_abort``
     - in
     - ``logic``
     - Stops the open run and drops a queued command at once and returns to
       idle. While idle it drops the held reference.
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
     - State of ``GEN_ACQ``. ``epoch`` is the phase and ``chip_in_sym`` the
       chip-in-symbol count of the next chip a request delivers.
   * - ``o_result``
     - out
     - ``acq_result_t``
     - Run result, ``done`` pulses for one cycle

Samples and offsets
-------------------

Each rail is requantized as q = clamp(round(x / 2^s), -7, +7) with
s = ``acq_in_shift``. From the acceptance of a path run to the acceptance of
the next run, s is ``acq_in_shift`` + 3 for a run with ``i_cmd.whole`` set
(the preamble run) and ``acq_in_shift`` + 2 for every other path run, at most
11 in both cases (see Path mode). The requantizer works on the live
configuration as the samples arrive, so a change of ``acq_in_shift`` needs 2M samples before every tap of
the filter sees the new scale.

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

A command starts a run of K = ``i_cmd.dwells`` dwells. From idle, the command
is taken in the cycle where ``i_cmd_valid`` and ``o_cmd_ready`` are both high,
together with the acquisition fields of ``i_cfg`` (``acq_in_shift``
excepted), which the run and every run that takes over from it keep. The first
dwell starts with the sample whose index is ``i_index`` of the acceptance cycle
plus the start latency below, or with sample ``i_cmd.start_index`` when
``i_cmd.timed`` is set, also for a command taken before the first sample after
reset. The following dwells run back to back, so dwell d+1 starts N samples
after dwell d, or one sample earlier or later when the code-rate slip moves the
window. Path runs space their dwells differently (see Path mode). Once the last
dwell of a run has passed the pipeline, ``o_result.done`` pulses.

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
     - The run loads its reference from ``GEN_ACQ``

A timed start must lie at least the start latency after the acceptance index.
If the reference is not complete by then, the first dwell moves to eight
samples after the sample where it is, ``o_result.dwell_start`` shows where it
went, and simulation gives a warning (``a_timed_in_time``).

The delay line has no reset, so after a reset its older taps still hold
samples from before it. From idle the engine therefore takes a command only
when at least 2M - 576 samples have been shifted in since reset. The first
dwell then finds 2M samples from after reset in the line when it starts with
the long start. With M of up to 256 chips the long start alone covers this,
and with M = 1,024 the first command is taken 1,472 samples after reset at
the earliest. A run from idle always loads its reference after a reset, so
the short start never meets a line that is not yet full. A timed command
taken early in the line's fill must start no earlier than the long start
would (``a_fresh_first_dwell``).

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
     - 25, or 29 for a path run with one symbol in every segment

The latencies grow by one cycle while the filter is one evaluation behind
(see the code-rate slip below).

Streamed rounds
---------------

Set ``i_cmd.stream`` on a search command to search round after round. Each
round is a run of K dwells with its own result, and the next round starts
with the sample after the last one of the round before, so no sample goes
unsearched. The stream ends when you abort it or when a queued command takes
over.

In periodic mode the first dwell of every further round keeps the reference of
the last dwell of the round before. Inside a round the reference advances N/2
chips per dwell, so offset o of round r+1 tests the code phase of offset o of
round r minus exactly N/2 chips. Consecutive rounds therefore step through the
code period N/2 chips at a time, and any ceil(2P/N) consecutive rounds cover
every code phase. In triggered mode the reference stays fixed and the rounds
follow each other in time.

Round r+1 accumulates while the result of round r is formed. Its first dwell
only writes the accumulator, and it reaches every offset after the last dwell
of round r has read it, so the accumulator needs no second set of banks and
stays at eight banks of 256 x 256 bits. The result of a round leaves
``o_result`` 25 cycles after its last sample, while the first dwell of the
next round runs. The slip integral carries on across rounds.

Command queue
-------------

While a periodic or triggered run is open, ``o_cmd_ready`` is high when all of
the following hold, and a command accepted then is queued:

- no command is queued and the reference port is quiet,
- no result is pending (from the end of a run until its ``done`` pulse),
- the current dwell has at least N/4 + 4 offsets left.

.. list-table::
   :header-rows: 1

   * - Queued command
     - Behind
     - Takes over
     - Reference of its first dwell
   * - Verify
     - Search (periodic)
     - At the next dwell boundary
     - N chips beyond that of the dwell before
   * - Verify
     - Verify
     - When the running run ends
     - N/2 chips beyond that of the dwell before
   * - Search
     - Search
     - When the running round ends
     - That of the dwell before with ``new_round``, N/2 chips beyond it
       otherwise

A verify behind a search round keeps the hypotheses of the round before the
running one, so give it the offsets of the last search result unchanged. The
running round is cut and gives no result, unless the takeover falls at its own
end, in which case its result is still delivered. A verify behind a verify
keeps its offsets, so you can queue the next level of the dwell tree while the
level before runs. Queue only in the configuration of the open run, and no
verify in triggered mode (assertions ``a_queue_legal``, ``a_queue_config``).

Reference
---------

The reference is held twice. The active copy drives the filter and does not
change during a dwell. The shadow copy is prepared for the next dwell, and at
a dwell boundary the active copy takes the shadow. The chips come from
``GEN_ACQ`` two per cycle while ``o_ref_req`` is high, and the engine counts
the chips that arrive, so any fixed latency of the reference port up to 16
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
     - Advances N/2 chips at every dwell boundary inside a run. Between runs
       as given under Streamed rounds, Command queue and below.
   * - Triggered
     - ``triggered`` = 1, run mode search or verify
     - Fixed at the M chips loaded from ``GEN_ACQ``. Reset ``GEN_ACQ`` to
       phase 0 before the load, so the reference is the first M chips of the
       preamble.
   * - Path
     - Run mode ``ACQ_RUN_PATH``
     - One symbol of the main path, loaded for every dwell (see Path mode).
       Only bin 0 is used.

In periodic mode offset o keeps one code-phase hypothesis for the whole run.
With a fixed reference (triggered mode) the hypothesis of an offset moves by
N/2 chips from one dwell to the next, so accumulate several dwells in this mode
only when N/2 is a multiple of P.

At the end of a periodic or triggered run that returns to idle the engine
keeps both copies. The active copy holds the reference of the last dwell and
the shadow copy that of the dwell that would have followed it. The next run
from idle uses them with the short start when all of the following hold, and
loads M chips with the long start otherwise:

- the previous run ended with a result (no reset, abort or path run since),
- ``i_abort`` has not been raised while idle since,
- the run is of the same mode (periodic or triggered) with the same
  ``acq_segments`` and ``code_period``,
- ``GEN_ACQ`` has not moved since the engine last requested chips.

A periodic run from idle with ``new_round`` set starts on the active copy, so
its hypotheses are those of the previous run moved back by N/2 chips and by the
gap, as between two rounds of a stream. Without ``new_round`` it starts on the
shadow copy and continues the hypotheses. ``new_round`` has no effect on a run
that loads. Between two runs the samples of the gap are not accumulated, so
offset o of the next run means the hypothesis of offset o + G of the previous
run, where G = ``dwell_start`` of the new first dwell minus (``dwell_start`` of
the last dwell + N).

A verify run that must load its reference keeps the offsets of its candidates
when it is timed. The load takes r[0] from where ``GEN_ACQ`` stands, R = the
epoch of ``GEN_ACQ`` at acceptance, and offset o of a result with ``ref_phase``
Q and ``dwell_start`` S\ :sub:`0` appears at offset

  o + 2 ((R - Q) mod P) - (``start_index`` - S\ :sub:`0`)

so ``start_index`` = S\ :sub:`0` + 2 ((R - Q) mod P) keeps every offset. After
a run that returns to idle, ``GEN_ACQ`` stands N/2 + M chips past Q, which puts
the start N + 2M samples after S\ :sub:`0`. Move ``GEN_ACQ`` on with a slew
when that is closer than the long start.

While a run uses ``GEN_ACQ``, no other command may move it (assertion
``a_generator_still``).

Path mode
---------

A path run searches the delays around the main path with a reference made of
whole symbols of the main path. Before you issue it, place ``GEN_ACQ`` on a
symbol boundary of the main path, for example with a ``GEN_COPY`` from the main
finger's generator and a ``GEN_SLEW`` by (SF - ``chip_in_sym``) mod SF chips
plus whole symbols, and wait until the slew is done. A boundary behind the
copy is reached with a ``GEN_JUMP`` of ``GEN_ACQ`` to its code phase, because
a jump leaves ``chip_in_sym`` at 0. The engine checks
``chip_in_sym`` = 0 when it takes the command (assertion ``a_path_boundary``).
The run loads M chips from there with r[0] on the boundary. A run with
``i_cmd.whole`` set is a preamble run (see Preamble run in the channel control
guide). It must have one dwell, needs no symbol boundary and uses the
reference of one symbol a dwell with all M chips live, whatever ``sf``, so its
bin 0 is the coherent sum of the whole reference.

Use a timed command. With the main path's chip of code phase c centred on
sample x and b the epoch of ``GEN_ACQ`` on the boundary,

  ``start_index`` = x + 2 (b + M - 1 - c) - N/2

puts the main path at offset N/2 of every dwell, and offset o tests a delay of
(o - N/2)/2 chips. Here b - c is the signed distance from the main path's chip
to the boundary, and it is negative when the boundary lies behind that chip.
The first dwells then correlate samples that were already in the filter when
the run was taken, which lets the run start with the long start. Every delay of up to 32 chips either side then correlates
against the symbols of the reference when N is at least 132, and up to N/4 - 1
chips with a smaller window. Only bin 0 is used. The engine chooses one of two
references from ``sf`` and N when it takes the run.

.. list-table::
   :header-rows: 1

   * - Reference
     - When
     - Live chips of a dwell
     - Next dwell
   * - One symbol in every segment
     - SF is 4, 8, 16, 32 or 64 and divides N/2
     - Symbol t mod (64/SF) of every 64-chip segment, t being the dwell
       number in the run
     - N samples later, reference N/2 chips on
   * - One symbol a dwell
     - Any other SF
     - The first L = min(SF, M) chips
     - 2A samples later, on the next symbol boundary A chips on

With one symbol in every segment, every segment sum P\ :sub:`s` is the
correlation of one symbol, and every symbol is a separate term of the
noncoherent sum. The engine replaces the 16 bin energies of every final cell
by their mean, floor(sum / 16), before the peak list and the noise sum. By
Parseval's relation the sum of the bins is 16 times the sum of
\|P\ :sub:`s`\|\ :sup:`2`, so the mean adds the M/64 symbols of a dwell
noncoherently, and the K dwells add up as usual. The reference advances N/2
chips from one dwell to the next like a periodic search, so the dwells follow
each other with no gap and a symbol boundary stays on every multiple of SF.
Changing the slot t from dwell to dwell keeps a dwell from correlating the
symbols that an earlier dwell saw in another segment. As in a periodic run, the engine
loads the N/2 chips of the dwell that would follow the last one at the start
of the last dwell, and it requests no chip from ``GEN_ACQ`` after that load.
Channel control moves ``GEN_ACQ`` for the next run while the last dwell runs
(Path search in the channel control guide). With N = 256 and
M = 1,024 a dwell adds min(16, 128/SF) symbols that no other dwell of the run
has seen: 16 at SF 4 and 8, 8 at SF 16, 4 at SF 32 and 2 at SF 64. The cell
words in the accumulator are still the per-bin sums, and the mean takes four
more cycles between the last final cell and ``done``.

Path runs requantize their input more coarsely than the search (see Samples
and offsets). At the reset ``AGC_TARGET`` the input is about 362 LSB rms per
rail, so the search's shift of 4 clips most samples. A clamp takes power from
a weaker path that adds to the main one, and on a cell whose amplitude varies
from chip to chip it turns the cell's carrier estimate toward the word in
use. How much coarser a run is depends on what its result is used for.

The preamble run gives the carrier check its centre and strongest cells
(Carrier check in the channel control guide), so it takes three extra bits,
which put the clamp at about 2.5 times the rms. With two extra bits the clamp
shrank the estimates of the two-path cells at M = 128 that
``dv/model/handoff_cell.py`` traced by a third to a half toward the word in
use, 0.65 to 1 bin from the carrier, and in the model's noise draws one more
bit removed the shrink. The preamble run also serves the path search, because
its candidates get fingers and can take the main role. Its shift is chosen for
the carrier word, which the report carries and which must lie within half a
bin, while the symbol-anchored runs that follow search the same paths at the
finer scale. Note that the preamble run keeps the third bit when no carrier
check reads it, for example with N of at least 2P.

Every other path run (the symbol-anchored runs, the fade check's runs and the
REACQ runs) judges only energies and delays. These runs take two extra bits,
which put the clamp at about 1.2 times the rms. A third bit made two fade
returns erase past their allowance (``top_fade_sweep_lock_113``, where the run
after the return named the path half a chip off, and
``top_fade_flank_short_lock_early_159``), and it changed the cells of a weaker
path little. In 12 runs of ``python3 dv/model/path_stats.py --pulse rc --sf 4
--snr 12`` with a second path 17 chips behind at half amplitude, its cell over
the mean cell averaged 1.620 (lowest 1.555) with ``--in-shift 6`` against
1.663 (1.611) with 7. At 0.3 of the main amplitude and 31 chips (``--delay 31
--gain 0.3``, as in ``top_paths_sf4_behind31_weak_dbpsk``) it averaged 1.340
(1.271) against 1.310 (1.236), so the path passed T\ :sub:`p` = 1.422 in 1 of
the 12 runs against none. At SF 64, 0 dB and half amplitude (``--sf 64 --snr 0
--delay 17``) it averaged 6.746 (5.290) against 6.785 (6.497). No cell more
than 1.5 chips from both paths passed in any of these runs.

The first dwells of a run that starts less than 2M samples after its
acceptance still hold some samples at the finer scale, and so does the first
search after a path run that is not timed.

With one symbol a dwell, the first L chips are live and the rest are masked.
A path run of K > 1 dwells re-anchors every dwell. While dwell d runs, the
engine skips chips of ``GEN_ACQ`` up to the first symbol boundary that lies an
even number of chips, and at least max(N/2, M/8) chips, after the boundary of
dwell d, and loads the next reference from there. The engine counts these
boundaries in steps of SF chips from the one it took the run on and does not
read ``chip_in_sym`` again. A symbol phase command that moves the flags of
``GEN_ACQ`` during the run therefore leaves the run on the symbols it was taken
on, and the run finishes. The masked chips behind the
live ones are shifted in eight a cycle, so the load takes about L/2 + M/8
cycles. Dwell d+1 starts 2A samples after dwell d, A being the chip distance
between the two boundaries, plus the slip move. For an even SF, A is the
smallest multiple of SF of at least max(N/2, M/8), for an odd SF the smallest
even multiple. Every dwell then tests the same delays, and the evaluations
between two dwells are not accumulated. The cells of the K dwells add up
noncoherently, one symbol each.

Channel control chooses K and the threshold from the number of symbols a run
adds (Symbols of a path run, in the channel control guide).

Accumulation
------------

Offset o lives in bank o[2:0] at address o[10:3], one 256-bit word per offset
with bin k in bits 16k+15:16k. Each step reads the word of its own offset and
writes the word it read three steps earlier, which is always in another bank
because N is a multiple of 8. The sum is saturated at 65,535. The first dwell of
a run writes the energy without reading, and the last dwell reads without
writing, so no bank is searched after a run and the next run can follow the
last dwell at once. A read can never need a write that
is still pending, because the three pending words belong to the three previous
offsets and N is at least 64. The engine therefore has no forwarding path and
``a_no_pending_read`` checks the claim.

Results
-------

During the last dwell each final word passes once through the maximum over the
bins, the peak list, the noise sum and the capture units. Each unit takes the
setup of its run with offset 0, and after offset N-1 it copies its result to
a result register and starts empty, so the last dwell of the next run can
follow at once.

.. list-table::
   :header-rows: 1

   * - Result
     - Rule
   * - Best bin of an offset
     - The largest of the 16 bins, the lower bin on a tie. Bin 0 alone in path
       mode.
   * - Peak list
     - Eight entries sorted by energy, the earlier offset ahead on a tie. The
       offsets stream past in rising order. Each entry covers a run of
       consecutive offsets of equal energy, and a new offset with the energy
       of an entry whose run ends on the offset before it joins that run. The
       entry then names the centre of its run, the lower of the two middle
       offsets when the run is even. Any other new offset is dropped when a
       listed entry whose run ends at most two offsets before it ranks at
       least as high. Otherwise that entry leaves, and the new offset is
       inserted by rank when it beats the last entry or the list has room.
       Offsets do not wrap.
   * - Flat flag of an entry
     - Set when 32 times the entry's energy is below 3 times the sum of the
       16 bins of the offset that started its run, that is, when the entry is
       less than 1.5 times the mean bin of its offset. Computed in every mode
       and low in every capture.
   * - Neighbours of an entry
     - ``energy_below`` and ``energy_above``, the energies of bins b - 1 and
       b + 1 modulo 16 at the offset that started the entry's run (for a
       capture, at the captured offset), with b the entry's bin. Both are 0
       in path mode. Channel control uses them for the carrier word of the
       hand-off.
   * - Noise sum
     - Sum of all N x 16 final cells, 32 bits
   * - Capture (verify mode)
     - For every candidate in ``verify_mask``, the largest cell with offset
       within one of ``verify_location.offset`` and bin within one of
       ``verify_location.bin`` modulo 16. On a tie the earlier offset wins,
       then the lower bin number. Offsets outside 0..N-1 do not exist.
   * - Centre cell (run with ``whole`` set)
     - The largest cell of all 16 bins with offset N/2 - 1, N/2 or N/2 + 1,
       the earlier offset and then the lower bin on a tie, with its
       neighbours and its flat flag by the rules above. Channel control
       checks the hand-off's carrier word against it.
   * - Strongest cell (run with ``whole`` set)
     - The largest cell of all 16 bins over all N offsets, by the same rules
       as the centre cell. Channel control adds its carrier estimate where it
       lies on another path than the centre cell.

.. list-table::
   :header-rows: 1

   * - Field of ``o_result``
     - Content
   * - ``done``
     - One-cycle pulse per finished run or round, none after an abort or for
       a round cut by a queued verify
   * - ``mode``
     - Run mode of the command
   * - ``peak[i]``
     - Search and path runs: peak list entry i with its flat flag. Verify
       runs: capture of candidate i, with ``valid`` low for a candidate not in
       the mask or with no offset in the window.
   * - ``centre``
     - Centre cell of a run with ``whole`` set, ``valid`` low for any other
       run
   * - ``strongest``
     - Strongest cell of a run with ``whole`` set, ``valid`` low for any
       other run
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

These are checked by assertions in ``snf_acq`` when a run starts from idle.
The register legality check refuses a set whose ``CODE_PERIOD``, ``IN_SHIFT``
or ``SLIP`` lies outside them (rules 2, 17 and 18).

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
   * - ``i_cmd.stream``
     - Search runs only
   * - ``i_cmd.whole``
     - Path runs of one dwell only
   * - ``i_cmd.start_index``
     - At least the start latency after the acceptance index
   * - ``acq_slip``
     - Magnitude below 2^24
   * - ``code_period``
     - At least 2
   * - ``acq_in_shift``
     - 0 to 11
   * - ``sf``
     - At least 1 in path mode
   * - ``GEN_ACQ``
     - On a symbol boundary when a path run without ``whole`` is taken

Assertions
----------

Each module ends with concurrent assertions, which are not compiled under
``SYNTHESIS``.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_queue_kept``, ``a_one_result``, ``a_result_expected``
     - A queued command is never dropped at the end of a run, a run never ends
       while the result before it is pending, and every result belongs to a
       finished run
   * - ``a_done_known``
     - No X on ``o_result`` while ``done`` is high
   * - ``a_lag_limit``, ``a_reference_in_time``, ``a_timed_in_time``,
       ``a_gap_in_time``
     - The filter is at most one evaluation behind, the first reference is in
       place before the first dwell (a warning for a timed start), and every
       path dwell starts on time
   * - ``a_path_returns``
     - A path run gives its result within its timed lead + 2,688 + K (2
       max(N/2, M/8) + 4 SF + 1) samples of being taken
   * - ``a_generator_still``
     - ``GEN_ACQ`` stays where the last request left it during a run
   * - ``a_fresh_first_dwell``
     - The first dwell of a run finds 2M samples from after reset in the delay
       line
   * - ``a_queue_legal``, ``a_queue_config``, ``a_stream_periodic``,
       ``a_path_boundary``, ``a_whole_single``
     - Rules of the command queue, streams and path runs
   * - ``a_window_legal``, ``a_segments_legal``, ``a_dwells_legal``,
       ``a_slip_legal``, ``a_period_legal``, ``a_path_symbol``,
       ``a_mode_legal``, ``a_in_shift_legal``
     - Configuration rules above
   * - ``a_one_access``, ``a_no_pending_read``
     - One access per bank and cycle, and no read of an offset with a pending
       write
   * - ``a_no_overlap``, ``a_swap_ready``, ``a_no_stray_chips``,
       ``a_pending_range``, ``a_live_load``, ``a_anchor_live``,
       ``a_anchor_reach``, ``a_slot_legal``
     - Reference operations only on a complete shadow copy, no chips without a
       request, reference port latency within range, a symbol boundary found
       less than max(N/2, M/8) + 2 SF chips after the last one, a symbol slot
       inside its segment
   * - ``a_twiddle_range``, ``a_energy_known``
     - Twiddle outputs fit stage B, no X on the energies
   * - ``a_list_ordered``, ``a_offsets_rise``
     - The peak list stays sorted with entries more than two offsets apart, and
       offsets reach it in rising order

Verification
------------

The testbench ``dv/unit/tb_acq.sv`` runs ``snf_acq`` alone with a model of the
reference port that holds the chip sequence, answers ``o_ref_req`` with two
chips after a programmable latency and shows its next phase and chip-in-symbol
count on ``i_ref_code``. It makes its own stimulus: random code chips at two
samples per chip with a chip-rate offset, a carrier offset, optional DBPSK data
per symbol, an optional second path, Gaussian noise and 12-bit quantization,
placed so that the signal falls on a chosen offset of a chosen round. Chips are
square by default. A centred chip peaks on one sample and ramps linearly to its
neighbours, so that only one offset sees the whole chip. Samples can arrive in
every cycle, in every second cycle or with random gaps. It plays
channel control in four scenarios: runs from idle (``runs``), a streamed
search with an optional verify queued behind the round that found the signal
(``stream``), a search followed by an abort and a timed verify that
reloads its reference (``reload``), and a search presented in the first cycle
after a reset that follows a strong signal (``reset``). In the last scenario
only noise arrives after the reset, the samples are numbered from 0 again and
both files restart, so the checker has no sample from before the reset and
reports an error for a dwell that would need one.

It writes ``acq_stim.txt`` and ``acq_rtl.txt`` in the test folder for
``python3 dv/model/check_acq.py {dir}``, which checks the dwell starts and
reference phases of every run against the takeover and path anchoring rules,
and compares the FFT of every evaluation, the final cells, the peak list, the
noise sum and the captures of every result bit for bit with the fixed-point
model. The FFT lines come from the FFT output of ``snf_acq``, the cells from
the final words of the accumulator, and the peak lines from the result
register of ``snf_acq_peaks``. The bench also writes the requantization shift
the filter applies whenever it changes, with the index of the first sample
it applies to. The checker requires every shift to follow the rule of Samples
and offsets, with the path shift present once a path run has run, and it
requantizes every sample with its own shift.
In a path run with one symbol in every segment, the checker takes the peak
list and the noise sum from the mean of the bins.

The testbench checks on its own the start latency, where every run begins, the
spacing and reference of every dwell against its own slip integral and the
rules above, every ``o_result`` field, the peak list with its flat flags,
noise sum and captures against the final cells, that the signal (and a second path) is found at its
offset and bin, and that ``done`` pulses once per result and never after an
abort. The tests are listed in ``dv/unit/acq.tests`` and run with
``python3 dv/run_tests.py -k acq_``. Each takes under five seconds with its
checker.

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
   * - ``acq_abort``
     - A run aborted during its second dwell with a three-cycle reference
       latency, then a full run
   * - ``acq_stream_p127``, ``acq_stream_long``
     - Streamed rounds back to back, P = 127 (two rounds per period) and
       P = 4,095, the signal found in round 1 and round 3
   * - ``acq_stream_verify``, ``acq_stream_verify_k1``
     - A verify queued while the next round runs, K = 2 (the round is cut) and
       K = 1 (the takeover falls on the round's end)
   * - ``acq_stream_place``, ``acq_stream_place_half``
     - Streamed rounds of one dwell with centred chips and no noise, at one
       sample per cycle and one per two cycles. The strongest cell must lie on
       exactly the offset where the hypothesis rule puts the chip r[M-1], and
       dwell_start + o must be the sample on which that chip is centred.
   * - ``acq_stream_saturated``, ``acq_stream_saturated_half``
     - The same with ``acq_mag_shift`` = 0, so the chip's own cell and both
       neighbours saturate. The first entry must name the centre of the
       saturated run, which is the sample on which the chip is centred.
   * - ``acq_stream_n64``
     - N = 64, M = 128, K = 1, P = 31 at one sample per cycle, with a queued
       verify
   * - ``acq_verify_reload``
     - A verify that reloads its reference after an abort, timed so that
       every candidate keeps its offset
   * - ``acq_path``, ``acq_path_sf``, ``acq_path_sf_odd``
     - Path mode, ``sf`` = M = 64 and ``sf`` = 64 below M = 256 with one
       symbol in every segment, and odd ``sf`` = 99 with one symbol a dwell
   * - ``acq_path_sf4``, ``acq_path_sf16``, ``acq_path_sf64``,
       ``acq_path_sf1000``
     - Timed path runs on DBPSK data at SF 4 (64 dwells), 16 and 64 with one
       symbol in every segment and at SF 1,000, second path 3, 17, 31 and 17
       chips after the main path
   * - ``acq_path_whole``
     - A timed preamble run (``whole`` = 1) of one dwell at SF 4 on
       unmodulated symbols, M = 256, second path at half amplitude 17 chips
       after the main path, checked bit-exactly against the model with all M
       chips live. The centre and strongest cells are checked against the
       bench's own search of the final cells, and every other run must leave
       them invalid.
   * - ``acq_path_sf12_frame_move``, ``acq_path_sf24_frame_move``
     - Timed path runs of 8 dwells at SF 12 and 24 in which the bench moves
       ``chip_in_sym`` of ``GEN_ACQ`` by 5 and -17 chips at dwell 1 and 3, as a
       symbol phase command does. Every dwell must keep the spacing of the
       anchoring rule from the boundary the run was taken on.
   * - ``acq_path_minus32``, ``acq_path_plus32``
     - Second path exactly 32 chips before and after the main path
   * - ``acq_reset_m1024``, ``acq_reset_m128``
     - A search presented in the first cycle after a reset, with the delay line
       full of the signal before it and noise only after it, at M = 1,024 and
       M = 128. The command must be taken by 2M - 576 samples after reset (at
       once for M = 128), the first dwell must reach no sample from before the
       reset, and the strongest cell must stay below 20 times the mean cell.
       Without the wait for the fill, the first dwell at M = 1,024 reaches
       1,470 samples back into the signal before the reset.

Limitations
-----------

- A cell saturates at 65,535, and a strong path saturates its own offset and
  the offsets half a chip either side. The peak list names the centre of the
  saturated run, which is the chip centre when the run is symmetric about it.
  A run that saturates unevenly (a path between two samples, or a second
  path close by) can be named one sample away from the chip centre. With the
  reset values of ``IN_SHIFT`` and ``MAG_SHIFT`` and M = 1,024, the detecting
  cell is saturated in every burst of ``top_ber_short`` (chip SNR 1.67 dB).
  ``acq_stream_saturated`` shows the centred case.
- A verify queued behind a search refers to the round before the running one.
  The engine cannot tell whether the offsets you give belong to that round.
- Offsets near the start of a window cannot be verified from idle when the
  gap G between two runs is larger than their offset. Queue the verify instead.
- A path run at an SF other than 4, 8, 16, 32 or 64, or one that does not
  divide N/2, correlates one symbol a dwell, so at small SF most of its
  samples correlate nothing. At SF 5, for example, a dwell sees only five
  chips.
- With one symbol in every segment, the mean over the bins is rounded down
  once per run, after the bin energies have been rounded to 2\ :sup:`m` in
  every dwell as in every mode. In ``top_path_sf4_d17`` and
  ``top_path_sf4_d31`` the mean cell of a 32-dwell run was 310 to 350, about
  10 a dwell.
- The extra bits of the path runs (three for the preamble run, two for the
  others) are fixed choices for the reset AGC target. A lower target leaves
  path runs with fewer levels, and no register changes the extra shift.
- A verify queued behind a search needs a reference port latency of at most
  three cycles, because its extra N/2 chips must arrive within the last
  N/4 + 4 offsets of the dwell (``a_swap_ready``). Other uses accept up to 16.
  At N = 64 and one sample per cycle the queue is open from the round's result
  to offset 43 only, so channel control has about 18 cycles to decide.
- Only the elaboration check of Yosys has been run on the unit. No synthesis
  or timing figure exists for it.
