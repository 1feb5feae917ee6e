Burst framing (snf_burst)
=========================

Burst framing turns the symbol stream of one burst into data for the output
unit. A burst starts at the hand-off of channel control. The unit then
compares the decisions of the 16 symbol timing hypotheses with the unique
word, picks the hypothesis whose correlation is largest near the first match
that the hypothesis on the symbol boundary confirms (or one with fewer errors
in the symbol after), passes exactly ``data_symbols`` soft symbols to the
output unit and closes the burst with a report of five 64-bit words. On the
way it measures the time stamp, code phase and fine timing of data symbol 0,
the carrier word at the end of the unique word, the erasures, the fingers that
contributed and an SNR estimate.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_burst``
     - Burst sequence, unique-word choice, data path, end events, report
   * - ``snf_burst_uw``
     - Sliding windows of the last 64 soft decisions of every hypothesis in
       four ``snf_ram_1r1w`` of 16 x 192 bits, error count, correlation and
       energy trees
   * - ``snf_burst_stamp``
     - Frame tracking of the main finger, chip period measurement, time
       stamp, fine timing and code phase of data symbol 0
   * - ``snf_burst_snr``
     - Signal and noise sums, SNR as a difference of logarithms
   * - ``snf_burst_log2``
     - Base-2 logarithm by leading one and a 256-entry fraction table

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Use
   * - ``i_cfg``, ``i_ctrl``
     - in
     - ``cfg_t``, ``ctrl_t``
     - Burst fields of the configuration, ``ctrl.enable``
   * - ``i_index``
     - in
     - 48 bits
     - Input sample count, whose wraps give the upper 16 bits of the time
       stamp
   * - ``i_state``
     - in
     - ``channel_state_e``
     - Channel state, a burst is aborted when the channel leaves HANDOFF,
       TRACK and REACQ, and REACQ stops the records of the chip period and
       returns the time stamp to an earlier frame
   * - ``i_stamp_hold``
     - in
     - 1 bit
     - ``o_stamp_hold`` of channel control, which acts on the time stamp as
       REACQ does
   * - ``i_dwell_event``
     - in
     - ``dwell_event_t``
     - ``handoff`` starts a burst, ``reacq_timeout`` truncates it
   * - ``i_hyp``
     - in
     - ``hyp_decision_t``
     - Hypothesis decisions, at most one per cycle
   * - ``i_data``
     - in
     - ``data_decision_t``
     - Data decisions in order of ``sym_index``
   * - ``i_finger_status``, ``i_main_finger``
     - in
     - ``finger_status_t`` x 4, 2 bits
     - Chips and lock count of the main finger, chips and lock of the others
   * - ``i_freq``
     - in
     - 32 bits
     - Carrier word
   * - ``o_timing_cmd``
     - out
     - ``timing_cmd_t``
     - ``burst_start``, ``uw_found`` with ``hyp`` and ``data_start``,
       ``burst_end``
   * - ``o_event``
     - out
     - ``burst_event_t``
     - One-cycle events and the ``in_burst`` and ``ending`` levels
   * - ``o_open``
     - out
     - ``burst_open_t``
     - Opening of the burst with its sequence number
   * - ``o_soft``
     - out
     - ``soft_symbol_t``
     - Data symbols
   * - ``o_report``
     - out
     - ``report_word_t``
     - Report words
   * - ``o_seq``
     - out
     - 32 bits
     - Sequence number of the latest burst, 0 before the first one
   * - ``i_out_status``
     - in
     - ``out_status_t``
     - Overflow flag and delivered count of the output unit

Burst sequence
--------------

A ``handoff`` pulse of channel control in cycle t starts a burst. In cycle
t + 1 the unit pulses ``o_open`` with the sequence number,
``timing_cmd.burst_start`` and ``o_event.start``, and raises ``in_burst``.
Sequence numbers count burst starts from 0 after reset. ``in_burst`` stays
high up to the cycle before the end event and is low from the end event on.
Every burst ends with exactly one of ``uw_miss``, ``complete``, ``truncated``
and ``aborted``, together with ``timing_cmd.burst_end``, and its five report
words follow in five consecutive cycles, ``last`` on the fifth. After a
unique-word miss, a cut or an abort they start in the cycle after the end
event. After a burst that passed all its data symbols they start once the SNR
and the time stamp are ready (see Data).
Channel control must not hand off again before the last report word, which
its search time guarantees.

