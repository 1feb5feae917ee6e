Channel control (snf_dwell)
===========================

Channel control runs the receive channel from the first search to the end of
every burst. It issues acquisition runs, tests their peak lists against the
threshold tree, hands the strongest surviving candidate to finger 0, follows
lock and burst events while tracking, and searches for more paths around the
main path to feed the other three fingers. It drives the code generators, the
fingers and the carrier loops through their command ports and has no data
path of its own.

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
     - Channel state machine, command slots, search and verification, hand-off,
       lock and burst monitoring
   * - ``snf_dwell_path``
     - Path search sequencing, path run timing and finger assignment
   * - ``snf_dwell_detect``
     - Detection test of a peak list, one shared multiplier
   * - ``snf_dwell_handoff``
     - Start index, jump phase and carrier word of a candidate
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
     - One-cycle abort of the run in progress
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
   * - ``o_finger_cmd``
     - out
     - ``finger_cmd_t``
     - Assignments and releases, one finger per cycle
   * - ``i_finger_status``
     - in
     - ``finger_status_t`` x 4
     - Lock, lock count and the chip of every finger
   * - ``o_carrier_cmd``
     - out
     - ``carrier_cmd_t``
     - Carrier word, restore, FLL and AFC start, discard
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
     - Search runs of K1 dwells, one search round each.
   * - VERIFY
     - Verify runs of K\ :sub:`l` dwells for levels 2 to L.
   * - HANDOFF
     - Hand-off arithmetic, generator jump and finger 0 assignment.
   * - TRACK
     - Fingers run, path search runs in the background.
   * - REACQ
     - Every finger lost lock inside a burst. The fingers coast while path
       runs look for the path again.

Search and verification
-----------------------

The channel leaves IDLE in the cycle after ``ctrl.enable`` is seen high and
enters SEARCH with ``o_event.boundary``. Every entry to SEARCH, and every new
search round, pulses ``boundary``, and the channel then waits 2 cycles so that
a configuration applied at the boundary is in place before it is read. On
every entry to SEARCH the acquisition generator is reset (``GEN_RESET`` of
``GEN_ACQ``), and the first run is presented only after the reset has been
accepted. The first run after an entry has ``new_round`` = 0, every later
search run has ``new_round`` = 1 and starts a new round.

A run's result is taken in the cycle of ``i_acq_result.done``. A peak i passes
level l when::

    energy_i * 16 * N >= (T_l * noise_sum) >> 8

with N = ``acq_window`` and T\ :sub:`l` = ``level[l-1].thresh`` (unsigned 8.8).
The product T\ :sub:`l` x ``noise_sum`` is formed exactly over 48 bits, so the
rule is bit-exact. The test takes 14 cycles from ``done`` to the verdict.

Level 1 tests every valid peak of the search run. The passing candidates go
to a verify run of ``level[1].dwells`` dwells with their peak indices set in
``verify_mask`` and their cells in ``verify_location``. The samples between
two runs are not accumulated, so every location is moved into the window of
the verify run before the run is presented. With e = ``dwell_start`` + N of
the last run and the short start of 16 samples, the gap is
G = ``i_index`` + 16 - e, and G is subtracted from every offset. A candidate
whose offset is below G is cleared from ``verify_mask``, fails its verify run
and counts as a false alarm. Channel control presents a verify run only in a
cycle where ``i_acq_cmd_ready`` is high and reads ``i_index`` in that cycle.
The engine keeps ready high while idle, so it takes the command in the next
cycle, and ``a_verify_taken_at_once`` checks this. G is therefore at most one
sample short (exactly one at the full sample rate), which the capture window
of one offset either side absorbs. Presenting a verify run takes 2 cycles
more than a search run. Every verify run tests
only the candidates of its mask, with the level of the run, against the peaks
and ``noise_sum`` it returns, and each surviving candidate takes the cell that
the verify run reported as its location for the next level. A candidate that
passed level 1 and fails a later level pulses ``o_event.false_alarm`` once.
When no candidate is left, the search resumes with its next round. With L =
``acq_levels`` = 1 the search run itself decides.

The candidate handed off is the strongest one that passes level L in the last
run, measured by the energy of that run. Equal energies go to the lower peak
index.

