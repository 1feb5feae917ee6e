Channel control (snf_dwell)
===========================

Channel control runs the receive channel from the first search to the end of
every burst. It keeps the acquisition engine searching with one stream of
search rounds, tests every round against the threshold tree, verifies the
survivors with queued verify runs, hands the strongest candidate to finger 0,
follows lock and burst events while tracking, and searches for more paths
around the main path to feed the other three fingers. It drives the code
generators, the fingers and the carrier loops through their command ports and
has no data path of its own.

All arithmetic is sequential and uses at most one adder of 25 bits or one 16 x
16 multiplier per step, so no step has a long carry chain at 533 MHz. Commands
to the acquisition engine and the code generators are held in one-entry slots
that keep ``valid`` and the command stable until ``ready``, whatever the state
machine does meanwhile.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_dwell``
     - Channel state machine, generator slot, search rounds, hand-off, lock
       and burst monitoring
   * - ``snf_dwell_watch``
     - Exits of the cycle (disable, burst end, lock loss, REACQ) and the
       REACQ timeout
   * - ``snf_dwell_fence``
     - Start of the first search after a burst end
   * - ``snf_dwell_runs``
     - Acquisition command slot, open runs and aborts
   * - ``snf_dwell_verify``
     - Verification levels, queued verify runs and their placement
   * - ``snf_dwell_path``
     - Path search sequencing and finger assignment
   * - ``snf_dwell_aim``
     - Start sample and generator slew of a run placed on a known chip, one
       instance in each of the two modules above
   * - ``snf_dwell_detect``
     - Detection test of a peak list, one shared multiplier
   * - ``snf_dwell_handoff``
     - Start index, jump phase and carrier word of a candidate, the slack
       left to its start index, and the sample rate behind the lead
   * - ``snf_dwell_fraction``
     - Carrier fraction between the winning bin and its neighbours
   * - ``snf_dwell_bias``
     - Phase lag of finger 0's first dump behind the hand-off word, for the
       FLL
   * - ``snf_dwell_refine``
     - Carrier check of a hand-off on the preamble run with N below 2P
   * - ``snf_dwell_add``
     - Sample index add in two 24-bit halves, for the search fence and the
       hand-off arithmetic
   * - ``snf_dwell_compare``
     - Delay of a path behind a finger, modulo the code period
   * - ``snf_dwell_slew``
     - Slew that moves a copied generator onto a new path
   * - ``snf_dwell_fingers``
     - Latest chip of every finger, free finger, finger pairs and their
       weaker member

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
     - Active configuration, ``ctrl.enable``
   * - ``i_cfg_pending``
     - in
     - 1 bit
     - A configuration set waits for a boundary (``STATUS.UPDATE_PENDING``)
   * - ``i_index``
     - in
     - 48 bits
     - Frontend sample index (``o_index`` of ``snf_frontend``)
   * - ``o_acq_cmd``, ``o_acq_cmd_valid``, ``i_acq_cmd_ready``
     - out, out, in
     - ``acq_cmd_t``
     - Acquisition runs
   * - ``o_acq_abort``
     - out
     - 1 bit
     - One-cycle abort of the open run and of a command queued behind it
   * - ``i_acq_result``
     - in
     - ``acq_result_t``
     - Result, taken in the cycle of ``done``
   * - ``o_gen_cmd``, ``o_gen_cmd_valid``, ``i_gen_cmd_ready``
     - out, out, in
     - ``gen_cmd_t``
     - Generator commands
   * - ``i_code``
     - in
     - ``code_chip_t`` x 5
     - Generator states, read after a copy
   * - ``i_sym_phase``
     - in
     - 1
     - Valid pulse of the symbol phase command to every generator
   * - ``o_finger_cmd``
     - out
     - ``finger_cmd_t``
     - Assignments and releases, one finger per cycle
   * - ``i_finger_status``
     - in
     - ``finger_status_t`` x 4
     - Lock, lock count, timing NCO word and the chip of every finger
   * - ``o_carrier_cmd``
     - out
     - ``carrier_cmd_t``
     - Carrier word, restore, FLL and AFC start, discard
   * - ``i_freq``
     - in
     - 32
     - Carrier word in use, from the carrier unit
   * - ``i_fll_running``
     - in
     - 1
     - FLL pull-in under way, from the carrier unit
   * - ``i_burst_event``
     - in
     - ``burst_event_t``
     - Burst ends, ``uw_found`` and ``in_burst`` from burst framing
   * - ``o_state``
     - out
     - ``channel_state_e``
     - Channel state
   * - ``o_tracking``
     - out
     - 1 bit
     - High in TRACK and REACQ
   * - ``o_main_finger``
     - out
     - 2 bits
     - Main finger
   * - ``o_erase``
     - out
     - 1 bit
     - Erase the data symbols, in a fade check after faint misses of the main
       finger and for four symbols after the check (see Fade check)
   * - ``o_stamp_hold``
     - out
     - 1 bit
     - Keep the time stamp on the frame taken while the main finger held its
       path, while a fade check erases and after a move of the main role in
       a fade check
   * - ``o_event``
     - out
     - ``dwell_event_t``
     - One-cycle events

Channel states
--------------

.. list-table::
   :header-rows: 1

   * - State
     - Meaning
   * - IDLE
     - ``ctrl.enable`` is low. No run, no finger.
   * - SEARCH
     - A stream of search rounds of K1 dwells each.
   * - VERIFY
     - Verify runs of K\ :sub:`l` dwells for levels 2 to L.
   * - HANDOFF
     - Hand-off arithmetic, generator jump and finger 0 assignment.
   * - TRACK
     - Fingers run, path search runs in the background.
   * - REACQ
     - Every finger lost lock inside a burst. The fingers coast while
       shorter path runs look for the path again.

Search
------

The channel leaves IDLE in the cycle after ``ctrl.enable`` is seen high and
enters SEARCH with ``o_event.boundary``. It then waits 2 cycles so that a
configuration applied at the boundary is in place before it is read, resets
the acquisition generator (``GEN_RESET`` of ``GEN_ACQ``), and presents one
search run with ``stream`` = 1, ``new_round`` = 0 and ``level[0].dwells``
dwells once the reset has been accepted and every earlier run has stopped.
This first run loads its reference and takes the long start.

The engine then runs round after round with no gap and no further command
(see Runs and dwells in the acquisition engine guide), each round ending with a result
of mode SEARCH. Channel control tests every round while the next one
accumulates. A round with no passing peak leaves the stream running, and no
boundary is pulsed, because a configuration applied while a run is open would
move the acquisition generator under the engine. When ``i_cfg_pending`` is
high at the end of such a round, channel control aborts the stream, pulses
``o_event.boundary`` so the pending set is applied, and starts a new stream as
above. A pending set therefore takes effect at the next round.

A peak i passes level l when::

    energy_i * 16 * N >= (T_l * noise_sum) >> 8

with N = ``acq_window`` and T\ :sub:`l` = ``level[l-1].thresh`` (unsigned 8.8).
The product T\ :sub:`l` x ``noise_sum`` is formed exactly over 48 bits, so the
rule is bit-exact. The test takes 14 cycles from ``done`` to the verdict.
T\ :sub:`l` and N are taken into flops of ``snf_dwell_detect`` in the cycle
the test starts, and assertions check that neither changes while it is used. With
L = ``acq_levels`` = 1 the round itself decides: channel control aborts the
stream and hands off the strongest passing peak, the lower peak index on equal
energies.

The dwells of a round run back to back, N samples apart and with the
reference N/2 chips on, so two dwells d apart correlate the same sample with
the same chip over M - dN/2 of their M chips. Their noise has the correlation
coefficient max(0, 1 - dN/(2M)) in bin 0, and slightly less in the other bins
when N/2 is not a multiple of 64. While M is above N/2 chips a noise cell of
K dwells is a sum of K exponential terms weighted by the eigenvalues of that
correlation matrix, not a gamma variable of K terms. Set T\ :sub:`l` for the
false-alarm rate of that sum. ``acq_round_threshold`` in
``dv/model/snf_model/floating.py`` computes it. With M = 1,024 and N = 256 the
extra dwells of a round add little:

.. list-table::
   :header-rows: 1

   * - K
     - T for 10\ :sup:`-10` per cell, dwells of a round
     - T for 10\ :sup:`-10` per cell, independent dwells
   * - 1
     - 23.03 (0x1707)
     - 23.03 (0x1707)
   * - 2
     - 21.65 (0x15A7)
     - 13.17 (0x0D2B)
   * - 3
     - 20.59 (0x1498)
     - 9.72 (0x09B7)
   * - 4
     - 19.62 (0x139E)
     - 7.92 (0x07ED)

At level 1 with M of 128 or more, a peak whose ``flat`` flag is set does not
pass, whatever its energy. The engine sets the flag when the peak is less than
1.5 times the mean of the 16 bins of its offset (see Results in the
acquisition engine guide). A burst that has so far reached only the newest
64-chip segment of the filter puts the same energy into every bin, so the
strongest bin of its cell is picked by the noise and can lie several bins
from the carrier, further than the FLL can pull in. Once the oldest segment
holds about a quarter of its chips from the burst, the carrier bin of an
M = 128 cell rises above 1.5 times the mean, and with every segment filled it
reaches up to M/64 times the mean. A round whose only passing peaks are flat
counts as a round with no pass, so the stream runs on and the path is tested
again in a later round. With M = 64 the flag is ignored, because one segment
has no Doppler resolution and every cell is flat. The verify levels do not
test the flag, because their runs start after the round that found the
candidate.

When the window covers the code period (N of at least 2P, which rule 19 of
``ACQ.WINDOW`` requires of every code shorter than M - 1 chips), every round
holds every code phase, and a burst that is still entering the filter shows
in each round with a stronger cell than in the round before. The cells of
such a burst are poor carrier estimates, because the taps that the burst has
not reached yet hold the noise from before it at full scale and the main lobe
of the shorter sum is wider, so their bin can lie several bins from the
carrier. At level 1, in periodic mode and with M of 128 or more, no peak of a
round passes when the energy E of its peak 0 is more than 1.5 times the energy
E\ :sub:`prev` of peak 0 of the round before (2E > 3E\ :sub:`prev`). The
weaker peaks of such a round are the burst's own side cells, code sidelobes
and weaker paths, which can pass T\ :sub:`1` alone at a high chip SNR, so
they are refused with peak 0. The reference is 0 in the first round of every stream,
so that round passes nothing. A
burst is then handed off from the first round whose cell has stopped
growing, at the latest the second round after its filter fill, and its
carrier word comes from a cell that the filter holds whole, or nearly so.
With N below 2P the round before holds other code phases, so the rule is not
applied, and the carrier word of a hand-off is checked after the hand-off
(see Carrier check).

Triggered mode searches with the same stream. Its rounds keep the fixed
reference, the first M chips of the preamble, so each round tests the next N
samples for the start of a burst.

Verification
------------

With L of 2 or more, the peaks that pass level 1 become the candidates of
level 2. Channel control presents the level-2 verify run at once, while the
stream is still open, with the candidates' peak indices in ``verify_mask`` and
the cells of the round in ``verify_location``, unchanged. The engine queues it
and starts it at the next dwell boundary, so the round that follows is cut
short and its result, if it still comes, is ignored. As soon as a level is
taken, the next level is queued behind it with the same mask and locations
and ``level[l].dwells`` dwells, so the levels also run back to back.

Every verify result is tested with the level of its run, against the peaks and
``noise_sum`` it returns, and only for the candidates still alive. A queued
level starts at the next dwell boundary, so with M above N/2 chips its first
dwells correlate samples that the round before it has already seen. Its
verdict on a noise candidate is then far from independent of level 1, and the
false-alarm rate of the tree is bounded by its least likely level, not by the
product of the levels. A candidate
that passed level 1 and fails a later level pulses ``o_event.false_alarm``
once. When no candidate is left, channel control aborts the queued level,
pulses ``o_event.boundary`` and starts a new stream. When candidates pass
level L, the strongest of them in the last result is handed off.

A queued command is only right if the engine takes it before the result it
was not built for. When a search result arrives before a queued level 2 is
taken, or the result of level l before level l+1 is taken, channel control
aborts that command in the cycle after the engine takes it and places the
level again from idle. The engine then loads its reference, so channel
control computes where the first dwell must start for every candidate to keep
its offset. With the candidates' result at ``dwell_start`` s\ :sub:`L` and
``ref_phase`` p\ :sub:`L`, and R the epoch of ``GEN_ACQ`` (which stands still
while the engine is idle), the run starts at::

    S = s_L + 2 x (((R - p_L) mod P) + X)

where X is a positive ``GEN_SLEW`` of ``GEN_ACQ`` in steps of 64 chips, zero if
S is already far enough ahead. S must leave the long start of 576 samples
after the command is taken, plus 64 samples of margin and the slew time at 2
chips per cycle. The command has ``timed`` = 1 and ``start_index`` = S, and it
is presented 3 cycles after the slew has finished, and only while S is still
at least 584 samples ahead of ``i_index``. Otherwise the placement starts
again.

In triggered mode the engine queues no verify run, and a fixed reference
would not meet the candidate again, because a long code shows the first M
chips of the preamble once per burst. Every level is therefore placed from
idle as above. Level 2 aborts the stream. Before each placement channel
control slews ``GEN_ACQ`` by one chip, so that the engine finds the generator
moved and loads the reference at the candidates' code phase instead of
reusing the one it holds. Within a run the reference stays fixed, so the
hypothesis of an offset moves by N/2 chips from one dwell to the next and a
verify level finds its candidates only with one dwell (K\ :sub:`l` = 1 for l
of 2 or more). A level-2 hand-off in triggered mode comes about 576 samples
of long start plus one dwell later than in periodic mode, and the triggered
formula of the interface specification counts L = 1 only.