Unique word
-----------

Every hypothesis decision is shifted into the window of its hypothesis. The
hard decision of a soft value is its sign bit: 1 for a negative value, 0
otherwise. Window position j holds the decision j symbols back, and the
expected bits for the last ``uw_len`` symbols come from ``uw_pattern``
(DBPSK: bit i of the pattern for unique-word symbol i; DQPSK: bits 2i and 2i +
1 for the first and second decision of symbol i). For each decision the unit
forms

* errors = number of hard decisions that differ from the expected bits, over
  ``uw_len`` symbols, both decisions per symbol in DQPSK,
* correlation = sum over the same decisions of the soft value, negated where
  the expected bit is 1,
* energy = sum over the same decisions of the magnitude of the soft value.

A decision matches when errors <= ``uw_max_err`` and its ``sym_index`` is at
least ``uw_len``, so the window holds symbols of this burst only. The first
decision of a hypothesis carries ``sym_index`` 1, because the symbol unit
forms it from symbols 0 and 1. The verdict of a decision is ready 6 cycles
after the cycle in which the decision arrives, because the correlator adds two
levels of its tree in each stage. Decisions are only taken while
the unit waits for the unique word.

With N = min(16, SF) hypotheses, the unit judges the first match together
with the verdicts of the next N - 1 hypothesis completions, matching or not,
whatever their hypothesis index and symbol count. This window covers one
symbol of every hypothesis. The verdict with the largest energy in the window
is its peak (the first of equal energies), and its best match is the one with
the largest correlation (the earlier of equal correlations). The distance of
two hypotheses h and g is circular over the N in use, min(\|h - g\|, N - \|h -
g\|), because hypothesis 0 of one symbol follows hypothesis N - 1 of the
symbol before. A window is dropped at its last verdict when its best match
lies more than three hypotheses from the peak and the peak is not a match
itself. At SF 4 no hypothesis is that far, so no window is dropped. The next match then opens a new window. Otherwise the best match is
chosen.

The peak is the hypothesis on the symbol boundary, because a hypothesis off
the boundary integrates part of the neighbouring symbol and its soft values
shrink next to every phase change. A hypothesis near half a symbol off
decides those symbols from noise, so it can match the word one or more
symbols before its place with the errors that ``uw_max_err`` allows. At that
time the hypotheses on the boundary decide the word's shift, which does not
match when it differs from the word in more than ``uw_max_err`` bits, so the
window is dropped and the word is taken at its place. At a low SNR the peak can miss the word by a few weak decisions
while the hypothesis beside it matches, and that match is taken as before.
The rule adds no latency and applies to bursts of any length.

When every match of a window that is taken has at least one error and
``data_symbols`` is 2 or more, the unit goes on to compare the next N
completions, the following symbol of every hypothesis. A match there replaces
the choice only when it has fewer errors than every match of the window. Of
such matches the one with the fewest errors is chosen, then the one with the
largest correlation, then the earlier one. A later match with no fewer errors
can be the word's own shift into the data, so it never replaces the choice. A
match without errors ends the choice after the window. With one data symbol
the choice also ends there, which keeps ``uw_found`` within the guard time of
the interface specification.

In the cycle after the last verdict compared, ``timing_cmd.uw_found`` carries
the chosen hypothesis and ``data_start`` = its ``sym_index`` + 1, and
``o_event.uw_found`` pulses. The frequency estimate of the report is
``i_freq`` in the cycle of the chosen verdict.

A change of main finger while the unit waits for the unique word does not
disturb the search. The symbol unit keeps the ``sym_index`` of every hypothesis
on the code's symbol frame and gives each index of a hypothesis exactly once
across the change (symbol unit guide, Timing hypotheses), so the windows, a
pending match and the choice carry on, and a word that has already begun is
compared whole.