Hand-off
--------

For the chosen candidate at offset o and bin b of the last run R, with M = 64
x ``acq_segments`` and P = ``code_period``, the chip of code phase p\ :sub:`c`
= (``R.ref_phase`` + M - 1) mod P is centred on sample s\ :sub:`c` =
``R.dwell_start`` + o. Channel control reads ``i_index`` when the arithmetic
starts and takes

* d = index + 192 - s\ :sub:`c` (modulo 2\ :sup:`48`, as a signed value),
* k = ceil(d/2) for d > 0, else k = 0,
* start index s\ :sub:`t` = s\ :sub:`c` + 2k,
* jump phase (p\ :sub:`c` + k) mod P,
* carrier word ``search_centre`` + b x 2\ :sup:`21` with b read as a signed
  4-bit bin (8 to 15 mean -8 to -1).

A candidate with d of 2\ :sup:`24` - 1 samples or more is dropped and the
search resumes with its next round. The arithmetic takes 36 cycles.

The jump (``GEN_JUMP`` of generator 0) is then presented. Channel control
counts the samples that pass after the arithmetic read ``i_index`` and keeps
the remaining slack to s\ :sub:`t` in a register. When the jump is accepted
with less than 139 samples of slack in that register, channel control waits
129 cycles for that jump to finish, then computes the hand-off again with the
current index and a second jump follows. Finger 0 therefore
never starts less than 136 samples after its assignment, and its generator
has finished the jump (at most 128 cycles) before the first strobe.
The lead of 192 samples is the shortest that leaves this slack at one sample
per cycle. A longer lead would start the finger past the end of a short
preamble (see Preamble length in the interface specification).
Otherwise the following commands come in consecutive cycles:

#. finger 0 assigned with ``start_index`` = s\ :sub:`t`, ``nco_phase`` = 0,
   ``nco_freq`` = 2\ :sup:`31`, 2 cycles after the jump is accepted,
#. ``carrier_cmd.set_valid`` with the carrier word,
#. ``carrier_cmd.fll_start`` together with ``o_event.handoff``. In the same
   cycle the state becomes TRACK, with ``o_tracking`` = 1 and
   ``o_main_finger`` = 0.

With a generator that takes the jump at once, the jump is presented 52 cycles
after ``done`` and the hand-off event follows 4 cycles later.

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
     - Release of finger 0, ``carrier_cmd.restore``, abort of a path run in
       progress
   * - t + 2 to t + 4
     - Release of fingers 1, 2 and 3
   * - t + 4
     - ``o_state`` = SEARCH, ``o_event.boundary``
   * - t + 7
     - ``GEN_RESET`` of ``GEN_ACQ`` presented
   * - 2 cycles after the reset is accepted
     - First search run presented (t + 9 with a generator that is ready)

The minimum guard time between bursts is therefore 4 cycles to the start of
the next search, and 9 cycles to its first run when the generator is ready. A
generator command left in its slot by the path search is still delivered
first and delays the reset.

Lock loss and reacquisition
---------------------------

The fingers count as lost when at least one active finger has been locked
since the hand-off and no active finger is locked now. Outside a burst
(``in_burst`` low) this pulses ``o_event.lock_loss`` together with the first
release, and the channel goes through the release sequence above to SEARCH.

Inside a burst the channel enters REACQ in the next cycle with
``o_event.reacq``. The fingers keep running on their own timing. Channel
control counts the symbol starts (``chip_valid`` with ``sym_start``) of the
main finger while in REACQ, and ``o_event.reacq_timeout`` is asserted once, 2
cycles after the status of the ``reacq_timeout``-th symbol start. The channel
stays in REACQ until burst framing ends the burst. As soon as any active
finger reports lock, the state returns to TRACK.

Path search
-----------

While tracking, channel control runs one path search after another:

#. ``GEN_COPY`` of the main finger's generator into ``GEN_ACQ``. The run is
   held until the main path will fall in the middle of its first dwell, and
   an ``ACQ_RUN_PATH`` run of ``level[0].dwells`` dwells is then presented.
