Interpolator (snf_interp)
=========================

The interpolator turns the filtered sample stream into chips for the four rake
fingers. Each finger has its own 32-bit timing NCO that advances once per valid
sample. When the NCO wraps, the finger takes one chip, and the residue of the
wrap places the chip's prompt point between samples to 1/64 chip (1/32
sample). All fingers share one history of the last eight samples. Twelve cubic
Farrow interpolators, one per tap point, compute the early, prompt and late
samples of every chip from that history. Nothing stalls. The interpolator
accepts a sample in every cycle, and a finger can take a chip from every
sample.

The unit is built from two modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_interp``
     - Input register, 8-sample history, four timing NCOs with their step
       queues and nudge splitters, chip event delay line, tap selection,
       strobe and index pipeline
   * - ``snf_farrow``
     - One cubic Lagrange interpolator in Farrow form for both rails, 11
       pipeline stages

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
     - A sample is presented in this cycle
   * - ``i_sample``
     - in
     - ``sample_t``
     - Filtered sample from the frontend
   * - ``i_index``
     - in
     - ``logic [INDEX_W-1:0]``
     - Index of the sample on ``i_sample``
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Active configuration. The unit reads ``el_offset``.
   * - ``i_ctrl``
     - in
     - ``ctrl_t``
     - Immediate controls. The unit reads ``nudge_valid``, ``nudge_finger``
       and ``nudge_step``.
   * - ``i_nco``
     - in
     - ``nco_ctrl_t [NUM_FINGERS-1:0]``
     - Arm, stop, phase step and increment of each finger's NCO, driven by
       the finger
   * - ``o_taps``
     - out
     - ``chip_taps_t [NUM_FINGERS-1:0]``
     - Chip strobe, wrap index, fine timing and the three tap samples of each
       finger

Timing NCO
----------

The NCO of a finger holds a phase φ of 32 bits, where 2\ :sup:`32` is one
chip, and an increment f, nominally 2\ :sup:`31` per sample. While the NCO
runs, each valid sample n computes

   s = φ + f + d

where d is the queued phase step (0 when none is queued). When s reaches
2\ :sup:`32`, the finger takes one chip on sample n and the new phase
r = s − 2\ :sup:`32` is the residue. Otherwise φ becomes s and no chip is
taken. The sum is formed with one carry-save stage and one carry-propagate
adder.

The prompt point of the chip is n − r * 2\ :sup:`-31` samples. It is quantized
down to the 1/32-sample grid, so the interpolator uses

   t\ :sub:`P` = n − q/32 samples, with q = r[31:26]

which lies up to 1/64 chip later than the exact point. ``o_taps[f].fine``
carries q (0 to 63, in 1/64 chip) and ``o_taps[f].index`` carries n. The
early point is t\ :sub:`P` − e/32 and the late point t\ :sub:`P` + e/32
samples, with e = min(``el_offset``, 32) in 1/64 chip.

The sum f + d must stay between 0 and 2\ :sup:`32`, so the NCO never takes
two chips from one sample and never skips a wrap. Queued steps are limited to
2\ :sup:`31` − 2\ :sup:`26` − 1 in magnitude (see below), so the rule holds
for every increment within 2\ :sup:`31` ± 2\ :sup:`26` (±3.1 %). At a chip
rate offset of ±200 ppm the chip interval is sometimes one or three samples
instead of two. This is the skip or repeat of a sample. It needs no special
handling, because every chip still comes from exactly one wrap.

Controls
~~~~~~~~

A control seen on ``i_nco[f]`` or ``i_ctrl`` in cycle t acts as follows.
"Presented in cycle t" means the cycle in which the sample is on ``i_valid``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Control
     - Effect
   * - ``arm``
     - The sample presented in cycle t − 1 is dropped, and every chip whose
       strobe has not appeared by cycle t is cancelled. The NCO loads
       ``start_index``, ``start_phase`` and ``freq``, clears its step queue
       and nudge backlog, and waits. The first sample presented in cycle t or
       later whose index equals ``start_index`` takes a chip with residue
       ``start_phase``, so its prompt point is ``start_index`` −
       ``start_phase`` * 2\ :sup:`-31` samples. The phase is then
       ``start_phase`` and the NCO runs. The start index must not have passed.
   * - ``stop``
     - Same drop and cancellation as ``arm``. The NCO stops and takes no
       chips until the next ``arm``.
   * - ``freq_valid``
     - The increment becomes ``freq`` from the sample presented in cycle t.
   * - ``step``
     - ``phase_step`` is queued and added to the sum of the first sample
       presented in cycle t + 1 or later (details below). It must lie within
       ±(2\ :sup:`30` − 1), which the finger guarantees.
   * - ``nudge_valid`` with ``nudge_finger`` = f
     - ``nudge_step`` (signed, 1/64 chip) is added to the finger's nudge
       backlog. The backlog is applied in pieces of at most 15/64 chip, one
       piece per sample, starting with the first sample presented in cycle
       t + 1 or later. A nudge of −128 therefore takes nine samples. A nudge
       to a finger that is neither armed nor running is ignored.