The unique-word timeout counts the symbol starts of the main finger
(``chip_valid`` with ``sym_start``) from the start of the burst. When the count
reaches ``uw_timeout`` while no window is open, the burst ends with
``uw_miss``. The end event comes 15 cycles after the cycle whose finger status
shows that symbol start. A miss report has status ``STATUS_UW_MISS``, no data
and zero measurement fields.

Data
----

After ``uw_found`` the data decisions with ``sym_index`` 0 to ``data_symbols``
- 1 are passed on in the cycle after they arrive as ``soft_symbol_t`` with
``pair`` = ``dqpsk``, ``soft1`` = 0 in DBPSK, and ``last`` on the final one.
Later decisions are ignored. For each data symbol passed the unit adds
``erasure`` to the erasure count when ``i_out_status.overflow`` is low in that
cycle, ORs ``fingers`` into the finger mask and adds to the SNR sums.

Once the last data symbol has passed, the unit waits until the main finger
and every other finger in lock has shown the last chip of the last data
symbol, or a chip of a later symbol, in the new frame. The end event follows
once that wait is over and at least 2 cycles have passed since the last data
symbol, which lets the output unit count it. The SNR and the time stamp
calculation (see Time stamp) run on after the end event, and the report words
follow once both are ready, so neither holds up the end event. The wait for
the time stamp is limited to 120 cycles after the end event, and it is
skipped when the stamp has not seen the new frame. When every finger has
passed its last chip, the end event comes 3 cycles after the cycle in which
the last data decision arrives, and the first report word 15 cycles after it
when the time stamp is ready by then. When the last chip comes later, the end
event comes 1 cycle after the cycle whose finger status shows it. The first
report word follows at least 2 cycles after the end event, and 2 cycles after
the cycle in which the time stamp becomes ready when that is later.

``ending`` rises 2 cycles after the cycle whose finger status shows the main
finger, or another finger that the end waits for, at the last chip of the
last data symbol or later, with the flags counted as above. It falls with
``in_burst`` at the end event. Channel control ignores a loss of lock while
``ending`` is high (channel control guide, Lock loss and reacquisition).

The wait for the last chip is needed because a data symbol that the symbol
unit takes from its product buffer before the chips carry the new frame ends
on the boundary of a timing hypothesis, which can lie before the aligned one.
Without the wait, a burst
of a few data symbols could end while its last symbol is still on the air,
and the search that follows could hand off on the rest of it. The flags of a
finger count from its first chip after ``uw_found`` whose ``sym_index``
differs from that of its previous chip by other than 0 or 1, which a timing
step never gives. A frame that moves the index by less is found in other ways.
The main finger's flags also count from its first chip of the new frame that
the time stamp sees, or 1,024 cycles after the last data symbol when the stamp
sees none. Another finger can deliver chips with the old flags for up to 28
cycles after the alignment, so its flags also count 32 cycles after the main
finger's. A finger that has not passed
the end when the main finger is 64 chips past it (twice the largest
``PATH.WINDOW``) is not waited for. Nor is a finger other than the main one
while it is out of lock, because it follows no path, or before it has
delivered a chip since it became active, because a finger that still waits
for the start index of its assignment has no chip of the burst to pass.

End of a burst
--------------

A burst waiting for its unique word or passing data is truncated by
``i_dwell_event.reacq_timeout`` and aborted when ``ctrl.enable`` is low or the
channel leaves HANDOFF, TRACK and REACQ. The end event comes 14 cycles after
the cycle in which the cause is seen.

.. list-table::
   :header-rows: 1

   * - Cause
     - End event
     - Status
     - Truncation
   * - Every data symbol passed, no overflow
     - ``complete``
     - ``STATUS_COMPLETE``
     - ``TRUNC_NONE``
   * - Every data symbol passed, ``i_out_status.overflow`` set at the end
     - ``truncated``
     - ``STATUS_TRUNCATED``
     - ``TRUNC_OVERFLOW``
   * - No unique word before the timeout
     - ``uw_miss``
     - ``STATUS_UW_MISS``
     - ``TRUNC_NONE``
   * - ``reacq_timeout``
     - ``truncated``
     - ``STATUS_TRUNCATED``
     - ``TRUNC_REACQ``
   * - ``ctrl.enable`` low or channel lost
     - ``aborted``
     - ``STATUS_TRUNCATED``
     - ``TRUNC_ABORT``