Preamble length
---------------

With the stream, the time from a burst to its hand-off is made of whole
dwells, as the preamble formulas of the interface specification assume. In
periodic mode the rounds move the hypotheses back by N/2 chips each, so
ceil(2P/N) rounds cover the code period and the round that holds the burst's
hypothesis comes at most ceil(2P/N) + 1 rounds after the first M chips of the
burst are in the filter. Detection of that round runs during the first dwell
of the next round, and a queued level 2 starts at the end of that dwell (the
last term 1 of the formula), followed by levels 3 to L with no gap.
``top_preamble_formula`` sweeps the gap between bursts across a round with the
preamble at the formula's length. The flat rule of Search refuses only cells
tested before the oldest segment holds the burst, and the formulas count the
rounds from the end of the filter fill (their term M), so the rule does not
lengthen them. The growth rule refuses the part-filled rounds and at most
the first whole one, which is still compared with a part-filled round. With N
of at least 2P the formulas count ceil(2P/N) + 1 = 2 rounds after the fill,
which covers both, so that rule does not lengthen them either. The two rules
take away the early hand-offs that a partly filled filter gave at a high chip
SNR, which used to hide the hand-off time described below. With N below 2P a
hand-off from a part-filled cell is still possible, and the carrier check
after the hand-off needs the preamble given in Carrier check.

The hand-off is the time from the end of the deciding dwell to the first chip
of finger 0, which the last term of the periodic formula sets to N/2 chips. It
is made of the 25 cycles of the engine's result, one cycle to start the
arithmetic and the lead A of Hand-off. With a jump of up to 22 cycles (J, see
Jump in the code generator guide) and dumps of 9 chips or more, A is set by
the carrier word, so finger 0 starts 60 or 61 samples (31 chips) after the
last sample of that dwell at one sample per cycle and 30 or 31 samples (16
chips) at one sample every other cycle. The formulas therefore hold at the
worst alignment for N of at least 61 at one sample per cycle and at least 31
at one sample every other cycle. The carrier word cannot reach finger 0's
first chips in that time, because it waits for the verdict on the candidate (the search uses
the centre word until then) and then takes 20 cycles through the frontend,
whose output is centred 16 samples back. Finger 0 therefore starts on chips
that still carry part of the old word, and channel control corrects the FLL
for them (FLL bias, below). With L of 2 or more the last term is taken by the
dwell in which level 1 is detected, and the whole hand-off comes out of F. A
verify run that has to be placed from idle adds at least the long start, and
the formulas do not hold for such a burst. ``top_preamble_256`` and
``top_preamble_256_rate1`` sweep the alignment of a 256-chip preamble over a
round at both rates, and both check that finger 0 starts within N samples of
the deciding dwell (``tb_handoff_probe``, ``+handoff_check=1``).
``top_preamble_256_offset`` and ``top_preamble_256_rate1_offset`` do the same
with the carrier 5.3 bins from the search centre and also check the first FLL
update of every hand-off (``tb_fll_probe``, ``+fll_check=8``).

Hand-off
--------

In a level-1 round the hand-off arithmetic starts on peak 0 in the cycle
after the result, beside detection. The peak list is sorted, so peak 0 is the
candidate whenever it passes. Detection gives its verdict on peak 0
(``o_eval_pass``) 7 cycles after the result, and when peak 0 passes, channel
control aborts the stream and enters HANDOFF at once. When peak 0 fails and
another peak passes, the arithmetic is started again on the strongest passing
peak once the unit is idle. The early start needs the unit idle, which it is
max(13, 9 + s) cycles after its previous start (10 in place of 13 when the
fraction skips its divide, s below), so rounds that follow each other more
closely take the second way. After verification
(L of 2 or more) the arithmetic also starts after the verdict.

For the chosen candidate at offset o and bin b of the last run R, with M = 64
x ``acq_segments`` and P = ``code_period``, the chip of code phase p\ :sub:`c`
= (``R.ref_phase`` + M - 1) mod P is centred on sample s\ :sub:`c` =
``R.dwell_start`` + o. Channel control reads ``i_index`` when the arithmetic
starts and takes

* d = index + A - s\ :sub:`c` (modulo 2\ :sup:`48`, as a signed value), with
  the lead A below,
* k = ceil(d/2) for d > 0, else k = 0,
* start index s\ :sub:`t` = s\ :sub:`c` + 2k,
* jump phase (p\ :sub:`c` + k) mod P,
* carrier word ``search_centre`` + b x 2\ :sup:`21` + f x 2\ :sup:`14` with
  b read as a signed 4-bit bin (8 to 15 mean -8 to -1) and f the fraction
  below in 1/128 bin.

The fraction places the carrier between the winning bin and its neighbours.
Every peak of a result carries the energies e\ :sub:`-` and e\ :sub:`+` of
bins b - 1 and b + 1 (modulo 16) of its own offset (``energy_below`` and
``energy_above`` of ``peak_t``, see Results in the acquisition engine guide).
Channel control takes the magnitudes m = floor(sqrt(256 e)) of the three bins,
12 bits each, and fits a parabola through them::

    f = floor(128 |m+ - m-| / (2 (2 m0 - m+ - m-)))   with the sign of m+ - m-

f is 0 when m+ = m- or when the denominator is not positive, and +-64 (half a
bin) when the quotient reaches 1/2, which happens only when a neighbour is as
strong as the winning bin. The roots take 6 steps of two bits, with one
subtractor for each of the digits 1 to 3, and the quotient, whose top bit is 0
below half a bin, 3 steps of two bits against 1, 2 and 3 times the
denominator. The fraction is therefore in 12 cycles after the arithmetic
starts, or 9 when it is 0 by the rules above or half a bin.
``dv/model/snf_model/fraction.py`` holds the bit-exact model.

A rectangular sum of S = ``acq_segments`` segments gives a main lobe 16/S bins
wide, so the parabola is close to the lobe when S is small and flattens it as S
grows. Without noise and for a carrier anywhere in its bin, the error of the
word is at most 0.08 bin for M up to 768 and at most 0.25 bin at M = 1,024
(``python3 dv/model/check_fraction.py --error``, test ``fraction_error``).
These figures hold for a cell that the filter holds whole. A cell that holds
the burst in part has the wider lobe of the filled segments and the noise of
the empty ones, and its bin can lie several bins off. The growth rule of
Search keeps such cells from the hand-off when N is at least 2P, and with a
smaller window the carrier check corrects the word of such a hand-off. In a
path run the engine leaves both neighbour energies at 0, so f = 0.

A candidate with d of 2\ :sup:`24` - 1 samples or more is dropped and the
search resumes with its next round. The arithmetic takes 9 + s cycles. The
reduction modulo P starts at the shift that puts the top bit of P under the
top bit of p\ :sub:`c` + k, so it takes s steps, one more than the difference
of the two top bits (at least 1).

The lead A and the arming need B are cycle budgets turned into samples at the
measured sample rate. Channel control counts the samples of every window of 64
cycles and takes r as the larger count of the last two windows plus one (at
most 64). The rule assumes a steady sample strobe, which the sample port
provides.

* B = ceil(B\ :sub:`c` r/64) with B\ :sub:`c` = max(J - 12, 4) cycles and J
  the jump length of the active configuration (see Jump in the code
  generator guide). The interpolator strobes a chip at least 16 cycles after
  its sample, so finger 0 can start before its generator has finished the
  jump, and 6 of those cycles are kept in hand.
* A = max(floor((B\ :sub:`c` + 24) r/64), floor(34 r/64) + max(0, 18 - 2D),
  B + 4) with D = ``DUMP.CHIPS``. The first term covers the detection, the
  generator slot and the arm, and the last the slack check at the accept
  (below), which the other terms do not cover at a low sample rate. The second term covers the carrier word, which goes out
  14 cycles after the arithmetic starts, once the fraction is in, and whose
  first sample leaves the frontend 20 cycles later. Finger 0 starts no earlier
  than that output. Its chips centred on older samples are corrected by the
  FLL bias, which covers the first dump only, so dumps shorter than 9 chips
  move the start later by 18 - 2D samples (the filter delay of 16 samples, one
  sample of the rate estimate and one of rounding, less the dump).

With d = 5 and P = 31 (J = 13) and D of 9 or more, A = 34 and B = 4 samples at
one sample per cycle, and A = 17 and B = 3 at one sample every other cycle. A path run uses A
= 1,024 and B = 136 whatever the rate, and A = 144 + 64 n and B = 64 when
the channel is in REACQ or a fade check is open, with n the number of
assigned fingers (see Lock loss and reacquisition).

Once the arithmetic has kept the candidate and the fraction is in, channel
control sets the carrier word with ``carrier_cmd.set_valid`` in the next
cycle, whatever the generator and the finger are doing. The word goes out
once per hand-off. A hand-off computed again after a late jump keeps it, or
restores the search centre with ``carrier_cmd.restore`` when it drops the
candidate.
The jump (``GEN_JUMP`` of generator 0) is presented once the arithmetic is
done. Channel control
counts the samples that pass after the arithmetic read ``i_index`` and keeps
the remaining slack to s\ :sub:`t` in a register. When the jump is accepted
with less than B + 3 samples of slack in that register, channel control waits
J + 1 cycles for that jump to finish, then computes the hand-off again with
the current index and a second jump follows. Finger 0 therefore never starts
less than B samples after its assignment, and its generator has finished the
jump before the first strobe. Otherwise the following commands come in order:

#. finger 0 assigned with ``start_index`` = s\ :sub:`t`, ``nco_phase`` = 0,
   ``nco_freq`` = 2\ :sup:`31`, 2 cycles after the jump is accepted,
#. ``carrier_cmd.fll_start`` together with ``o_event.handoff`` 2 cycles after
   the assignment, or 2 cycles after the carrier word when that comes later.
   In the same cycle the state becomes TRACK, with ``o_tracking`` = 1 and
   ``o_main_finger`` = 0,
#. ``carrier_cmd.fll_bias_valid`` with the bias of the first dump (below),
   about 20 cycles after both the word's index and the assignment are known.

When peak 0 is handed off early, the carrier word follows ``done`` by 15
cycles (12 when the fraction skips its divide), and when the generator takes
the jump at once, the jump is presented 12 + s cycles after ``done``.

FLL bias
~~~~~~~~

The frontend NCO keeps its phase when the word changes, so a chip whose
filter window still holds samples de-rotated with the search centre lags
behind the new word. Its lag is the offset of the new word times the samples
by which the chip's centre lies before the change. Channel control reads
``i_index`` 20 cycles after it issues the word, which gives the index n of the
last sample de-rotated with the old word (see Carrier de-rotation in the
frontend guide), and places the change at m = n + 16 among the output samples
(the filter centre). With g = m - s\ :sub:`t`, the chips c = 0, 1, ... of
finger 0 at s\ :sub:`t` + 2c lag when 2c < g. With o the word's offset from
``search_centre`` in 1/128 bin (128 b + f) and D = ``DUMP.CHIPS``, the mean
lag of the first dump, in units of 4096 per turn, is sent as::

    n    = min(ceil(g/2), D)
    bias = sign(o) floor((|o| n (g - n + 1) + 32 D) / (64 D))

and 0 when g is 0 or less. The FLL takes it off its first update (see FLL in
the carrier loop guide). The lead keeps g at 17 samples or less, and every
lagging chip in the first dump, which assertions check. Taking the mean lag
for the phase of the sum is exact to 0.05 degree for the largest offset and
lag, beside the rounding of the bias to 1/4096 turn. The steps use one add,
compare or multiply each and an 11-step restoring divide, so the bias comes
about 20 cycles after both the index and the assignment are known, before
the second dump of finger 0 completes the first update.

The hand-off can be followed cycle by cycle in ``tb_top`` with
``+handoff_trace=1``. For ``top_preamble_256_rate1`` (one sample per cycle,
d = 5, P = 31, N = 64) the trace gives, in samples counted from the last
sample of the deciding dwell: result 25, arithmetic start 26, end of
detection and of the arithmetic 39, carrier word 40, jump accepted 41, finger
0 assigned 43, FLL start and hand-off event 45, end of the jump 54, and
finger 0's first chip on the sample 60 or 61 samples after the dwell (its
strobe 17 cycles later).

Tracking and burst ends
-----------------------

In TRACK and REACQ a ``uw_found`` pulse of burst framing is answered with
``carrier_cmd.afc_start`` in the next cycle.

A burst end is any of ``complete``, ``uw_miss``, ``truncated`` and
``aborted`` of ``i_burst_event``. For an end pulse in cycle t:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Action
   * - t + 1
     - ``o_state`` = SEARCH, ``o_event.boundary``, release of finger 0,
       ``carrier_cmd.restore``, abort of a path run in progress
   * - t + 2 to t + 4
     - Release of fingers 1, 2 and 3
   * - t + 7
     - ``GEN_RESET`` of ``GEN_ACQ`` presented
   * - 2 cycles after the reset is accepted
     - First search run presented (t + 9 with a generator that is ready)

The minimum guard time between bursts is therefore 1 cycle to the start of
the next search, and 9 cycles to its first run when the generator is ready.
The channel is already in SEARCH while fingers 1 to 3 are released. A
generator command left in its slot by the path search is still delivered
first and delays the reset.