#. The peak list is tested with the level rule and T = ``path_thresh``.
#. Each passing peak, in list order, gets the hand-off arithmetic with a lead
   of 1,024 samples, which gives the chip of its path at a future start
   index. Its delay D behind every assigned finger is computed from the
   finger's latest chip (``chip_index``, ``fine``, ``code_phase``) modulo the
   code period, in 1/128 chip and folded into -P/2 to P/2 chips. The chip
   lies at 64 x ``chip_index`` - 2 x ``fine`` in 1/64 sample, because
   ``fine`` counts 1/64 chip. The slew estimate below uses the same time.
#. In TRACK a candidate is taken when \|D\| <= 128 x ``path_window`` against
   the main finger, \|D\| > 128 against every assigned finger, and a finger
   is free. The lowest free finger is used.
#. The free finger's generator gets a ``GEN_COPY`` of the main finger's
   generator and a positive ``GEN_SLEW``, so that it shows the path's chip at
   the start index with the main finger's chip-in-symbol and symbol count
   moved by the path delay. The finger is assigned when the slew is accepted
   with at least max(139, slew/2 + 65) samples of slack, and dropped
   otherwise. At most one finger is assigned per path run.
#. Every pair of assigned fingers is compared. When two are within one chip
   (\|D\| <= 128), the one with the lower ``lock_count`` is released, the
   higher index on equal counts. If that is the main finger, the assigned
   finger with the highest ``lock_count`` (the lower index on equal counts)
   becomes the main finger and ``carrier_cmd.discard`` is pulsed.

In REACQ the window is ``reacq_window``, the one-chip test against the other
fingers is skipped, and when no finger is free the highest assigned finger
other than the main one is released and taken for the candidate. The pair
test is skipped in REACQ because lock counts mean nothing while every finger
has lost lock. A finger assigned by the path search starts from a planned
chip (its start index and phase) until it reports its first chip, so a path
that was just assigned is not assigned twice.

The acquisition generator keeps the copied phase p until the run requests
chips, and a path run always loads its reference with the long start of 576
samples. With i and c the ``chip_index`` and ``code_phase`` of the main
finger's latest chip, the main path shows the chip of phase p + M - 1 centred
on sample::

    s = i + 2 x ((p - c) mod P) + 2 x (M - 1)

Channel control presents the run when ``i_index`` reaches s - N/2 - 579. At
one sample per cycle the run is taken 3 samples later, so the first dwell
starts N/2 samples before s and the main path falls on offset N/2. The 3
samples cover the index register, the compare and the command slot. At a lower
sample rate the main path lands up to 3 offsets later. When the target is less
than 256 samples after i, which happens for small M, 2P is added until it is
not, because the main path repeats every code period. The run is presented
no earlier than 8 cycles after the copy is accepted, and normally waits
2(M - 1) - N/2 - 579 samples after the main finger's latest chip (1,339 at
M = 1,024 and N = 256), plus up to 2P when the copied phase is behind that
chip.

The slew is the representative of (target phase - copied phase) mod P
nearest to an estimate taken from the main finger's latest chip, the path
delay and the copy offset. The estimate is good to about 2 chips, so the path
search needs P of at least 8 chips. Finger timing is compared over at most
2\ :sup:`29` samples; a larger distance counts as no relation.

Disable
-------

When ``ctrl.enable`` falls in any state other than IDLE, a run in progress is
aborted with ``o_acq_abort`` (an accepted run only: a command still waiting
for ``ready`` is delivered and aborted in the cycle after), the release
sequence runs with ``carrier_cmd.restore``, and the state is IDLE 4 cycles
later. Enabling again starts a new search as described above.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - Field
     - Use
   * - ``acq_levels``
     - L, 1 to 8
   * - ``level[l].dwells``, ``level[l].thresh``
     - K and T of each level (``level[0]`` also for path runs)
   * - ``acq_window``, ``acq_segments``, ``code_period``
     - N, M and P of the detection and hand-off arithmetic
   * - ``search_centre``
     - Carrier word of bin 0
   * - ``path_thresh``, ``path_window``
     - Path search threshold and window in chips
   * - ``reacq_window``, ``reacq_timeout``
     - Window in chips and timeout in main-finger symbols for REACQ

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Checks
   * - ``a_gen_held``, ``a_acq_held``
     - A command is neither dropped nor changed before ``ready``
   * - ``a_state_legal``, ``a_step_legal``
     - Legal state, and IDLE exactly when the sequencer is idle
   * - ``a_no_strobe_in_jump``
     - No chip of a finger within 129 cycles of its generator's jump
   * - ``a_one_finger_command``
     - Never an assignment and a release in one cycle
   * - ``a_best_on_handoff``
     - A chosen candidate exists whenever one passed
   * - ``a_main_assigned``
     - The main finger is assigned while tracking
   * - ``a_abort_with_run``
     - An abort leaves no run counted as active
   * - ``a_verify_taken_at_once``
     - A verify run is taken in the cycle it is first presented
   * - ``a_start_idle`` (sub-units)
     - No start while a sub-unit is busy
   * - ``a_phase_reduced``
     - The jump phase is below the code period