An abort or a reacquisition timeout takes precedence over an overflow of the
same burst.

Report
------

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - W0
     - 31:0
     - Sequence number
   * -
     - 39:32, 47:40
     - Status and truncation code
   * -
     - 51:48
     - OR of ``fingers`` over the data symbols passed
   * - W1
     - 31:0
     - ``i_out_status.delivered`` at the end event
   * -
     - 63:32
     - Erasure count
   * - W2
     - 63:0
     - Time stamp, 0 when it could not be formed
   * - W3
     - 31:0
     - Frequency estimate, 0 without a unique word
   * -
     - 55:32, 61:56
     - Code phase and fine timing of data symbol 0, 0 without a time stamp
   * - W4
     - 15:0
     - SNR estimate

All other bits are 0.

Time stamp
----------

The time of a main-finger chip is T = 64 x ``chip_index`` - 2 x ``fine`` in
1/64 of a frontend sample, because ``fine`` counts 1/64 chip. From
``uw_found`` on, the unit follows the chips of the main finger. The first chip
whose (``sym_index``, ``chip_in_sym``) is not the successor of the previous
chip belongs to the data frame that the symbol unit has set. The unit takes
that chip, and after it every chip with the finger's ``sym_start`` flag and
every chip that is not the successor of the previous one, up to the start of
the last data symbol, all with a ``sym_index`` from 0 to ``data_symbols`` - 1.
The flag also marks a symbol whose chip 0 a timing step skipped (finger
guide, Correlators), and ``chip_in_sym`` is then 1.

The first chip taken is the base B of every calculation, and the first chip
taken after a change of main finger is a new base. Only the frame of a later
chip is used, not its time. The timing steps of the symbol unit and the move
of its boundary bank, which comes before the start of the last data symbol,
shift the frame by whole chips against the chips that the finger delivers,
while the finger's own timing can move with the path, for example by chips
in a reacquisition gap. For a chip Y with m = ``sym_index`` and c =
``chip_in_sym``, taken n chips of the finger after B (every ``chip_valid``
counts), data symbol 0 lies q = m x SF + c - n chips before B in the frame
as it is tracked at Y. q is negative when the frame puts data symbol 0 after
B. The latest chip taken therefore carries the frame as it is tracked at the
last data symbol, and the result does not depend on where the unique-word
hypothesis put the first frame or on a move of the path after B. A chip with
m negative (bit 19 set) or with m of 2\ :sup:`23 - floor(log2 SF)` or more is
not taken, which keeps \|q\| below 2\ :sup:`24`.

The chip period comes from the main finger itself. The unit counts its chips
from the start of the burst on and records T at the first chip counted and at
the chip 2\ :sup:`e` chips after it, for e = 6 to 23. With the latest record, Δ is the
period over 2\ :sup:`16` chips, (T\ :sub:`e` - T\ :sub:`first`) x
2\ :sup:`16-e` rounded down, limited to 2\ :sup:`24` - 1. Before the first
record, Δ = 2\ :sup:`23` (2 samples per chip). A change of main finger
restarts the count. The count stops for the rest of the burst when the channel
enters REACQ or raises ``i_stamp_hold``, because the finger's timing can move in the gap and a record
across it would not give the period. The baseline starts at the hand-off and
spans the preamble and the unique word, so a record is ready by the first chip
taken, and its error stays small against the distance q over which it is used.
This matters when the burst ends within 64 chips of ``uw_found``, as when the
frame is set after its only data symbol or the burst is aborted just after
the unique word, because q can then be a symbol or more. Then

* T\ :sub:`0` = T\ :sub:`B` - floor(q x Δ / 2\ :sup:`16`), with the product
  of \|q\| rounded down and then given the sign of q,
* s = floor((T\ :sub:`0` + 32) / 64), the nearest sample,
* time stamp = s - ``RRC_DELAY`` + 2\ :sup:`48` w, the input sample count
  at the centre of data symbol 0's first chip, in 64 bits (w below),