The first search run after a burst end must not use the samples of the burst,
because the matched filter still holds the burst's preamble when its unique
word and data are shorter than M chips, and the search would hand off on it
again. Channel control keeps the sample index e of the end cycle and presents
this run with ``timed`` = 1 and ``start_index`` = e + max(2M, 640) samples,
with M = 64 ``acq_segments`` chips read after the boundary, so a configuration
applied at the end is used. The sum is formed in two 24-bit halves while the
acquisition generator is reset, so the run is presented in the cycles given
above. The run that follows a disable, a lock loss or a round without a pass
is untimed. After reset no fence is needed, because the acquisition engine
takes its first command only when the delay line will hold 2M samples from
after the reset at the first dwell (acquisition engine guide, Runs and
dwells).

Lock loss and reacquisition
---------------------------

The fingers count as lost when at least one active finger has been locked
since the hand-off and no active finger is locked now. Outside a burst
(``in_burst`` low) this pulses ``o_event.lock_loss`` together with the first
release, and the channel goes through the release sequence above to SEARCH.

A loss of lock after the burst's data is not a loss of the burst. Burst
framing raises ``ending`` once the main finger, or another finger in lock, has
passed the last data chip, and from then on a loss of lock is ignored. The
channel stays in TRACK, pulses neither ``o_event.reacq`` nor
``o_event.lock_loss``, counts nothing in ``LOCK_LOSSES`` and leaves with the
burst end as usual. This matters because the end event can wait up to 1,024
cycles for the time stamp, and meanwhile the lock tests see only the noise
after the burst. With ``lock_max`` 1 and ``lock_dwell`` 1 at SF 8 the first
such test ends before the end event.

Inside a burst the channel enters REACQ in the next cycle with
``o_event.reacq``. The fingers keep running on their own timing. A finger
holds its path when it is active and locked with a ``lock_count`` of at least
``lock_max``. The state returns to TRACK only when a finger holds its path,
not when a finger is merely locked. A finger on noise passes a lock test now
and then, and a finger that the path search assigns starts locked at
ceil(``lock_max``/2), but neither reaches ``lock_max`` unless it is on a path.
The main finger that a fade check has moved onto a returned path (see Fade
check) also holds its path while it is locked with a ``lock_count`` above
ceil(``lock_max``/2), that is from its first passing test after the move.
Its path passed T\ :sub:`r` above the old main finger's own cell, so one
passing test is enough, and the channel does not stay in REACQ with the
burst's symbols erased while the count climbs to ``lock_max`` (8 tests, 32
symbols at the reset values).

Channel control counts the symbol starts (``chip_valid`` with ``sym_start``)
of the main finger while in REACQ with no active finger locked. The count is
cleared outside TRACK and REACQ and whenever a finger holds its path, and it
is not cleared when REACQ is entered. It waits while a finger is locked, so a
path that comes back is not cut off while its lock count climbs, and a lock
on noise only delays the timeout. ``o_event.reacq_timeout`` is asserted
once, 2 cycles after the status of the ``reacq_timeout``-th counted symbol
start, and the channel stays in REACQ until burst framing ends the burst.

The symbol unit erases every data symbol that it decides while the channel
is in REACQ (symbol unit guide, Gaps and erasures). After a path comes back,
its symbols are therefore erased until a finger holds it, which takes
``lock_max`` passing lock tests from a count of 0, as many tests as a held
finger takes to lose lock.

A path that comes back within about a chip of a finger is pulled in by that
finger's DLL. A path further away needs a finger from the path search, so
the path search works faster in REACQ:

* A path run that is still open when the channel enters REACQ is aborted in
  the same cycle (``o_acq_abort``), unless its result comes in that cycle,
  and the path search starts again. A run placed while the channel is in
  REACQ is a REACQ run, with the K\ :sub:`r` dwells and the threshold
  T\ :sub:`r` of Symbols of a path run.
* A candidate found while the channel is in REACQ gets the hand-off
  arithmetic with a lead of 144 + 64 n samples instead of 1,024, with n the
  number of assigned fingers, so its finger starts sooner. Each assigned
  finger adds a compare of up to about 45 cycles before the slew is
  accepted. The new finger's generator is slewed, not jumped, so the
  arming need B is 64 samples instead of the 136 of the longest jump, and
  the slew's own need of slew/2 + 65 samples decides (step 5 of Path
  search). At one sample per cycle with one finger assigned, the slew is
  accepted about 116 samples before the start index, against a need of
  about 95.
* A REACQ run with one symbol in every segment is placed while the run
  before it is still open (see Path search), so the runs follow each other
  without waiting for the weighing.

A REACQ run correlates 2M + (K\ :sub:`r` - 1) N samples. At SF 16, M = 512
and N = 256 at one sample per cycle the runs start about 1,215 samples (38
symbols) apart, so each run's samples overlap those of the run before by
about 65. The next run is placed 368 samples after the open run's start
index, starts at least 832 samples after that, and is presented about 630
samples before its start, once the open run's result has been tested. In
the runs traced at 10 dB chip SNR, one that held the path for about a fifth
of its samples just missed (3.1 against T\ :sub:`r` = 3.387), so the path is
found by the first or the second run after it returns. With one finger
assigned the new finger takes its first chip about 250 samples (8 symbols)
after the result. In
``top_fade_reacq_early_107``, ``top_fade_reacq_early_195`` and
``top_fade_reacq_late_170``, and in seed 15 of the first two, no symbol is
erased from 108 symbols after the path returned on. Set ``reacq_timeout`` to cover the symbols of the fade
after the lock loss and two REACQ runs.

Fade check
----------

A fade that ends before the lock counts have run down leaves the channel in
TRACK, and a path that comes back a chip or more from the main finger leaves
that finger on the flank of the path. There it sits on the pulse's first side
lobe, a local maximum of the correlation, and passes about half its lock
tests. A fade check covers this case and the finger that regains lock on the
flank after REACQ.

The check opens when the main finger's ``lock_count`` falls from
``lock_max`` to below it while the main finger stays the same, and when the
channel enters REACQ. A fall after burst framing has raised ``ending`` opens
no check, because it marks the end of the burst. While the check is open:

* A path run that is still open when the check opens is aborted as at the
  entry to REACQ, and every run is a REACQ run of K\ :sub:`r` dwells and
  threshold T\ :sub:`r`, so the returned path shows in the first run that
  holds it. A candidate gets the hand-off arithmetic with the REACQ lead.
* The own cell of the main finger is the strongest entry within one offset
  of N/2, and its side-lobe cells are the entries 2 or 3 offsets from N/2
  (up to 1.75 chips with the half-offset of rounding). When a run gives a
  finger to a candidate whose energy is more than twice that own cell, the
  new finger takes the main role at its first chip (at its next chip when
  the path search gives a finger command in that cycle), and the old main
  finger is released in the same cycle with ``carrier_cmd.discard``. The
  erasure stops there, but the check stays open until the new main finger
  holds its path (see below). In a run that starts less than 2M - N/2
  samples after the check opened (see below), the own cell can still hold the faded path where it
  was before the fade, so there a candidate above the own cell is enough for
  the move. The candidate is still taken or refused by the rules of Path search,
  so a side lobe weaker than the finger's own path is refused as before,
  with one exception. Such a candidate is refused against the main finger
  only within half a chip of it (\|D\| < 64), as in REACQ, because the main
  finger may be pulling in towards the path without holding it yet. This
  holds when the channel returns from REACQ to TRACK while the candidate is
  weighed (``top_fade_sweep_lock_3069`` and ``top_fade_sweep_lock_4245``).
* The own-cell entry is weighed as a candidate when its delay D from the
  main finger is at least half a chip (\|D\| >= 64). The run's cells lie on
  the main finger's frame at the run's start, so a finger that has moved
  since can leave another path in those offsets. Such an entry counts as
  more than twice the own cell unless the run holds an entry at least half
  as strong within one offset of the main finger's cell by that delay (the
  candidate's offset less D, rounded to whole offsets). It then moves the
  main role as above and keeps a close at ``lock_max`` open, and against the
  main finger it is refused only within half a chip.
* A candidate of more than twice the own cell that lies within the path
  window of another finger is refused as that finger's path. When that
  finger holds its path (``lock_count`` of at least ``lock_max``) and the
  candidate is not within half a chip of the main finger, the move is
  planned to that finger, which then takes the main role at its next chip
  as above. This covers a finger that an earlier run assigned to the
  returned path while the own cell was still too strong for a move.
* The pair test leaves the finger planned for the move and the main finger
  alone until the move, because before its first chip the new finger has no
  lock count to weigh.
* Once the main finger has missed F lock tests with a faint statistic
  (``lock_faint``, below the AGC target power) since its last pass, with
  F = max(2, floor(``lock_max``/4)), or the channel is in REACQ, ``o_erase``
  is high, and the symbol unit erases every data symbol as in REACQ. A miss
  that is not faint neither counts nor ends the run. In a check that
  has not seen REACQ, the erasure stops when the main finger's
  ``lock_count`` is back at ``lock_max``, and a later run of F faint misses
  starts it again while the check is open. ``o_stamp_hold`` is
  then high as well, and the time stamp returns to the frame that it kept
  while the main finger held its path (burst unit guide, Time stamp).
  When the check closes, ``o_erase`` stays high for four more symbol starts
  of the main finger. The symbol unit combines a symbol only when every
  active finger has given it, so symbols received before the close can
  leave after it, in particular those of a main finger that a move has
  released.

A fade fails every test, and because the AGC restores the total power, the
faded finger's statistic falls to the noise level, about half the AGC target
power or less while the AGC catches up (finger unit guide, Lock detector). A
finger that holds its path at a marginal lock statistic misses tests too,
but nearly all of its misses lie between the AGC target power and
``lock_thresh``. The number of failed tests alone does not tell the two
apart, so only faint misses count. In bench traces (``+trace=5``, not a test
check) the mean statistic of the main finger's tests, over the AGC target
power, was 0.10 to 0.43 in the fade of ``top_fade_flank_early_159``. On a
steady path it was 1.19 at the lowest in 240 tests at SF 4 with a second path
4.7 chips away at gain 0.94 and 9.5 dB chip SNR, and below 1 in one of 390
tests at SF 16 with paths at -3.5 and -5 dB chip SNR 3 chips apart. A fade of
F tests or more therefore starts the erasure at once. A finger on the flank
passes fewer than half its tests after the fade, so its count seldom climbs
back to ``lock_max`` before a run of the check closes it or moves the main
role, and a fall that costs fewer than F tests and leaves a finger on the
flank is left to the REACQ runs of the check (see Limitations).
``top_erase_sf4_two_paths_reset``, ``top_erase_sf16_two_paths_low``,
``top_erase_sf16_lock8_two_paths`` and ``top_erase_sf16_lock8_weak_path``
allow no erasure on paths that never fade.

The check closes without a move when a run ends with the main finger's own
cell passing, or with the main finger at ``lock_max``, and no side-lobe cell
of more than twice the own cell. A passing own cell closes it at once only
in a run whose start index lies at least 2M - N/2 samples after the sample
at which the check opened, because in the first dwell the own cell
correlates the 2M samples that end N/2 samples after the start index. An
earlier run can hold the path where it was before the fade, and its own cell
then passes while the main finger sits on a side lobe of a path that has
come back moved. Its pass closes the check only when the main finger goes on
to hold its path (``lock_count`` of at least ``lock_max``) before the next
run's result. At SF 16 with M = 512 and N = 256 the first run after the
opening starts about 680 samples after it and is such a run. Outside REACQ
the check also closes when a candidate of more than twice the own cell lies
within half a chip of the main finger, because the main finger has then
pulled in the path during the run. The run's cells lie on the frame that
was copied from the main finger at the run's start, so such a path shows
off the own cell. In REACQ such a
candidate closes the check only when the main finger goes on to hold its
path (``lock_count`` of at least ``lock_max``) before the next run's result,
because the first REACQ run after a lock loss can show the path where it was
before the fade, and a finger on noise does not reach ``lock_max``. A check
that has seen REACQ waits the same way after the channel has returned to
TRACK, because the state can change while the run's candidates are weighed.
Such a waiting close comes only after the run's candidates have all been
weighed, and not while a move is planned, because a main finger on the flank
of the returned path can reach ``lock_max`` in the meantime
(``top_fade_sweep_lock_2079``).
A release, a hand-off or any other change of the main finger also closes the
check.

After a move the check stays open until the new main finger holds its path
(``lock_count`` at ``lock_max``), and then closes at once unless a run's
candidates are being weighed or another move is planned. A run with an empty
own cell counts any passing entry as more than twice that cell, so a noise
entry can take the main role, as in ``top_fade_sweep_lock_3031``. A finger on
noise does not reach ``lock_max``, so the next run that finds the path moves
the main role again. Until the close, runs stay REACQ runs, and neither a
passing own cell nor a path within half a chip of the main finger closes the
check, because a run placed before the move has its cells on the old main
finger's frame. The erasure stops at the move. REACQ does not restart it, because the symbol unit erases in REACQ
anyway, and the new main finger leaves REACQ once its lock count is above
ceil(``lock_max``/2) (see Lock loss and reacquisition). F faint misses of the
new main finger before the close start it again, as after a fall.