Verification
------------

``dv/unit/tb_dwell.sv`` places ``snf_dwell`` among behavioural neighbours: an
acquisition engine that answers runs with prepared peak lists after 100 to 400
cycles (or puts peaks on simulated paths in path runs), holds ``ready`` once
raised until it takes a command, and reports no capture for a candidate left
out of a verify mask, a generator model with
a random ``ready``, jumps that stay busy for up to 128 cycles and copies and
slews that keep a chip count per generator, fingers that take a chip every
two samples from their start index with a chosen lock state, lock count and
timing offset, and a burst event driver. The tests (``make test K=dwell_``)
check the arithmetic and the cycle timing of the search, hand-off, burst end,
lock loss and REACQ sequences given above. No test reaches the candidate age
limit of the hand-off, the 2\ :sup:`29`-sample range of the finger comparison
or the slack limit of a path slew, which are design values only.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``dwell_level1``
     - Twelve level-1 hand-offs at three code periods and random segments,
       centre and bins, checked against the bench's own s\ :sub:`c`,
       p\ :sub:`c`, k, jump phase and carrier word. One round without a
       detection first, and one hand-off whose jump is held long enough to
       be computed again.
   * - ``dwell_level1_wrap``
     - The same with the sample index crossing 2\ :sup:`48`
   * - ``dwell_tree3``
     - Three levels: a false alarm dies at level 2, the search resumes with a
       new round, then a true candidate passes all levels. Every verify
       location must be the previous one less the bench's own G, or one more.
   * - ``dwell_bursts``
     - Ten bursts ending in every kind of end event, with the guard time,
       releases, restore, generator reset and first run timed
   * - ``dwell_lockloss``
     - Lock loss outside a burst, REACQ with relock, REACQ with timeout
   * - ``dwell_disable``
     - Disable during a run and while tracking
   * - ``dwell_detect``
     - Forty rounds of random peaks at random thresholds and windows around
       the detection edge, some exactly on it. Candidates with an offset below
       the gap must be dropped from the verify mask, and the others moved
       as in ``dwell_tree3``.
   * - ``dwell_paths``, ``dwell_paths_short``
     - Path assignment, refusal of near and far paths, full fingers, pair
       release, main-finger change with discard, REACQ assignment and
       take-back, at P = 1,023 and P = 31. Every path run must be taken so
       that the copied finger's chip of phase p + M - 1 falls within 4
       samples of offset N/2 of the first dwell, modulo 2P.

Limitations
-----------

- The hand-off assigns ``nco_freq`` = 2\ :sup:`31` to every new finger. A
  finger added by the path search does not inherit the main finger's timing
  rate, which ``finger_status_t`` does not carry.
- The weaker finger of a pair is judged by ``lock_count`` alone.
- The verify gap assumes the short start. A verify run that had to load its
  reference (long start) would be moved 560 samples too little. The held
  reference is kept from the search run before it, so this does not occur in
  the sequences above.
- The path run is timed with the long start of ``snf_acq`` (576 samples),
  which ``snf_dwell`` repeats as a constant. The unit bench models the engine
  and checks the timing against that constant only.
- The path run timing ignores ``fine`` of the main finger, so the main path
  can sit up to one offset from N/2.
- Path mode correlates only the first ``sf`` chips of the reference. At
  ``sf`` = 4 the main path and its neighbours stay at the level of the noise
  peaks even with the window in place, so no path is found.