* fine timing = floor((64 s - T\ :sub:`0` + 1) / 2), a signed value from -15
  to 16 in 1/64 chip, so that the chip centre lies at the time stamp less the
  fine timing divided by 32 whichever way the stamp was rounded,
* code phase = (``code_phase`` of B - q) mod P.

The sample counts inside the block (``i_index`` and ``chip_index``) have 48
bits and wrap after 2\ :sup:`48` samples. The unit counts the wraps of
``i_index`` in 16 bits from reset, so the time stamp is a 64-bit count that
does not wrap in service. A chip lies far less than a quarter of the count
behind ``i_index``, so when the top two bits of its ``chip_index`` are 11
while those of ``i_index`` are 00, the chip was received before the latest
wrap. w is the wrap count of chip B, less 1 when the arithmetic from
T\ :sub:`B` to the stamp passes below 0 in 48 bits, and plus 1 when it passes
2\ :sup:`48`.

Δ is read when a calculation starts its multiplication. A chip taken is
computed in full: m x SF by shift and add over the bits of m up to its highest
set bit, then q x Δ and q mod P side by side over 24 cycles. Its result is
ready 35 + k cycles after the cycle in which its status arrives when no other
calculation runs, with k the number of bits of m and at least 1 (36 to 54
cycles). Only the latest chip
waiting is kept. Each new record of the chip period makes the unit compute the
latest chip taken again, unless that chip is the start of the last data symbol
on chip 0. This matters when the symbol unit sets the frame late, inside the
last data symbol. The first chip of the new frame is then the only chip taken,
it can arrive before the first record, and q can be tens of thousands of
chips.

A full calculation leaves q x Δ and q mod P for the start of the last data
symbol, so that the end of a burst is not held up. They hold for it when no
chip that changes q (a new base or a chip that is not the successor of the
previous one) has come since that calculation started, and when the
calculation did not start in REACQ, where the steps of the frame are not
counted. A new record of Δ
makes the unit compute the latest chip again, which renews them. When the start of the last data symbol on chip 0 arrives, the unit
drops any other calculation, and with such a result only the last steps
remain, so its result is ready 10 cycles after its status. Otherwise, and for
a start of the last data symbol on chip 1, it is computed in full.

The report carries the latest result. After a cut, an abort or a unique-word
miss it is held from the decision to end the burst to the last report word.
After a complete burst a calculation that is running or waiting still
finishes after the end event, and the result is then held to the last report
word. A complete burst therefore reports the frame at
the start of its last data symbol, and a truncated burst the latest frame that
was computed before the cut.

The unit also keeps the latest frame that it took while the main finger held
its path, that is while the finger was active and locked with a
``lock_count`` of at least ``lock_max``, as channel control defines it. When
the channel enters REACQ or raises ``i_stamp_hold``, the unit returns to
that frame and computes it again, and while either lasts it takes no chip
other than the first chip of a new frame.
After a fade the symbol timing can step on noise while the lock count runs
down, before the channel enters REACQ, and a burst truncated by
``reacq_timeout`` would otherwise report that step. After the gap the unit
takes chips again, so a burst whose path comes back reports the frame as
tracked at its last data symbol. When the main finger never held its path
since the base, the unit keeps its latest frame at the gap.

SNR estimate
------------

Over the data symbols passed, the unit sums S = sum of ``mag`` and N = sum of
``mag`` x \|``phase_error``\|, exactly, in 48 bits each. With L(0) = 0 and,
for x > 0, e the position of the leading one of x and f the 8 bits below it
(the bits below bit 0 read as zeros)::

    L(x) = 256 * e + F[f]
    F[f] = round(256 * log2(1 + f / 256))
    SNR  = L(S) - L(N)

so W4 holds log2(S / N) in 1/256 units as a signed 16-bit value. The table F
is built at elaboration from integer arithmetic and matches the real-valued
formula for all 256 entries.