A close with the main finger at ``lock_max`` waits until every candidate of
the run has been compared with the fingers. A candidate of more than twice
the own cell whose delay puts it within 1.75 chips of the main finger, but
not within half a chip, keeps the check open. It is taken with the REACQ
lead, and its finger takes the main role at its first chip as above. The
run's cells lie on the main finger's frame at the run's start, and a finger
that has drifted since, for example one that coasted through REACQ and
locked again on a side lobe, no longer sits at N/2, so only the delay shows
such a path. While the close waits, no other candidate moves the main role.
``top_fade_sweep_lock_909`` covers the close and ``top_fade_sweep_lock_113``
the return to TRACK while the candidates are weighed.
After a move ``o_stamp_hold`` stays high to the end of the burst, because the
new finger's frame is that of the moved path, and the stamp keeps naming data
symbol 0 where it was received.

The check adds REACQ runs, not a new kind of run, so a returned path waits
for a REACQ run as in Lock loss and reacquisition. At SF 16, M = 512 and
N = 256 at one sample per cycle these runs start about 1,215 samples apart,
and the new finger takes its first chip about 250 samples after the result,
so the wait depends on where the return falls against the runs. In
``top_fade_flank_early_159`` and ``top_fade_flank_late_136`` the main role
moves 17 symbols after the path has returned, and no symbol after the return
is wrong. In ``top_fade_flank_short_lock_early_159`` the return falls 17
samples after the end of a run's samples, and the main role moves 51 symbols
after the return, once the next run has found the path.

The longest wait comes when the return falls late in the samples of a run
that still misses the path. The next run then has to be correlated and
weighed in full. A REACQ run of K\ :sub:`r` dwells correlates
S = 2M + (K\ :sub:`r` - 1) N samples, its result comes R samples after its
last sample, and consecutive runs start D samples apart. The new finger takes
the main role H samples after the result of the run that finds the path, and
the first symbol of the new finger gives no product, so the erasure ends one
symbol of 2 SF samples later. With f the largest share of a run's samples
that can hold the path while the run still misses it, the erasure ends about

  f S + D + R + H + 2 SF

samples after the return, at one sample per cycle. Each run is placed while
the run before it is open, max((K\ :sub:`r` - 1) N + N/4 + 48,
K\ :sub:`r` N - 160) samples after that run's start index, and starts at
least 832 samples after its placement (see Path search), so D is the sum of
the two plus up to one symbol unit. In the traces of the ``top_fade_sweep``
draws at SF 16, M = 512, N = 256 and K\ :sub:`r` = 2, D was 1,215 to 1,217
samples, R 176 and H 251 or 252 with one finger assigned, and the runs that
missed held up to 16 % of their samples (f = 0.16). The bound is then 1,880
samples, or 58.8 symbols. In ``top_fade_sweep_reset_4060`` and
``top_fade_sweep_reset_4150``, whose returns fall in the last 16 % of a run
that misses the path, no symbol is erased from 59 symbols after the return
on. Set ``reacq_timeout`` above the fade length plus this bound, in symbols.

Path search
-----------

While tracking, channel control runs one path search after another. After a
hand-off the first path search is a preamble run (see Preamble run), which
reads the preamble with the whole reference. Every other path search is
anchored on symbols of the main path:

#. ``GEN_COPY`` of the main finger's generator into ``GEN_ACQ``. With c the
   copy's ``chip_in_sym``, the symbol boundary (SF - c) mod SF chips past the
   copy, moved back or on by whole symbol units, is chosen as the start of
   the reference (see the run start below). A boundary behind the copy is
   reached with a ``GEN_JUMP`` of ``GEN_ACQ`` to its code phase, which leaves
   ``chip_in_sym`` at 0, and one ahead with a ``GEN_SLEW``. Channel control
   waits 132 cycles after the jump is taken, or ceil(slew/2) + 3 cycles after
   the slew, so that the generator has settled before the engine requests
   chips, and presents an ``ACQ_RUN_PATH`` run of K\ :sub:`p` dwells with
   ``timed`` = 1 (see Symbols of a path run).
#. The peak list is tested with the level rule and the threshold
   T\ :sub:`p` of K\ :sub:`p` symbols.
#. Each passing peak, in list order, gets the hand-off arithmetic with a lead
   of 1,024 samples, which gives the chip of its path at a future start
   index. Its delay D behind every assigned finger is computed from the
   finger's latest chip (``chip_index``, ``fine``, ``code_phase``) modulo the
   code period, in 1/128 chip and folded into -P/2 to P/2 chips. The chip
   lies at 64 x ``chip_index`` - 2 x ``fine`` in 1/64 sample, because
   ``fine`` counts 1/64 chip. The slew estimate below uses the same time.
#. In TRACK a candidate is taken when \|D\| <= 128 x ``path_window`` against
   the main finger, \|D\| > 128 (one chip) against every assigned finger,
   and a finger is free. D carries the tracking jitter of the finger and the
   run, so a path at about ``path_window`` chips can fall on either side. The lowest free finger is used. A candidate with
   128 < \|D\| < 224 (1.75 chips) against a finger can be that finger's
   side lobe at 1.5 chips (see Symbols of a path run). It is refused when
   another entry of the same run, at least as strong as the candidate, lies
   within one offset of the finger's own offset, the candidate's offset less
   round(D/64). Otherwise the finger sits on the flank of the candidate's
   path, as when a path comes back a chip or more from where it faded, and
   the candidate is taken.
#. The free finger's generator gets a ``GEN_COPY`` of the main finger's
   generator and a positive ``GEN_SLEW``, so that it shows the path's chip at
   the start index with the main finger's chip-in-symbol and symbol count
   moved by the path delay. The finger is assigned, with ``nco_phase`` = 0
   and the main finger's ``nco_freq`` from its status, when the slew is
   accepted with at least max(B + 3, slew/2 + 65) samples of slack, and
   dropped otherwise. B is the arming need of Hand-off, 136 samples, or 64
   in REACQ and in a fade check. At most one finger is assigned per path run.
#. Every pair of assigned fingers is compared. When two are within one chip
   (\|D\| <= 128), the one with the lower ``lock_count`` is released, the
   higher index on equal counts. If that is the main finger, the assigned
   finger with the highest ``lock_count`` (the lower index on equal counts)
   becomes the main finger and ``carrier_cmd.discard`` is pulsed.

In REACQ the runs are REACQ runs (see Lock loss and reacquisition), the
window is ``reacq_window``, a candidate is refused only when it
lies within half a chip of the main finger (\|D\| < 64), because every
finger has lost lock and any of them may have drifted off its path, and when no finger is free the highest assigned finger
other than the main one is released and taken for the candidate. The pair
test is skipped in REACQ because lock counts mean nothing while every finger
has lost lock. A finger assigned by the path search starts from a planned
chip (its start index and phase) until it reports its first chip, so a path
that was just assigned is not assigned twice.

REACQ runs are placed ahead, so that one follows the other without waiting
for the weighing. The engine takes a path run only when it is idle, after the
result of the run before, but a run with one symbol in every segment (see
Path mode in the acquisition engine guide) uses ``GEN_ACQ`` for the last
time at the start of its last dwell, when it loads the reference of the
dwell that would follow. While a REACQ run of this kind is open, the path
search therefore copies the main finger's generator into ``GEN_ACQ``, aims
and jumps or slews it for the next run as in step 1, starting

  max((K\ :sub:`r` - 1) N + N/4 + 48, K\ :sub:`r` N - 160)

samples after the open run's start index, and then waits for the open
run's result. The second term keeps the placed run's start at least 584
samples after the open run's result and its test. In bench traces of the
fade, erase and paths tests at one sample per cycle (not a test check), the
placement began 113 samples after the engine's last reference advance, whose
load of N/2 chips takes N/4 cycles, 64 at N = 256. The path search presents
the placed run in the cycle in which the detection test of the open run
ends, so the fade check dates that result by its own run, and then weighs
the candidates. The run is presented only while it still starts in time, the
copy is on its boundary, no symbol phase command is on its way and the
channel is in REACQ or a fade check is open. Otherwise it is dropped, and
the next run is placed after the weighing. Runs with one symbol a dwell
skip chips of ``GEN_ACQ`` between dwells, so they are placed after their
result. The result of a run placed ahead can come while the candidates of
the run before are still weighed, for example with many passing peaks and
four fingers. The engine holds its result until the next one, and channel
control takes it from there once the weighing ends.

Channel control holds the path search in the cycle in which it enters REACQ.
A result that arrives in that cycle (a compare, slew or placement result, a
generator acceptance, the path run's result, the detection or the hand-off
arithmetic) is kept and taken in the next cycle, in the same step, as if it had
come one cycle later. Each of these results is a one-cycle pulse, and the
sources hold the values that go with it until their next start.

The engine's reference starts with the symbol that begins at the chosen
boundary (see Symbols of a path run for the symbols it correlates). With i and
c the ``chip_index`` and ``code_phase`` of the main finger's latest chip, e
the copied epoch and X the signed move from the copy to the boundary, the
boundary chip is D = ((e - c) mod P) + X chips after that chip, and the run
starts at::

    S = i + 2 x (D + M - 1) - N/2

so the main path's chip of phase e + X + M - 1 falls on offset N/2 of every
dwell and offset o tests a delay of (o - N/2)/2 chips. Every offset within 32
chips either side of the main path then correlates against whole symbols of
the main path when N is at least 132 (with N = 256, 64 chips either side),
for every SF. X starts at (SF - c) mod SF and moves in units of one symbol
(8 symbols below SF = 8), never in whole code periods, so the reference stays
aligned to the symbols of the main path when P is not a multiple of SF.

A negative D puts the first dwells on samples that are already in the matched
filter, so the run can start as soon as the engine has loaded its reference.
When S is already at least 640 samples plus slew/2 after ``i_index`` at the
arithmetic, units are taken off X while S stays at least 832 samples ahead,
which leaves 192 samples for the jump and the steps around it, and each step
counts 2 samples of its own time. When at least one unit comes off, ``GEN_ACQ``
jumps to (e + X) mod P. Otherwise, or when S starts too early, units are added
until S is at least 640 samples plus slew/2 ahead and the copy is slewed by X.
The run is presented only while S is at least 584 samples ahead, else the
path search starts again with a new copy. The arithmetic takes 12 cycles plus
one per added unit, or at least 30 cycles plus two per unit taken off, because
(e + (SF - c) mod SF) mod P and the unit modulo P are formed one bit per
cycle. With N = 256 and M = 1,024 the first run after a hand-off then starts
832 samples plus 2 for every unit taken off, or up to 2 x unit + 1 samples
later, after the arithmetic reads ``i_index`` at every SF up to 64, against
about 2,070 samples before. At SF 1,000 a unit is a whole symbol, so the run
moves back only when that still leaves the 832 samples, and it starts between
about 1,000 and 3,000 samples after the hand-off. The copy must be
less than 64 chips past the main finger's latest chip, which holds when that
chip is at most a few cycles old. When the main finger has only a planned
chip, because it was assigned by the path search and has not started yet, the
lag is longer. The run is then not placed, and the path search goes on to the
pair test and starts again. ``a_lag_short`` checks that no run is placed with
a longer lag.

Preamble run
------------

The first path search after every hand-off is a preamble run when the code
period P is at least M - 1 chips. The preamble carries no data, so one dwell can correlate the whole M-chip reference
coherently, as a search run does, and a path of half the main path's
amplitude stands far above the threshold of one symbol. A symbol-anchored run
needs 16 or 32 dwells at SF 4 to 64 for the same decision.

Finger 0 is assigned with start index s\ :sub:`t` and jump phase
p\ :sub:`t` (Hand-off) and has not taken a chip when the path search starts.
Channel control copies its generator into ``GEN_ACQ``, which then shows
p\ :sub:`t`, slews the copy on by k = N/4 + e chips and presents an
``ACQ_RUN_PATH`` run of one dwell with ``whole`` = 1 (see Path mode in the
acquisition engine guide) and start index::

    S = s_t + 2 (M - 1) + 2 e

Finger 0's chip then falls on offset N/2 and offset o tests a delay of
(o - N/2)/2 chips, as in every path run. With e = 0 the first sample of
offset 0 is s\ :sub:`t`, so the run reads only samples taken with the
hand-off's carrier word. e is the smallest move that presents the run at
least 656 + N/8 samples ahead of ``i_index``, which covers the long start, the
slew and the steps around it. It is 0 for M of 512 or more and grows as M
shrinks (434 chips at M = 64 in ``dwell_paths_sf4_m64``). The remaining slack of the hand-off
(``i_slack_left``) gives s\ :sub:`t` - ``i_index``, so every step of the plan
is narrower than 21 bits, and the 48-bit start index is formed in two halves.
The run is presented only while S is at least 584 samples ahead. When e would
exceed 1,023 chips, or the copy no longer shows p\ :sub:`t` because finger 0
has started, the preamble run is dropped and the symbol-anchored search
begins.

With P below M - 1 the reference repeats the code, and the main path's side
lobes then add up coherently over the repeats like a path. In
``top_random_s81`` (SF 4, P = 58, one path) such a run gave a finger with no
path and 2 bit errors, so channel control begins with the symbol-anchored
search instead. Its data changes only the sign of the cross term between the
two symbols that a window spans, not the energy of each partial correlation,
so with a short code the side lobes of the main path still add up over the
run (see Limitations).

The peaks of a preamble run are tested against ``path_thresh`` itself, the
threshold of one symbol (c\ :sub:`n` = 65,536 in Symbols of a path run), and
every passing peak is then handled as those of any other path run. For a path
W chips behind the main path the run reads M + k + W chips from finger 0's
first chip on, 1,120 chips with the default search and ``path_window`` = 32. The preamble length for this is given in the interface
specification (Preamble length). A shorter preamble puts the end of the run
on the unique word and the data, whose chips are modulated, so a path then
seldom passes and the run only delays the symbol-anchored search by about
2M + N samples.