A positive step or nudge advances the phase, so the next chips are taken
earlier and the prompt point moves earlier in time by the step over
2\ :sup:`32` chip.

Each finger has a hold register and a slot. A step arriving in cycle t goes to
the hold. The hold moves to the slot in the next cycle in which the slot is
empty or is being used by a sample, together with the next nudge piece, and
the slot is added to the next sample. A step that arrives while the hold is
still waiting is added to it, and the sum is limited to ±(2\ :sup:`30` − 1).
No step is lost. Each slot therefore carries at most 2\ :sup:`30` − 1 +
15 * 2\ :sup:`26`, which is under half a chip.

In the RTL a step is registered as it arrives and joins the hold in the next
cycle, so both operands of the merge come from flops. Saturation is decided from the signs and
the low 30 bits of the two operands in parallel with the add, and the room
below a negative step (2\ :sup:`30` minus its low 30 bits) is registered with
the step. If the hold moves to the slot in the cycle in which a step joins it,
the slot takes the limited sum of both together with the nudge piece. A step
therefore reaches the same sample as in the rule above. The slot register is
cleared when its step is used and when the NCO is armed or stopped, so the
phase sum adds it as it stands, with no select on the slot's valid bit.

Interpolation
-------------

The chip taken on sample n is interpolated when sample n + 3 has arrived. The
history then holds x[N − 7] to x[N], N = n + 3. Each tap point lies D/32
samples before N, with

.. list-table::
   :header-rows: 1

   * - Tap
     - D (1/32 sample)
   * - Early
     - q + 96 + e
   * - Prompt
     - q + 96
   * - Late
     - q + 96 − e

D lies between 64 and 191. With c = ⌈D/32⌉ (2 to 6) and u = 32c − D (0 to
31), the interpolator takes the four samples x\ :sub:`-1` = x[N − c − 1],
x\ :sub:`0` = x[N − c], x\ :sub:`1` = x[N − c + 1], x\ :sub:`2` =
x[N − c + 2] and evaluates the cubic Lagrange polynomial through them at
μ = u/32 past x\ :sub:`0`, in Farrow form:

   y = ((c\ :sub:`3` μ + c\ :sub:`2`) μ + c\ :sub:`1`) μ + c\ :sub:`0`

   c\ :sub:`0` = x\ :sub:`0`,
   c\ :sub:`1` = (x\ :sub:`1` − x\ :sub:`-1`)/2 − c\ :sub:`3`,
   c\ :sub:`2` = (x\ :sub:`-1` + x\ :sub:`1`)/2 − x\ :sub:`0`,
   c\ :sub:`3` = (−x\ :sub:`-1` + 3x\ :sub:`0` − 3x\ :sub:`1` + x\ :sub:`2`)/6

Both rails use the same arithmetic. All products below are exact, and
⌊⌋ is an arithmetic shift (floor).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Computation
   * - T
     - −x\ :sub:`-1` + 3x\ :sub:`0` − 3x\ :sub:`1` + x\ :sub:`2` (16 bits,
       exact 6c\ :sub:`3`)
   * - c\ :sub:`3` (units 2\ :sup:`-8`)
     - ⌊T * 21845 / 2\ :sup:`9`\ ⌋, so c\ :sub:`3` = T/6 * (1 − 2\ :sup:`-16`)
       truncated
   * - c\ :sub:`1` (units 2\ :sup:`-8`)
     - (x\ :sub:`1` − x\ :sub:`-1`) * 2\ :sup:`7` − c\ :sub:`3`
   * - s\ :sub:`2` (units 2\ :sup:`-8`)
     - (x\ :sub:`-1` + x\ :sub:`1` − 2x\ :sub:`0`) * 2\ :sup:`7` +
       ⌊c\ :sub:`3` u / 32⌋
   * - s\ :sub:`3` (units 2\ :sup:`-8`)
     - c\ :sub:`1` + ⌊s\ :sub:`2` u / 32⌋
   * - y
     - ⌊(256 x\ :sub:`0` + 128 + ⌊s\ :sub:`3` u / 32⌋) / 256⌋, saturated to
       −2048 … 2047

The only errors are the constant 21845, the three truncations to
2\ :sup:`-8` and the final rounding. The output lies within 0.53 LSB of the
exact cubic Lagrange value at the quantized point, once that value is clamped
to −2048 … 2047. The bound is the rounding (0.5), the c\ :sub:`3` error
(at most 0.046) times the largest magnitude of μ\ :sup:`3` − μ (0.385) and the three
truncations (3/256). The testbench checks every tap of every chip against
this bound.