When ``phase_error`` is the deviation of a differential phase (4,096 units per
turn) from its decision point, the signal amplitude is constant and the noise
is white and Gaussian, the mean of \|``phase_error``\| is (4096/2π) x
(2/√π) x σ/A at high SNR. Es/N0 then follows from the estimate as::

    Es/N0 [dB] = 0.02352 * SNR + 54.32

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``dqpsk``, ``sf``, ``code_period``
     - Modulation, choice window, frame tracking and code phase
   * - ``uw_len``, ``uw_max_err``, ``uw_pattern``
     - Unique word, 1 to 64 symbols
   * - ``uw_timeout``
     - Timeout in main-finger symbols
   * - ``lock_max``
     - Lock count at which the main finger holds its path
   * - ``data_symbols``
     - Data symbols per burst, at least 1, and whether the choice can go on
       to the next symbol

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_state_legal``
     - Legal state
   * - ``a_start_when_closed``, ``a_end_once``
     - No start while a burst is open, and exactly one end event, only while
       a burst is open
   * - ``a_handoff_idle``
     - No hand-off before the last report word of the previous burst
   * - ``a_report_contiguous``, ``a_report_after_end``
     - Five report words in consecutive cycles, starting at most 128 cycles
       after the end event
   * - ``a_data_count``, ``a_last_once``
     - Never more than ``data_symbols`` data symbols, ``last`` on the final
       one
   * - ``a_data_in_order``
     - Data decisions arrive with ``sym_index`` equal to their count
   * - ``a_uw_len_legal``
     - ``uw_len`` of 1 to 64 while decisions arrive
   * - ``a_logs_together``
     - Both logarithms of the SNR are ready together

Verification
------------