Carrier check
-------------

The preamble run also checks the carrier word of a hand-off of a periodic
search with N below 2P. The search can then hand off from a cell
that the burst only partly fills, and at small M the three bins of a whole
cell lie so close that noise moves the fraction by most of a bin. The engine
keeps two cells over all 16 bins of that run (see Results in the acquisition
engine guide):

- ``centre``, the strongest cell of offsets N/2 - 1 to N/2 + 1. Finger 0's
  chip lies at offset N/2, so this cell holds M chips of the burst, even when
  the search met the burst while it was still filling the filter. It reads
  them from N/4 + e chips after finger 0's first chip on (see Preamble run).
- ``strongest``, the strongest cell of all N offsets. On a second path of the
  burst it reads that path's chips at the same place in the burst as the
  centre cell reads finger 0's.

Channel control checks the first path result after the hand-off when all of
these hold:

- the run is a preamble run,
- its centre cell is valid and not flat,
- N is below 2P and the search is periodic (the growth rule of Search does
  not apply).

The check averages up to three estimates of the carrier, each weighed by the
energy of its cell against the noise sum of its own result. The preamble run
requantizes its samples three bits more coarsely than the search (see Samples
and offsets in the acquisition engine guide) and has one dwell where the
search round has K\ :sub:`1`, so raw energies do not compare. A cell's weight
is therefore its energy times the noise sum of the other result, which gives
each estimate about the share that the inverse of its variance calls for.

.. list-table::
   :header-rows: 1

   * - Estimate
     - Used when
     - Weight
   * - Word in use at the run's result (the hand-off's word, with the FLL's
       pull-in so far)
     - The centre cell has not grown (below)
     - E\ :sub:`handoff` x noise_sum_run / 4
   * - Centre cell
     - It is not flat
     - E\ :sub:`centre` x noise_sum_handoff
   * - Strongest cell
     - It is valid, not flat and more than two offsets from the centre cell
     - E\ :sub:`strongest` x noise_sum_handoff

Both noise sums are first shifted right together until the larger fits in 16
bits, so every weight takes one 16 x 16 multiply. The hand-off's estimate
counts at a quarter of its weight. At the reset ``AGC_TARGET`` and
``IN_SHIFT`` the clamp of ±7 of the search takes most samples, and a clamp on
each rail turns the phase of a cell whose amplitude varies from chip to chip,
which widens the spread of the hand-off's estimate. The run's requantizer is
three bits coarser and seldom clamps (see Samples and offsets in the
acquisition engine guide), so the run's estimates do not share that spread.
The factor of one quarter is not derived from the spread. It rests on 60
random draws of each weight, one half and one quarter, of the two cases of
``top_paths_freq_word_m128_fll_dqpsk`` and ``_fll_off_dqpsk`` at 10 dB chip
SNR with preambles of 1.2 times the formula plus 200 chips, at the reset
``AGC_TARGET`` and ``IN_SHIFT``. Over the 480 words of each, the rms error
was 0.119 bin at one half and 0.118 at one quarter, and the largest 0.531
and 0.385 bin (``top_paths_freq_word_m128_fll_off_dqpsk_s2050`` is the draw
that one half puts beyond half a bin). The draws were run with a sweep
script that is not part of the project, and other levels, codes and segment
counts were not tried. A strongest
cell within two offsets of the centre cell lies on the same path and is left
out, as is the strongest cell of a single path, which is the centre cell
itself.

The run's centre cell counts as grown when::

    E_centre x noise_sum_handoff > 2 x E_handoff x noise_sum_run

with the shifted noise sums. The hand-off then came from a part-filled cell,
whose bin can lie several bins from the carrier, and its estimate is left out.
A whole hand-off cell stays below this in every top test (1.84 to 1.90 at
M = 512 and 12 dB chip SNR in ``top_carrier_fll_m512_p511``, 0.89 to 1.16 at
M = 128 and 6 dB in ``top_rate_24``). A cell two thirds filled, as a round
with N just below 2P meets it, lies at 5.5 to 6.4 in ``top_random_s90``. These ratios
were read with the preamble run two bits coarser than the search and were not
read again with three.

The bin b of a run cell and its fraction f, taken by two more
``snf_dwell_fraction`` units as in Hand-off, give the carrier's offset from
the words that the cell was read with as b x 2\ :sup:`21` + f x
2\ :sup:`14`, with b read as a signed 4-bit bin. With the FLL on, the word
moves while the run reads the cell, by a small part of its error at each
dump, and the bin then measures the carrier against the mean of those words.
Channel control therefore notes ``i_freq`` at the middle sample of the centre
cell, S - M + 1 + N/2 with S the run's start index, and takes that word for
both run cells. The sample is counted down from the lead S - ``i_index``
that the plan hands over when the run is presented. It is still ahead then,
because it lies M - 1 + N/2 + 2e samples after finger 0's first chip and the
slew and the steps from the plan to the run take fewer (``a_middle_ahead``).
With the FLL off the noted word is the word in use.

Each run cell gives the carrier against the word in use at the result as
d = (noted word - word at the result) + b x 2\ :sup:`21` + f x 2\ :sup:`14`,
taken modulo 16 bins as a signed value, because the run sees the carrier
modulo 16 bins as the search does. The weights are summed, the sum is shifted
to 16 bits, and a restoring divide of 9 steps gives the shares a\ :sub:`c`
and a\ :sub:`s` of the centre and strongest cells in 1/256. The move is
a\ :sub:`c` d\ :sub:`c` + a\ :sub:`s` d\ :sub:`s`, with d taken to 2\ :sup:`9`,
so the hand-off's estimate enters with the share that is left and a move of
0. The new word is the word in use plus the move, placed within -8.5 to +7.5
bins of ``search_centre``, the range of a hand-off word.

Channel control sets the carrier word to it with ``carrier_cmd.set_valid``
when

- the FLL is not running (``FLL.DUMPS`` 0, or its pull-in has ended, with
  ``o_fll_running`` of the carrier unit low), whatever the move, because
  nothing else moves the word before the unique word, or
- the FLL is running, the centre cell has grown, and the move exceeds half
  a bin (2\ :sup:`20`).

Only the second case pulses ``carrier_cmd.fll_start`` in the same cycle, so
the FLL pulls in again over its whole pull-in of F chips from the new word
after a part-filled hand-off, which comes early in the burst (see below). A
running FLL keeps the word of a whole hand-off cell, because a set would stop
its pull-in and a restart late in the preamble would run its dumps into the
unique word. Such an FLL has taken dumps since finger 0 started and pulls
the word in from the hand-off's error. A set after the pull-in leaves the FLL
stopped.

The set comes 26 cycles after the run's ``done``, with one add, compare or
16 x 16 multiply per step. The weights take 19 cycles beside the fractions,
which take 12 or less. Nothing is set when a
``uw_found`` pulse, a release or a new search comes first, because the AFC
then owns the word.

The check and the pull-in that follows it need a preamble longer than the
periodic formula of the interface specification in some configurations (the
bound of the carrier check in Preamble length there), for two cases.

A part-filled cell ends less than M chips after the first chip of the burst,
and finger 0 starts at most N/2 + h chips after it, with h the hand-off time
(31 chips at one sample per cycle and 16 at one every other cycle for a jump
of up to 22 cycles, see Preamble length). The run's last sample lies N/2 + e chips after finger 0's
first chip plus the M chips of the reference, so it comes before
2M - 1 + N + h + e chips. The result takes 25 cycles and the check 26, c = 26
chips at one sample per cycle and 13 at one every other cycle, rounded up,
and the FLL then needs F chips from the new word. The pull-in therefore ends
before the unique word when the preamble is at least 2M + N + F + h + e + c
chips.

The latest hand-off that the periodic formula allows ends its deciding dwell
M + (N/2)G chips after the first chip of the burst, with
G = (ceil(2P/N) + 1)K\ :sub:`1` + K\ :sub:`2` + ... + K\ :sub:`L`, and its
run's last sample comes M + N/2 + h + e chips later. The run reads preamble
chips only, and a new word is in place before the unique word, when the
preamble is at least the periodic formula with F replaced by
max(F, M + h + e + c). After such a hand-off a set with the FLL on can leave
less than F chips of pull-in (see Limitations).

e is at most 658 + N/8 - 2M chips, because the plan moves the run on only by
the lead it lacks, 656 + N/8 samples less the 2(M - 1) of the reference, and
finger 0 has not started when the plan reads the slack. It is 0 for M of 512
or more.

Symbols of a path run
---------------------

One symbol is too short a reference below about 1,024 chips. A path of
amplitude g beside a main path of amplitude 1, with noise of power
σ\ :sup:`2` per chip relative to the main path, raises its cell above the
mean cell by a factor of about 1 + ρ per symbol, with ρ = (L - 1)
g\ :sup:`2` / (1 + g\ :sup:`2` + σ\ :sup:`2`) and L the chips of the symbol.
The mean cell holds the path's own chips too, hence L - 1, which matters at
SF 4. The sidelobes of the main path grow with its peak, so that ratio does
not improve with more symbols. Only the spread of the noise cells around
their mean shrinks. A path run therefore adds the cell energies of many
distinct symbols noncoherently and compares them with a threshold that is lower the more
symbols are summed.

The acquisition engine (see Path mode in the acquisition engine guide) puts
one symbol in every 64-chip segment when SF is 4, 8, 16, 32 or 64 and divides
N/2, and then a dwell adds s = min(M/64, N/(2 SF)) symbols that no other
dwell of the run has seen. For any other SF a dwell adds one symbol of
L = min(SF, M) chips, and s = 1. A dwell then correlates c = s x SF chips,
or L chips with one symbol a dwell. K\ :sub:`p` is the smallest power of two
with K\ :sub:`p` x c >= 2,048 chips with a symbol in every segment, and
>= 1,024 chips with one symbol a dwell, at most 32, and at most 16 for N
above 256, 8 above 512 and 4 above 1,024, so that the dwells of a run take
about 8,192 samples at most. The threshold counts the n = K\ :sub:`p` x s
distinct symbols of the run. T\ :sub:`p` is ``path_thresh`` x c\ :sub:`n`,
rounded up to the next 1/256, with c\ :sub:`n` from the table below for the
largest power of two at or below n, and from its last column with a symbol in
every segment. Both follow ``sf``, ``acq_segments`` and ``acq_window`` three
cycles after they change.

.. list-table::
   :header-rows: 1

   * - n (symbols)
     - c\ :sub:`n` (x 2\ :sup:`-16`)
     - T\ :sub:`p` at the reset ``path_thresh``
     - c\ :sub:`n` with a symbol in every segment
     - T\ :sub:`p` with a symbol in every segment
   * - 1, 2
     - 65,536
     - 10.000
     - -
     - -
   * - 4
     - 41,324
     - 6.309
     - 46,490
     - 7.098
   * - 8
     - 27,635
     - 4.219
     - 31,090
     - 4.746
   * - 16
     - 19,712
     - 3.008
     - 22,176
     - 3.387
   * - 32
     - 14,993
     - 2.289
     - 16,868
     - 2.574
   * - 64
     - 12,093
     - 1.848
     - 13,605
     - 2.078
   * - 128
     - 10,259
     - 1.566
     - 11,542
     - 1.762
   * - 256
     - 9,069
     - 1.387
     - 10,203
     - 1.559
   * - 512
     - 8,281
     - 1.266
     - 9,317
     - 1.422

With N = 256 and M = 1,024 this gives the runs below. A dwell with one
symbol in every segment takes 256 samples, and a dwell with one symbol takes
2A samples (see Path mode in the acquisition engine guide), at least 256.

.. list-table::
   :header-rows: 1

   * - SF
     - s
     - K\ :sub:`p`
     - n
   * - 4
     - 16
     - 32
     - 512
   * - 8, 16, 32, 64
     - 16, 8, 4, 2
     - 16
     - 256, 128, 64, 32
   * - Any other SF below 64
     - 1
     - 32
     - 32
   * - Any other SF from 64 to 127
     - 1
     - 16
     - 16
   * - 128 to 255
     - 1
     - 8
     - 8
   * - 256 to 511
     - 1
     - 4
     - 4
   * - 512 to 1,023
     - 1
     - 2
     - 2
   * - 1,024 and above
     - 1
     - 1
     - 1

A run at SF 4 takes 8,192 samples, which is 1,024 symbols of the burst, and a
run at SF 8 to 64 takes 4,096 samples, which is 256 symbols at SF 16.

A REACQ run (see Lock loss and reacquisition) looks for the path that the
channel tracked, which comes back alone at the power it had, so its cell
stands far higher above the mean cell than that of a second path. K\ :sub:`r`
is found as K\ :sub:`p` is, with an eighth of the chips (256 with a symbol
in every segment, 128 with one symbol a dwell) and the same upper bounds,
and T\ :sub:`r` is taken from the table above for its n = K\ :sub:`r` x s
symbols. ``python3 dv/model/path_stats.py --reacq --delay -2 --pulse rc
--segments 8`` runs the model on one path 2 chips from the main finger's old
position at N = 256 and M = 512. In 20 runs at each point the path passed
every run and no other cell passed. The table gives the path's cell over the
mean cell, as the mean and the lowest.