Latency
-------

The strobe of a chip taken on sample n comes exactly 13 cycles after the cycle
in which sample n + 3 is presented. With a sample in every cycle that is 16
cycles after sample n. The early, prompt and late samples, ``fine`` and
``index`` of the chip are valid in the strobe cycle, and the finger's code
generator shows that chip's code in the same cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Cycles
   * - Input register
     - 1
   * - NCO update and history write
     - 1
   * - Tap selection into the Farrow input register
     - 1
   * - Differences, coefficient sums, c\ :sub:`3` multiply
     - 3
   * - c\ :sub:`1` and first product, three Horner add and multiply steps
     - 6
   * - Saturation
     - 1
   * - Total after sample n + 3
     - 13

Strobes of one finger are at least one valid sample apart, since each comes
from a distinct wrap.

Reset and assertions
--------------------

Reset clears the history to zero, stops every NCO and clears every pending
chip. Data registers of the Farrow pipeline are not reset, because no strobe
is issued until they carry a selected sample.

Each finger's block in ``snf_interp`` ends with assertions that a strobe only
appears while the NCO runs, that every launched chip comes from a new sample,
that every sum stays within one chip of the phase (f + d in 0 … 2\ :sup:`32`),
that incoming, registered and held steps are within ±(2\ :sup:`30` − 1), that
the registered room matches its step, that every merge equals the sum limited
to ±(2\ :sup:`30` − 1), that every slot is under half a chip, that the nudge
backlog stays within ±1,023/64 chip, and that the
outputs carry no X out of reset. ``snf_farrow`` asserts that the rounded value
before saturation stays within ±2,561 (the cubic overshoots full scale by at
most a quarter) and that its output is known, for every launched chip.

Verification
------------

The unit is tested together with the fingers in ``dv/unit/tb_interp_finger.sv``
(see the finger section for the bench). The bench keeps its own timing NCO per
finger, written from the rules above, and checks every strobe's ``index``,
``fine`` and cycle exactly. It computes every early, prompt and late sample
with a double-precision cubic Lagrange interpolation of its own record of the
samples and checks it within 0.53 LSB. The step queue is also tested on its
own in ``dv/unit/tb_interp_queue.sv``, which drives the NCO controls of
finger 0 directly. The tests that aim at the interpolator
are listed below. All tests of the unit are in ``dv/unit/interp_finger.tests``
and run with ``make test``.

.. list-table::
   :header-rows: 1

   * - Test
     - Emphasis
   * - ``interp_lagrange``
     - Random full-scale samples (saturation included) with random gaps and
       60-cycle pauses, four fingers at increments 2\ :sup:`31` ± up to
       3,000 ppm, random start phases, a random ``el_offset``, the DLL on
       random data (steps and frequency updates), re-arm of a running finger,
       release and re-assign
   * - ``interp_short_dumps``
     - As above with 4-chip dumps, so DLL steps arrive while the hold is full
       during the pauses and are merged
   * - ``interp_arm``
     - First strobe after each arm at exactly ``start_index`` and
       ``start_phase``, re-arm while running, release (no strobe after the
       release cycle)
   * - ``interp_reset``
     - Reset with chips, dumps and steps in flight and samples offered. Every
       output is quiet from the second reset cycle on. Sample 0 is presented
       in the first cycle after reset, and a chip whose early tap reaches back
       to it is checked against the exact cubic.
   * - ``finger_count_p200``, ``finger_count_m200``
     - ±200 ppm over 150,000 samples: every strobe belongs to the next
       transmitted chip, and the strobe count equals the number of chips
       that passed
   * - ``scurve_emlp``, ``scurve_dot``
     - Nudges over ``i_ctrl`` from −40/64 to +40/64 chip in steps of 4/64,
       with every piece checked exactly against the bench NCO
   * - ``interp_queue_directed``
     - Bench ``tb_interp_queue``: two steps merged in the hold behind a third
       in the slot, with sums within, at, one over and one under the limit
       (the sum −2\ :sup:`30` included) and of opposite signs, each from a
       fresh arm whose phase has its low 26 bits set, so a merge one off the
       limit changes the next ``fine``. Three steps in three cycles around a
       sample, and steps during nudges of ±40/64 chip with pauses while a
       piece waits in the slot. The bench keeps its own NCO, hold, slot and
       backlog written from the rules above and checks every strobe's
       ``index``, ``fine`` and cycle exactly.
   * - ``interp_queue_random``
     - The same bench over 20,000 cycles of random sample gaps and pauses,
       steps in 30 % of the cycles (half of them within 3 of the limit) and
       random nudges