``dv/unit/tb_burst.sv`` drives ``snf_burst`` with a model of one burst: the
main finger takes a chip every two samples (or at a set period in 1/64
sample), the physical symbols are a random preamble, the unique word and
random data, and every hypothesis decision is the sign of the physical symbol
it mostly covers, weighted by its distance from the true boundary. After
``uw_found`` the model applies the new symbol frame to the finger's chips and
emits the data decisions. The finger stays active and locked for the whole
burst. The bench computes the unique-word choice, the soft
symbols, every report field and the SNR on its own and compares them with the
unit. The tests (``make test K=burst_``) check every latency in this section
except the 1,024-cycle bound of the frame wait, the 120-cycle bound of the
wait for the time stamp and the 64-chip bound of the wait for the other
fingers, which no test reaches. Every complete
burst must end after the finger has passed the last chip of its data.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``burst_hypotheses``
     - The unique word at every hypothesis at SF 16 (DBPSK and DQPSK) and at
       four hypotheses at SF 64
   * - ``burst_wrap``
     - SF 16 with the boundary at hypothesis 0 and hypothesis 15 matching one
       chip earlier, SF 4 with hypotheses 3 and 0, SF 4 at hypothesis 2
   * - ``burst_rule``
     - Equal correlations, a better match as the 15th completion after the
       first one and another as the 17th, a match with one error on
       hypothesis 13 followed in the next symbol by matches without errors
       on hypotheses 4 and 5, the same with one error on 4 and 5 (the first
       match stays), a weak match with one error on hypothesis 13 two
       symbols early while hypothesis 5 decides the word's shift with more
       energy, the same one symbol early in a burst of one data symbol (both
       framed on hypothesis 5 at the word's place), an early match on
       hypothesis 13 while hypothesis 5 peaks on the word with two errors
       (one allowed, dropped), a peak on hypothesis 5 with three errors
       beside a match on hypothesis 4 (taken), second-bit errors in DQPSK
   * - ``burst_errors``
     - Bit errors up to ``uw_max_err`` at 32 and 64 symbols, and one error
       too many
   * - ``burst_miss``
     - Timeout without a unique word at SF 16 and SF 32
   * - ``burst_data``
     - 300, 77 and 1 data symbols, a code period of 31, and a frame that puts
       data symbol 0 after the first new chip
   * - ``burst_truncate``
     - Abort and reacquisition timeout during data and during the unique-word
       search, overflow of the output unit
   * - ``burst_drift``
     - SF 256 with a chip period of 129/64 and 127/64 samples, so the time
       stamp depends on the measured chip period
   * - ``burst_tail``
     - Data decisions that come 24 chips before the end of their symbol at
       SF 64 (three data symbols) and 6 chips before at SF 16 (five DQPSK
       data symbols), as the product buffer gives them. The end event must
       come 1 cycle after the last data chip on the finger.
   * - ``burst_late_frame``
     - SF 1,000 with a chip period of 129/64 and 127/64 samples, and a frame
       that takes effect 600 or 900 chips into the only data symbol, so that
       the stamp rests on the first chip of the new frame alone and carries
       it back over that distance with the measured period. A third burst has
       two data symbols.
   * - ``burst_track``
     - A first frame 1 chip early, 1 chip late and 3 chips late, corrected
       by one-chip steps during the data, 7 chips early at SF 200 with a
       chip period of 129/64 samples, one chip late corrected by a step that
       skips the start chip of data symbol 11 of 12, or of data symbol 9,
       and an abort after the correction. The bench's finger
       flags the first chip of each symbol index as the finger does.

The bench never enters REACQ, so the return to the frame held on the path
is checked at the top level
(``top_event_reacq_timeout`` and ``top_event_reacq_timeout_dbpsk``), as is a
burst that ends before a record after ``uw_found`` could exist
(``top_stamp_abort_after_uw``).

Every case runs several bursts in a row, so the sequence numbers are checked
across bursts. The time stamp and fine timing are compared with the bench's
true chip times. At 2 samples per chip the stamp must be exact and the fine
timing within one step. With another chip period the measured period may
differ from the true one by the chip quantization, so the stamp may be one
sample off and the fine timing two steps. The code phase must be exact. A
result that follows a period record must be ready within 234 cycles of it,
which leaves room for a running calculation and its own. In a case that expects a
unique-word miss, random symbols of other hypotheses can match the unique word
by chance. The bench then applies the rule to that
match and checks that the true unique word itself did not match.

Limitations
-----------

- When the main finger changes between ``uw_found`` and the first chip of
  the new frame, the chip sequence restarts and the time stamp waits for a
  break on the new finger, which may not come.
- A truncated burst reports the latest finished calculation, which can be
  from before the last timing step.
- A finger that stops and resumes in the same frame outside REACQ gives a
  gap in the count of chips, and a period record across the gap is wrong.
- A burst that enters REACQ within 64 chips of the main finger's first chip
  keeps the nominal period of 2 samples per chip, which is off by the clock
  offset over the distance q.
- The first record starts at the main finger's first chip, during its
  pull-in, so a record over a short preamble carries part of the pull-in
  error.
- The frame that REACQ returns to can be older than a correction that the
  symbol unit made while the main finger's lock count was below ``lock_max``,
  for example at low chip SNR, and then the report leaves that correction
  out.
- The erasure count includes symbols that the output unit drops when the
  overflow flag rises in the cycle they are passed.
- The energy peak tells the boundary only while the soft values off the
  boundary stay below those on it. When ``SOFT_SHIFT`` clamps the noisy
  decisions of a hypothesis half a symbol off as well, the peak can lie on
  that hypothesis and its early match is taken, and only a burst of two or
  more data symbols then gives way to a match with fewer errors in the
  symbol after.
- A word within ``uw_max_err`` bits of one of its shifts behind the preamble
  can match on the boundary a symbol or more early, and that match is taken.
- A match within three hypotheses of the peak is taken whatever the peak
  decides, so an early match there is not dropped. From SF 16 on, such a
  hypothesis is 3/16 of a symbol or less off the boundary and decides the
  symbols next to each phase change nearly as well. Below SF 16 the
  hypotheses are one chip apart, so at SF 8 only a match half a symbol off
  the peak can be dropped, and at SF 4 no window is dropped. Three
  hypotheses rather than two keep the unique-word misses of the
  low-SNR points measured (SF 16 at -6 dB and SF 64 at -12 dB, two equal
  paths) at those of the rule without a drop.
- At a low symbol SNR the energy peak can lie four or more hypotheses from
  the true match while the peak misses the word, and that window is then
  dropped. The word is taken at a later match or the burst is truncated.
- Only behavioural neighbours have driven the unit. It has not run against
  ``snf_symbol`` and ``snf_out``.