.. list-table::
   :header-rows: 1

   * - SF
     - K\ :sub:`r`
     - n
     - T\ :sub:`r`
     - Path cell at 10 dB
     - Path cell at 0 dB
   * - 4
     - 8
     - 64
     - 2.078
     - 4.549 (4.359)
     - 2.708 (2.443)
   * - 16
     - 2
     - 16
     - 3.387
     - 16.54 (15.44)
     - 8.863 (7.359)
   * - 64
     - 2
     - 4
     - 7.098
     - 47.61 (45.65)
     - 28.43 (26.21)

At SF 16 and -3 dB chip SNR the path passed 40 runs of 40 with a lowest cell
of 4.636, against 36 of 40 for runs of one dwell (T = 4.746). A REACQ run at
SF 4 with M = 512 still takes 3,072 samples of the burst (384 symbols).

The table is worked out for a cell made mostly of the main path's own chips.
With one carrier phase and ±1 chips that sum is real, so its energy in one
symbol is a chi-square of one degree of freedom with mean μ rather than the
exponential of complex noise. The sum of n symbols, with new chips and noise
in every symbol, then follows a Gamma distribution with shape n/2 and mean
n μ, which is what the mean cell (``noise_sum`` / 16N) estimates. A cell
passes with probability::

    Pfa = P(Gamma(n/2, 1) >= n/2 x T)

c\ :sub:`n` is the T that gives Pfa = e\ :sup:`-10` = 4.5 x 10\ :sup:`-5`,
divided by 10 and rounded up. That is the false-alarm rate of one symbol of
complex noise at the reset value 10.0, and for n = 2 the two coincide. With
±32 chips (129 offsets of bin 0) a path run takes a noise cell about once in
170 runs. A ``path_thresh`` other than the reset value scales every
T\ :sub:`p` in proportion, which keeps the order of the false-alarm rates but
not their exact values.

The script ``dv/model/path_stats.py`` measures the cells as the engine forms
them, with the fixed-point model. The figures of this section, from the
script and from monitors alike, were measured with path runs two bits
coarser than the search (``--in-shift 6`` at the reset ``IN_SHIFT``), the
shift of every path run but the preamble run. Figures of the preamble run
were not measured again with its three bits, except where the shift is
named. Fed complex Gaussian noise at the AGC target,
requantized as a path run does, the bin-0 cells over the mean cell follow a
Gamma distribution whose shape k, fitted to their mean and variance over 50
runs of N = 256 and M = 1,024 (100 at SF 4 and 8), is given below. The requantization and the
rounding of the cells narrow the spread a little, and at SF 16 to 64 the
symbols that several dwells see widen it. k stays at or above n except for
one symbol a dwell at SF 10, where it is 30.8 for n = 32. The
empirical rate at the fitted 10\ :sup:`-3` point checks the fit. On noise
alone the shape is therefore about twice that of the table, and a noise cell
passes T\ :sub:`p` with a probability far below e\ :sup:`-10`.

.. list-table::
   :header-rows: 1

   * - SF
     - K\ :sub:`p`
     - n
     - Symbols summed
     - k on noise
     - T at e\ :sup:`-10` for k
     - T\ :sub:`p`
     - Rate at the fitted 10\ :sup:`-3` point
   * - 4
     - 32
     - 512
     - 512
     - 617
     - 1.165
     - 1.422
     - 1.3 x 10\ :sup:`-3`
   * - 8
     - 16
     - 256
     - 256
     - 282
     - 1.250
     - 1.559
     - 1.1 x 10\ :sup:`-3`
   * - 16
     - 16
     - 128
     - 256
     - 154
     - 1.347
     - 1.762
     - 0.7 x 10\ :sup:`-3`
   * - 32
     - 16
     - 64
     - 256
     - 78.5
     - 1.504
     - 2.078
     - 0.9 x 10\ :sup:`-3`
   * - 64
     - 16
     - 32
     - 256
     - 38.6
     - 1.756
     - 2.574
     - 1.0 x 10\ :sup:`-3`
   * - 10
     - 32
     - 32
     - 32
     - 30.8
     - 1.865
     - 2.289
     - 0.9 x 10\ :sup:`-3`
   * - 100
     - 16
     - 16
     - 16
     - 16.5
     - 2.269
     - 3.008
     - 1.1 x 10\ :sup:`-3`
   * - 1,000
     - 2
     - 2
     - 2
     - 2.0
     - 6.383
     - 10.000
     - 0.9 x 10\ :sup:`-3`

The real sum is the case that binds. Beside a strong main path and with
the raised-cosine pulse of the transmitter and the receive filter, the cells of
whole-chip delays stand above the mean cell, because the half-chip cells hold
less of the main path's energy and pull the mean down. With one path at 20 dB
the whole-chip cells averaged 1.22 times the mean cell at SF 4, 1.20 at SF 8
and 1.16 at SF 16, and at 6 dB 1.11 at SF 4 and 1.07 at SF 16
(``path_stats.py --one-path --pulse rc``, four runs each). The last column of the c\ :sub:`n` table
allows for this bias with a factor of 9/8. Runs with a symbol in every
segment correlate 2,048 chips, so that at SF 4 the narrower spread of 512
symbols leaves room for the factor. With 16 dwells and no factor (T\ :sub:`p`
= 1.387), read with a monitor in a scratch build, cells more than 1.5 chips
from every path reached 1.44 times the mean cell in ``top_backpressure`` (SF
4, one path, 10 dB) and got a second finger, while the second path of
``top_path_sf4_d3``, ``_d17`` and ``_d31`` stood 1.43 to 1.65 times the mean
cell. With 32 dwells the path's cells in those tests stood 1.48 to 1.67 times
the mean cell and the strongest other cells of ``top_backpressure`` 1.29 to
1.35 (from an earlier monitor), against T\ :sub:`p` = 1.422.

The pulse gives the main path a side lobe 1.5 chips either side, at -15.8 dB
(0.162 in amplitude) for a raised cosine of roll-off 0.35. Its cell has the
ρ of a path of that amplitude, and a run of many symbols would pass it, so a
candidate within 1.75 chips of an assigned finger is refused while the run
shows that finger's own cell at least as strong (Path search).
The side lobes 2.5 chips away are at -24.9 dB.

At the operating points of the top-level path tests (second path at half
amplitude) and of ``make target-rake`` (two equal paths), ``path_stats.py
--pulse rc`` runs the model on the main path, a second path of amplitude g
and noise, with the raised-cosine pulse, random QPSK data and a code of period
1,023 as in those tests. The table gives the second path's cell over the mean
cell, as the mean and the lowest of 12 runs, the share of the runs in which it
passed T\ :sub:`p`, and the highest cell more than 1.5 chips from both paths.
No such cell passed.

.. list-table::
   :header-rows: 1

   * - Case
     - Chip SNR
     - K\ :sub:`p`
     - T\ :sub:`p`
     - Path cell over the mean (lowest)
     - Pd of one run
     - Highest other cell
   * - SF 4, g = 0.5, 3 chips
     - 12 dB
     - 32
     - 1.422
     - 1.617 (1.491)
     - 1.00
     - 1.272
   * - SF 4, g = 0.5, 17 chips
     - 12 dB
     - 32
     - 1.422
     - 1.620 (1.555)
     - 1.00
     - 1.269
   * - SF 4, g = 0.5, 31 chips
     - 12 dB
     - 32
     - 1.422
     - 1.634 (1.549)
     - 1.00
     - 1.269
   * - SF 4, g = 0.5, 3 chips (``top_sf4_rate1_two_paths``)
     - 10 dB
     - 32
     - 1.422
     - 1.606 (1.479)
     - 1.00
     - 1.267
   * - SF 16, g = 0.5, 17 chips
     - 6 dB
     - 16
     - 1.762
     - 3.316 (3.172)
     - 1.00
     - 1.473
   * - SF 64, g = 0.5, 17 chips
     - 0 dB
     - 16
     - 2.574
     - 6.746 (5.290)
     - 1.00
     - 1.496
   * - SF 1,000, g = 0.5, 17 chips
     - -6 dB
     - 2
     - 10.000
     - 42.65 (30.28)
     - 1.00
     - 6.047
   * - SF 16, g = 1, 3 chips (rake target)
     - -2 dB
     - 16
     - 1.762
     - 5.083 (4.383)
     - 1.00
     - 1.457

The path-search time is counted from the assignment of finger 0 at the
hand-off to the first chip of a finger on the second path. At one sample per
cycle with M = 1,024 and N = 256 the preamble run is taken 142 samples after
the assignment, its result comes at 2,480 samples, the finger on the path is
assigned at 2,678 and takes its first chip at 3,584, whatever the SF. The
first symbol-anchored run follows the preamble run and starts 3,588 to 3,620
samples after the assignment at SF 4 to 64 and 4,052 at SF 1,000, and its
result comes K\ :sub:`p` dwells and about 28 samples later. These times were read with ``+trace=3`` in the tests below, in
which the preamble run found the path. The interface specification (Path
search) gives them with the probability of finding the path in one run.

.. list-table::
   :header-rows: 1

   * - Test
     - Chip SNR
     - K\ :sub:`p`
     - Preamble result (samples)
     - Finger's first chip (samples)
     - First symbol-anchored result (samples)
     - Before the preamble run, finger assigned (samples)
   * - ``top_path_sf4_d17`` (SF 4)
     - 12 dB
     - 32
     - 2,480
     - 3,584
     - 11,836
     - 9,400
   * - ``top_path_sf16_d17`` (SF 16)
     - 6 dB
     - 16
     - 2,480
     - 3,584
     - 7,764
     - 5,336
   * - ``top_path_sf64_d17`` (SF 64)
     - 0 dB
     - 16
     - 2,480
     - 3,584
     - 7,732
     - 5,370
   * - ``top_path_sf1000_d17`` (SF 1,000)
     - -6 dB
     - 2
     - 2,480
     - 3,584
     - 6,352
     - 3,480 to 5,480

The last column gives the assignment from the first symbol-anchored run
before the preamble run was added, when that run started 982 to 1,046 samples
after the hand-off at SF 4 to 64. With a preamble too short for the preamble
run, the symbol-anchored search now starts about 2,600 samples later than it
did then. A finger assigned after the unique word still adds to the data, but
the unique word is read from the main finger alone (see the symbol unit
guide), so only a path found in the preamble helps it, by taking the main role
when it is the stronger one (see Main finger). K\ :sub:`p` does not
follow the burst length, because fewer dwells would need a higher threshold,
which the path cell at SF 4 (about 1.6 times the mean cell) does not reliably
reach.

A symbol phase command from the symbol timing loop moves ``GEN_ACQ`` along
with every other generator, so a command that arrives between the copy and
the run takes the copy off the boundary. The run is therefore presented only
while ``GEN_ACQ`` still shows ``chip_in_sym`` 0. Otherwise the path search
starts again with a new copy, which lands on the boundary the command has
moved. ``GEN_ACQ`` shows a command two cycles after it is given, so channel
control also takes the command pulse itself (``i_sym_phase``) and does not
present the run in the cycle of a command or in the cycle after it. A jump holds ``GEN_ACQ``, so a
command given during the jump does not reach it, and the jump itself sets
``chip_in_sym`` to 0. Channel control therefore presents the jump only while
``GEN_ACQ`` still shows the copied ``chip_in_sym``, and it watches the chips of
the main finger from the jump on. A chip whose ``code_phase`` follows the one
before but whose ``chip_in_sym`` does not marks a command, and the run is then
not presented and the path search starts again. A command given after the
engine has taken the run moves ``GEN_ACQ`` but not the run, because the engine
counts the symbols of the run from the boundary it was taken on (see Path mode
in the acquisition engine guide). The run finishes on those symbols, and the
next path search copies the moved frame from the main finger.

The slew is the representative of (target phase - copied phase) mod P
nearest to an estimate taken from the main finger's latest chip, the path
delay and the copy offset. The estimate is good to about 2 chips, so the path
search needs P of at least 8 chips. Finger timing is compared over at most
2\ :sup:`29` samples, and a larger distance counts as no relation.

Main finger
-----------

The hand-off makes finger 0 the main finger, and the acquisition can hand off
on a weaker path when the stronger one arrives later in the window. The
preamble run therefore also compares the two paths. Its cell of the main path
is the strongest entry of the peak list within one chip (2 offsets) of N/2,
or 0 when the list holds none. When the run gives a finger to a candidate whose
energy is above that cell, the new finger takes the main role at its first
chip. ``o_main_finger`` changes in the cycle after that chip is on
``i_finger_status``, and ``carrier_cmd.discard`` is pulsed in the same cycle, so
the FLL starts a new sum on the new finger. On equal energies, as with two
saturated cells, the main finger stays.

The move is made only while burst framing searches for the unique word, from
``in_burst`` up to ``uw_found``. The symbol unit carries its hypothesis
decisions across the move, so a word that has begun on the old finger is not
lost (symbol unit guide, Timing hypotheses). After ``uw_found`` the symbol
frame, the boundary bank and the time stamp follow the main finger, so a
pending move is dropped. It is also dropped in REACQ and
when the new finger is released first. Other than in a fade check (see Fade
check), a symbol-anchored run never moves the main finger.

Disable
-------

When ``ctrl.enable`` falls in any state other than IDLE, the open run is
aborted with ``o_acq_abort`` (a command still waiting for ``ready`` is
delivered and aborted in the cycle after), the release sequence runs with
``carrier_cmd.restore``, and the state is IDLE 4 cycles later. Enabling again
starts a new search as described above.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``acq_levels``
     - L, 1 to 8
   * - ``level[l].dwells``, ``level[l].thresh``
     - K and T of each level
   * - ``acq_window``, ``acq_segments``, ``code_period``
     - N, M and P of the detection, placement and hand-off arithmetic
   * - ``triggered``
     - Fixed reference, and every verify level placed from idle
   * - ``sf``
     - Symbol boundary and number of symbols of a path run, with M and N
   * - ``search_centre``
     - Carrier word of bin 0
   * - ``path_thresh``, ``path_window``
     - Path search threshold of one symbol and window in chips
   * - ``reacq_window``, ``reacq_timeout``
     - Window in chips and timeout in main-finger symbols for REACQ
   * - ``lock_max``
     - Lock count at which a finger holds its path, for the return from
       REACQ to TRACK

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_gen_held``, ``a_acq_held``
     - A command is neither dropped nor changed before ``ready``
   * - ``a_load_free``, ``a_gen_slot_free``
     - No command is loaded into a full slot
   * - ``a_abort_alone``
     - No abort while a command waits for ``ready``
   * - ``a_queue_depth``
     - At most two runs open (one running, one queued)
   * - ``a_state_legal``, ``a_step_legal``
     - Legal state, and IDLE exactly when the sequencer is idle
   * - ``a_no_strobe_in_jump``
     - No chip of a finger within J + 1 cycles of its generator's jump
   * - ``a_one_finger_command``
     - Never an assignment and a release in one cycle
   * - ``a_best_on_handoff``
     - A chosen candidate exists whenever one passed
   * - ``a_main_assigned``, ``a_main_kept``
     - The main finger is assigned while tracking
   * - ``a_no_triggered_queue``
     - In triggered mode a verify run is presented only when placed
   * - ``a_next_behind_own``
     - No level is queued past level L
   * - ``a_one_slot_user``, ``a_verify_forwarded``
     - Path runs are requested only while tracking, and verification commands
       only in the steps that pass them to the slots
   * - ``a_compare_taken``, ``a_compare_kept``
     - A compare result comes only in a step that waits for one, and a result
       in a held cycle is taken in the next cycle
   * - ``a_gain_positive``, ``a_lag_short``
     - Every placement step gains time, and a path run is placed only with the
       copy close to the main finger's latest chip
   * - ``a_jump_reduced``
     - The jump of a path run goes to a phase below the code period
   * - ``a_span_symbols``, ``a_span_thresh``
     - A path run has a power of two of dwells, at most 32, and its
       threshold never exceeds ``path_thresh``
   * - ``a_reacq_shorter``
     - A REACQ run has no more dwells than a path run
   * - ``a_start_idle`` (sub-units)
     - No start while a sub-unit is busy
   * - ``a_thresh_held``, ``a_window_held`` (``snf_dwell_detect``)
     - The threshold and N stay stable while a detection test uses them
   * - ``a_phase_reduced``
     - The jump phase is below the code period
   * - ``a_within_half_bin``, ``a_remainder_below``
     - The carrier fraction is at most half a bin, and its divide keeps the
       remainder below the denominator
   * - ``a_gap_bound``, ``a_first_dump``, ``a_quotient_fits``
       (``snf_dwell_bias``)
     - Finger 0 starts less than 64 samples ahead of the new word, every
       lagging chip lies in the first dump, and the bias fits 12 bits
   * - ``a_low_first`` (``snf_dwell_add``)
     - The high half of an index add follows its low half in the next cycle

Verification
------------

``dv/unit/tb_dwell.sv`` places ``snf_dwell`` among behavioural neighbours.
The acquisition engine model runs streams of rounds, queues one command
behind an open run and hands over at a dwell boundary or at the round's own
end, answers with prepared peak lists after 100 to 400 cycles (or puts peaks
on simulated paths in path runs), and reports no capture for a candidate left
out of a verify mask. The generator model has a random ``ready``, jumps that
stay busy for up to 128 cycles, and copies and slews that keep a chip count,
symbol counter and slew time per generator. The finger model takes a chip
every two samples from the start index with a chosen lock state, lock count,
NCO word and timing offset, and a driver pulses the burst events.

The engine model checks every command it takes. A queued verify must carry
the locations of the last round or of the running level, a command taken
after a result it was not built for must be aborted in the next cycle, a
timed verify must start at
s\ :sub:`L` + 2((R - p\ :sub:`L`) mod P) modulo 2P and at least 576 samples
ahead, and a path run must start on a symbol boundary after its slew with the
main path exactly on offset N/2. A run placed with a jump must have the
jump's phase equal to the copied epoch plus the move implied by its start
index, modulo P, and that move must land on chip 0 of a symbol of the main
path, counting every symbol phase command given since the copy. A preamble
run must be the first path run after a hand-off, have one dwell, be slewed N/4
to N/4 + 1,023 chips past finger 0's copied chip with no jump, put that chip
exactly on offset N/2 and start at least 576 samples ahead. The bench moves the
planned peaks of a preamble run onto ``path_thresh``, keeping each on its side
of the threshold, and those of a REACQ run onto T\ :sub:`r`, each by its own
margin. A path run presented and taken in REACQ must have K\ :sub:`r`
dwells, one presented and taken outside it K\ :sub:`p`, unless the bench's
own model of the fade check is open (from an entry to REACQ or a fall of the
main finger's lock count from ``lock_max``, to a change of main finger, a
burst end or a path result with the main finger at ``lock_max`` and no
side-lobe cell over twice its own cell), which asks for K\ :sub:`r`. A
result with an entry in the own cell may have closed the check, so after one
either length is accepted. A run of
K\ :sub:`p` dwells still open in the engine model when the channel enters
REACQ must be aborted in the cycle the state shows REACQ. The tests
(``make test K=dwell_``) check the arithmetic and the cycle timing of the
search, hand-off, burst end, lock loss and REACQ sequences given above. No test reaches the candidate age limit of
the hand-off, the 2\ :sup:`29`-sample range of the finger comparison or the
slack limit of a path slew, which are design values only.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``dwell_level1``
     - Twelve level-1 hand-offs at three code periods and random segments,
       centre and bins, checked against the bench's own s\ :sub:`c`,
       p\ :sub:`c`, k, jump phase and carrier word. One round without a
       detection first, which must stay in the same stream, and one hand-off
       whose jump is held long enough to be computed again.
   * - ``dwell_level1_wrap``
     - The same with the sample index crossing 2\ :sup:`48`
   * - ``dwell_level1_half``
     - The level-1 hand-offs with the sample index moving every second cycle,
       where the start index must lie at most A + 2 = 41 samples ahead at the
       assignment and at least B = 3
   * - ``dwell_tree3``
     - Three levels: a false alarm dies at level 2, the search restarts with
       a new stream, then a true candidate passes all levels. Levels 2 and 3
       must be queued at the round's locations.
   * - ``dwell_bursts``, ``dwell_bursts_m128``
     - Ten bursts ending in every kind of end event, with the guard time,
       releases, restore, generator reset and first run timed. The first
       search after every end must be timed to start exactly max(2M, 640)
       samples after the index of the end event, at M = 1,024 and at M = 128
       (where 640 applies), and every other search must be untimed.
   * - ``dwell_lockloss``
     - Lock loss outside a burst, REACQ with relock, REACQ with timeout. A
       lock count below ``lock_max`` must leave the channel in REACQ, and
       short locks in REACQ must not restart the timeout.
   * - ``dwell_lock_ending``
     - Lock loss in a burst while burst framing shows ``ending``, then in the
       next burst before it. The first must leave the channel in TRACK with
       no event, and the second must enter REACQ.
   * - ``dwell_disable``
     - Disable during a run and while tracking
   * - ``dwell_detect``
     - Forty rounds of random peaks at random thresholds and windows around
       the detection edge, some exactly on it, with the verify mask and
       locations of every queued level 2 checked
   * - ``dwell_reload``, ``dwell_reload_short``
     - A level 2 overtaken by the next round and a level 3 overtaken by the
       end of level 2, both aborted and placed again with a start index, at
       P = 1,023 with M = 1,024 and at P = 127 with M = 128
   * - ``dwell_triggered``
     - Triggered mode with three levels: the stream is aborted, and levels 2
       and 3 are placed from idle on the candidates' offsets, each after a
       one-chip move of ``GEN_ACQ``
   * - ``dwell_fraction``
     - ``snf_dwell_fraction`` alone on 20,000 random and corner cells, checked
       bit-exact against the model by ``dv/model/check_fraction.py``, and each
       result 12 cycles after the start, or 9 when the fraction is 0 by the
       rules of Hand-off or half a bin. The hand-off tests above also give
       every peak random neighbours and check the carrier word with the
       bench's own parabola, its cycle after the result and the FLL bias of
       every hand-off with the bench's own sum of FLL bias.
   * - ``dwell_growth``
     - With N = 256 over P = 127, rounds that grow by more than 1.5 times are
       refused and the first round within 1.5 times of the one before is
       handed off, the first round of a new stream waits for the second, a
       passing weaker peak of a growing round is not handed off, and with N
       below 2P the first pass is handed off
   * - ``dwell_carrier_check``
     - Sixteen hand-offs at M = 1,024 and N = 256 over P = 1,023, each
       followed by a preamble run with a random centre cell, stronger or
       weaker than the hand-off's cell, and a strongest cell that is the
       centre cell, lies next to it, lies on another path or is flat, whose
       result comes after the run's last sample, with the FLL off: the
       carrier word must be set once, to the bench's own average of the
       word at the result and the bin and parabola offsets of the cells
       (from the word at the centre cell's middle sample), with the bench's
       weights, within -8.5 to +7.5 bins of the search centre, 30 cycles
       after the result (26 when both fractions skip their divide). The FLL
       start must come with it only for a grown cell and a move beyond half
       a bin. Nothing may be set for a flat centre cell without a usable
       strongest cell or a unique word found before the run's result.
   * - ``dwell_carrier_check_m128``
     - The same at M = 128, where every preamble run is moved on (e > 0)
   * - ``dwell_carrier_check_whole_window``
     - The same at M = 128 with N = 256 over P = 127, where nothing may be set
   * - ``dwell_carrier_check_fll1``, ``dwell_carrier_check_fll4``
     - The same at M = 1,024 with pull-ins of 64 and 256 chips, with the
       run's noise sum drawn from a quarter to twice the hand-off's. In every
       third burst and in the two bursts below the bench holds
       ``i_fll_running`` high, and the word must then be set only for a grown centre cell and a move of more
       than half a bin. One such burst places the estimate exactly half a bin
       from the word and must be left alone, another 0.53 bin from it and
       must be set.
   * - ``dwell_carrier_check_drift``, ``dwell_carrier_check_drift_half``
     - The same with the bench's carrier word moving by 512 on every sample
       while the channel tracks, as a running FLL moves it, at one sample per
       cycle and one every other cycle, so that the word
       at the middle sample differs from the word at the result by about a
       third of a bin. The set word may differ from the bench's by the drift
       of one sample.
   * - ``dwell_flat``
     - At M = 128, a round whose only pass is flat must leave the stream
       running, and in the next round a sharp peak must be handed off ahead
       of a stronger flat one. At M = 64 a flat pass is handed off. With two
       levels a flat pass must stay out of the level-2 verify mask, and a flat
       flag in the level-2 result must be ignored.
   * - ``dwell_paths``, ``dwell_paths_short``
     - Path assignment, refusal of a path just below T\ :sub:`p`, of paths
       1.5 chips either side of the main path while the run shows the main
       path's cell and of near and far paths,
       full fingers, pair release, main-finger change with discard, REACQ
       refusal of the main finger's own path, REACQ assignment to a path with
       no cell of the main finger's own, which must take the main role with
       one release and one discard, and take-back,
       at P = 1,023 and P = 31, SF 16. Every path run must have the
       K\ :sub:`p` of its SF, M and N (K\ :sub:`r` in REACQ), and its paths
       sit just above its threshold. Every path case with P of at least M - 1 must see a
       preamble run, and every other case none.
   * - ``dwell_paths_sf4``, ``dwell_paths_sf4_m64``, ``dwell_paths_sf1000``,
       ``dwell_paths_sf65536``
     - The same at SF 4 (M = 1,024, and M = 64 with P = 127, where whole
       symbols must be added), SF 1,000 with P = 127 and SF 65,536
   * - ``dwell_paths_sf64``, ``dwell_paths_sf200``,
       ``dwell_paths_sf256_m512``, ``dwell_paths_sf16_n1928``
     - The same with 16, 8 and 4 symbols a path run, the last with 4 because
       N = 1,928
   * - ``dwell_paths_sf32_p23``, ``dwell_paths_sf17``
     - The same at SF 32 with P = 23 (a period shorter than the symbol) and
       at SF 17 with P = 1,023 (coprime). At P = 23 the path outside the
       window is placed at 37 chips, because 40 chips folds to -6.
   * - ``dwell_paths_start_sf4``, ``dwell_paths_start_sf16``
     - The path cases at SF 4 and SF 16, where the preamble run after every
       hand-off must read from at most N/2 chips (256 samples) after it (its
       start index less 2(M - 1)), and at least one symbol-anchored run must
       be placed with a jump. The first symbol-anchored run used to start 917
       to 941 samples after the hand-off in these tests.
   * - ``dwell_main_move``
     - Three hand-offs at SF 16, each with a preamble run that holds the main
       path on offset N/2 and a path 6 chips behind it. With the path's cell
       above the main one, finger 1 must become the main finger within 4
       cycles of its first chip with exactly one carrier discard. With the
       path weaker, or with ``uw_found`` before the new finger's first chip,
       the main finger must stay 0 with no discard.
   * - ``dwell_flank``
     - With finger 0 locked in TRACK, paths one chip either side must be
       refused, and a path 1.5 chips early whose run shows only a cell of a
       sixteenth of its energy at finger 0 must go to finger 1 while finger 0
       stays the main finger.
   * - ``dwell_reacq_pulse_pair``, ``dwell_reacq_pulse_compare``,
       ``dwell_reacq_pulse_pair_sf4``
     - With fingers 0 and 1 on two paths, the bench drops every lock so that
       REACQ is entered in the cycle of a compare result, in the pair test or
       in the candidate test, and checks that the two came together. The path
       search must then give a path 6 chips ahead of the main one to finger 2
       in REACQ, at SF 16 and SF 4.
   * - ``dwell_paths_sf32_p23_sym``, ``dwell_paths_sf17_sym``
     - The same with symbol phase commands (mostly one chip, some up to
       SF - 1 chips) given to every generator at random, about one in 200
       cycles, each moving the generators two cycles after it is given. The
       bench holds a command back while a run waits for ``ready`` (see
       Limitations). Every path run must still be taken on chip 0 of a symbol.
   * - ``dwell_paths_sf16_sym_late``, ``dwell_paths_sf17_sym_late``
     - A one-chip symbol phase command in the cycle before channel control
       would present every other path run, at SF 16 alone and at SF 17 with
       the random commands. Every path run must still be taken on chip 0 of a
       symbol.

Limitations
-----------

- The FLL bias assumes equal chips on a straight phase ramp. In
  ``top_preamble_256_offset`` one hand-off from a part-filled cell 3 bins off
  the carrier lagged by about half of the bias (11 units against 21), and its
  first update ended 10/4096 turn off. The cause was not traced. A carrier
  check that sets a new word while finger 0 runs restarts the FLL with no bias.
- With a short code the symbol-anchored runs can give a finger where no path
  lies, because the run's symbols reuse a few code windows and the main path's
  side lobes add up in every run. ``python3 dv/model/path_stats.py --period 127``
  passes a cell away from both paths in about 40% of runs at SF 8 and 33% at
  SF 4, against none with a period of 1,023 (``top_paths_sf8_behind8_short_code``
  reports four fingers on two paths).
- A path more than P/2 chips from the main finger, with P the code period,
  gets the delay folded into -P/2 to P/2 chips, so its finger takes the code
  phase of the path with a symbol frame a whole period away from it. When P
  is a multiple of SF the two copies give a path run the same energy and the
  finger's products belong to other symbols. The symbol unit's agreement
  check keeps the finger out of the sum (symbol unit guide, Deskew and
  combining), so the path gets a finger but adds no gain.
- The hand-off trusts the offset of the strongest cell. When that cell is
  saturated, the acquisition engine names the centre of the saturated cells
  around the path (see its Limitations). A run that saturates unevenly about
  the chip centre puts finger 0 up to one sample off, and the DLL pulls the
  error in. ``top_dll_scurve_saturated`` runs the S-curve with the DLL off at
  the reset ``MAG_SHIFT`` and finds the zero crossing at +0.0007 chip.
- The weaker finger of a pair is judged by ``lock_count`` alone.
- The flat rule catches a cell whose signal sits in one segment when that
  signal is well above the noise. Near the detection threshold the noise can
  lift a flat cell above 1.5 times its mean and a random bin is handed off,
  and noise can also refuse a filled M = 128 cell, which then waits for a
  later round. With M of 256 or more, a cell with two or three filled segments
  is not flat. The growth rule keeps such a cell from the hand-off only when
  N is at least 2P. With a smaller window the first round that holds the
  burst's code phase can come while the burst fills the filter, and its
  hand-off takes the bin from the wider main lobe and the noise of the shorter
  sum, several bins off at a high chip SNR. The carrier check corrects that
  word (the ``top_carrier`` tests), but finger 0 runs with the hand-off's
  word until the preamble run's result, about M + N/2 + e chips, and the FLL
  pull-in starts again from the corrected word.
- The carrier check takes the word at the middle sample of its cell for the
  mean of the words the cell was read with. With the FLL's reset gains each
  update moves the word by about 1/16 of its error, so the steps over the
  cell are nearly even and the middle word lies close to the mean. A loop
  with a larger
  gain (small ``FLL.K1``) that moves the word by much of a bin within the cell
  leaves part of that movement in the corrected word.
- With the FLL on and F above M + h + e + c, the bound of Carrier check puts
  the set after the latest hand-off before the unique word, but not the end
  of the pull-in that follows it. A whole-cell hand-off with the FLL still
  running at the check is left to the FLL, whose pull-in is laid out for
  half a bin, and a cell filled to more than about 80% seldom passes the
  growth test, so its word is also left to a running FLL.
- The strongest cell is taken against the word noted at the centre cell's
  middle sample, although it is read up to N/2 samples away. With the FLL
  running during the run, its moves over those samples enter the strongest
  cell's estimate.
- With a preamble shorter than the bound of Carrier check, the unique word
  can be found before the check sets its word, which then stays uncorrected,
  the pull-in from the corrected word can be cut short by the unique word, or
  the run's cell can read unique-word symbols, whose phase steps move its
  bin, and set a wrong word.
- The check's estimate has the noise of one M-chip cell. At M = 128 and a
  chip SNR of 8 dB its three bins differ by a few percent, and the estimate
  can lie a third of a bin off (``top_carrier_check_m128``).
- The growth rule passes nothing in the first round of a stream, and noise
  between two rounds near the detection threshold can refuse a whole cell,
  which then waits for the next round.
- The path run placement uses the nominal two samples per chip from the main
  finger's latest chip to the run. At SF 65,536 the run starts up to 130,000
  samples later, so a chip-rate offset of 100 ppm moves the main path about
  13 offsets from N/2.
- The first path run starts about 1,000 samples after the hand-off, which is
  the end of finger 0's jump, the long start of the engine, its margin and the
  jump of ``GEN_ACQ``. At SF 4 a finger is then assigned about 9,400 samples
  after the hand-off, which in
  ``top_sf4_rate1_two_paths`` still lies after the end of the data, because
  the 32 dwells of the run take 8,192 samples.
- The first dwells of a run that starts on an earlier boundary correlate
  samples that reached the filter before the engine took the run, at the
  finer scale of a search (see Path mode in the acquisition engine guide).
  With S about 680 samples after the acceptance, the first four or five
  dwells hold some of them, and these samples weigh up to 16 times more in
  the noncoherent sum. At a high chip SNR they are also clamped more often.
- Runs of one symbol a dwell at an SF
  other than 4, 8, 16, 32 or 64 below 128 take at least 8,192 samples and find
  a weak path rarely. At SF 5, 12 dB and half amplitude a run of 32 symbols
  finds it with a probability of 0.10.
- With one symbol (L = 1,024) the reset ``path_thresh`` of 10.0 assumes
  complex noise. Where the main path's own chips dominate the cells, the
  false-alarm rate of such a run is up to 1.6 x 10\ :sup:`-3` per cell.
- The mean cell understates the whole-chip cells where the main path
  dominates, and the factor of 9/8 covers the bias measured up to about
  12 dB. With one path at 20 dB the bias reached 1.22 at SF 4 in four model
  runs, so a path run at such a level can give a finger to a cell away from
  every path. A mean taken over the cells of one sampling phase would remove
  the bias, and the factor with it.
- A verify run placed from idle takes the long start, which the preamble
  formulas do not allow for.
- With M above N/2 chips the dwells of a round, and a level queued behind
  it, correlate mostly the same samples (see Search). More dwells then add
  little, and the thresholds must count the overlap.
- In triggered mode the search stops while a candidate is verified, so a burst
  whose first M chips reach the filter during a verification is missed. Each
  level-1 false alarm costs at least the long start and one dwell, so set
  T\ :sub:`1` for a false-alarm rate per dwell well below one.
- A burst that arrives while the channel still holds a hand-off on noise or
  on the end of an earlier burst is taken up by a REACQ run, which sets no
  carrier word. When that hand-off's FLL has already stopped, the burst keeps
  the word of the hand-off and of a pull-in on noise until the AFC starts at
  the unique word. In ``top_random_s55`` (DQPSK, SF 166) that word lies 0.56
  bin below the carrier, 0.091 cycle per symbol against the 1/32 that FLL
  pull-in in the interface specification allows, and the unique word was
  still found at 0.15 dB chip SNR.
- A symbol phase command given while a presented path run waits for the
  engine's ``ready`` moves ``GEN_ACQ`` before the engine takes the run, and the
  engine then stops on ``a_path_boundary``.
- A change of main finger while burst framing searches for the unique word
  carries the word's decisions over only while the old finger is locked. After
  a pair release or in REACQ the new finger's first decisions of each
  hypothesis are missing, so a word that has begun then can be lost.
- The stronger path is judged by one cell of one preamble run. Two cells
  that both saturate at 65,535 count as equal, and the main finger stays.
- A returned path waits for a REACQ run. The engine takes the next run only
  after the result of the run before, and the run then needs its long start,
  so the runs' results come about 1,215 samples (38 symbols) apart at SF 16,
  M = 512 and N = 256, although their samples overlap. When the return falls
  late in a run's samples
  and that run misses the path, the erasure ends up to about 59 symbols after
  the return (see Fade check), one symbol inside the 60 that the
  ``top_fade_sweep`` tests allow. A return still later in such a run, or a
  lower chip SNR that lets a run hold more of the path and miss it, moves
  the end past 60 symbols.
- A run placed ahead that fails its present checks is dropped and placed
  again after the weighing, about 190 samples later than a run placed
  ahead. In ``top_erase_sf16_lock8_two_paths`` this happens once, when the
  fade check closes while the placed run waits and reopens soon after. A
  symbol phase command during the wait drops the run in the same way (not
  seen in a test). No test in the fade, REACQ, erase, paths, stamp, move or
  carrier groups gives a run placed ahead a result before the weighing of
  the run before has ended, so taking that result from the engine is
  reasoned from the design and not tested. Runs with one symbol a dwell (SF
  not a power of two from 4 to 64, or not dividing N/2) are placed after
  their result.
- A passing own cell closes the check at once in a run that starts at least
  2M - N/2 samples after the opening, before the delay of that entry is
  known. A moved main finger that leaves another path in the own-cell
  offsets of such a run therefore has its check closed without a move. This
  is reasoned from the rules and not covered by a test.
- A fade check closes on the main finger's lock count after a run that
  starts less than 2M - N/2 samples after the check opened, and such a run
  can hold too little of a path that has come back moved to show it. A main
  finger on that path's side lobe passes about half its lock tests, so at
  ``lock_max`` 4 it can reach ``lock_max`` and end the erasure. Its symbols
  are then decided after the four-symbol tail until it has missed F tests
  faintly, and a finger on a side lobe of a path at 10 dB chip SNR misses
  mostly above the AGC target power. In ``top_fade_flank_lock_late_146`` the
  finger misses its next two tests faintly and the erasure goes on. A finger
  that passes one more test and then misses two faintly while its DLL pulls
  it across the null towards the path leaves one symbol decided before the
  erasure starts again, which can be wrong. No test covers a finger that goes
  on passing.
- The first REACQ run after a lock loss correlates samples from before the
  fade, because its first dwell reads the 2M samples before its start, and
  these reach back past the fade at SF 16 and M = 1,024. Its cell
  at the path's old place passes, and when the coasting main finger has
  drifted half a chip from that place the candidate gets a finger. That
  finger counts as locked through its lead and its first tests, so the
  timeout waits (18 symbols in ``top_event_reacq_timeout``). When that cell
  is above the old main finger's own cell, the finger also takes the main
  role, and one passing test then returns the channel to TRACK on it. A path
  that has not come back to that place then leaves noise decisions until the
  finger has missed F tests faintly, which starts the erasure again in the
  check that the move kept open, or until a run moves the main role to the
  path. No test covers this case.
- A move to a noise entry of a run with an empty own cell is undone only by
  a later run, and a moved finger on noise that passes its first lock test
  leaves noise decisions until then, as in the case above. In
  ``top_fade_sweep_lock_3031`` the finger on noise fails its first test, and
  no test covers one that passes it.
- While the check stays open after a move, the run that was placed before
  the move weighs its candidates against the old main finger's own cell. A
  noise entry of more than twice that cell can then move the main role off
  the path that the move found. This is reasoned from the rules and not
  covered by a test.
- A fade check erases symbols only after the main finger has missed
  F = max(2, floor(``lock_max``/4)) lock tests with a faint statistic, 4 at
  the reset value of 16. A fade that costs fewer tests and leaves a finger on
  the flank has its symbols decided from the flank until a REACQ run moves
  the main role.
- A faint miss is judged against the AGC target power, which the noise on a
  faded path stays below only when every path has faded. When the main path
  fades and another path stays, that path's share adds to the faded finger's
  statistic, and the fade can leave too few faint misses to start the
  erasure. No test fades one path of several. Close to the lowest chip SNR at
  which the lock detector holds a path, a finger on it can still miss F
  tests faintly with no pass between, and its symbols are then erased until
  its count is back at ``lock_max``. In bench runs of three 500-symbol
  bursts at SF 16 (not test checks), no fade check erased a symbol in TRACK,
  on one path from -5.5 to -3 dB chip SNR with ``lock_max`` 4, 8 and 16 (13
  runs) and on two paths 3 chips apart at -3.5 dB, or at -3.5 and -5 dB,
  with ``lock_max`` 8 (28 runs). Every erasure in these runs followed a loss
  of lock.
- The main role moves only to a finger that a run of the check assigns or
  finds on its strong path. A returned path that another finger already
  holds leaves the main role where it is until the next run of the check.
