Carrier loops (snf_carrier)
===========================

The carrier unit owns the 32-bit carrier word ``o_freq`` that the frontend NCO
uses to de-rotate the input. After reset and after every burst the word sits
at the search centre. At hand-off it is set to the frequency of the detected
bin. Two loops then refine it: a second-order frequency-locked loop (FLL) on the
prompt dumps of the main finger during the preamble, and an AFC on the combined
differential phase of the data symbols from the unique word on. The AFC also
gives the symbol unit a decision-phase correction, ``o_afc_phase``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_carrier``
     - Command decode, carrier word register, sum of the loop steps
   * - ``snf_carrier_fll``
     - Dump selection and count, coherent sums and their stage, normalization,
       product, CORDIC angle, loop filter
   * - ``snf_carrier_afc``
     - Phase folding, exponential average, phase output, word step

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
   * - ``i_cfg``
     - in
     - ``cfg_t``
     - Active configuration. The unit reads ``search_centre``, ``fll_k1``,
       ``fll_k2``, ``fll_dumps``, ``fll_steps``, ``dump_chips``, ``afc_avg_shift``,
       ``afc_gain``, ``dqpsk`` and ``sf``.
   * - ``i_cmd``
     - in
     - ``carrier_cmd_t``
     - Commands from channel control, one-cycle pulses
   * - ``i_main_finger``
     - in
     - ``logic [1:0]``
     - Finger whose dumps drive the FLL
   * - ``i_dump``
     - in
     - ``prompt_dump_t [3:0]``
     - Prompt dumps of the four fingers. ``sym_aligned`` is not used.
   * - ``i_diff``
     - in
     - ``diff_phase_t``
     - Combined differential phase and magnitude of one data symbol
   * - ``o_freq``
     - out
     - ``logic [31:0]``
     - Carrier word, 2\ :sup:`32` is the sample rate
   * - ``o_fll_running``
     - out
     - ``logic``
     - The FLL is taking dumps (below)
   * - ``o_afc_phase``
     - out
     - ``logic signed [11:0]``
     - Decision-phase correction, 4096 is 2π

Carrier word
------------

The word is a register that changes at most once per cycle. In each cycle the
first of these rules that applies sets it.

.. list-table::
   :header-rows: 1

   * - Condition
     - New word
     - Centre mode afterwards
   * - Reset
     - ``cfg.search_centre``
     - yes
   * - ``i_cmd.set_valid``
     - ``i_cmd.set_freq``
     - no
   * - ``i_cmd.restore``
     - ``cfg.search_centre``
     - yes
   * - A loop step (FLL, AFC or both)
     - Word plus the sum of the steps, modulo 2\ :sup:`32`
     - no
   * - Centre mode
     - ``cfg.search_centre``
     - yes

In centre mode the word follows ``cfg.search_centre``, so a new search centre
takes effect when the configuration is applied. A command changes ``o_freq``
in the next cycle. ``set_valid`` and ``restore`` also clear both loops: the FLL
stops and forgets its last dump and its rate, the AFC stops and its average and
``o_afc_phase`` return to 0, and steps still in either pipeline are dropped.
When ``set_valid`` or ``restore`` arrives in the same cycle as ``fll_start`` or
``afc_start``, the loop starts afresh.

The two loop steps are added to the word through a 3:2 compressor and a single
32-bit adder.

FLL
---

``i_cmd.fll_start`` starts the FLL. It takes the dumps with ``valid`` high on
``i_dump[i_main_finger]``, counts them and stops after ``cfg.fll_dumps`` of
them, after which it holds the word. A count of 0 keeps it off.
``i_cmd.afc_start``, ``set_valid`` and ``restore`` also stop it.
``o_fll_running`` is high from the cycle after the start until the cycle
after the stop, and channel control's carrier check reads it (see Carrier
check in the channel control guide). The dumps should carry no data, which is
the case during the preamble. A data transition in a dump turns the angle by
π/2, π or 3π/2 whatever its amplitude, so once the loop has settled an angle
of 3/8 turn (768) or more in either direction gives no update. The loop counts
as settled at every stage above 0, and at stage 0 once it has made
2\ :sup:`K1+1` updates, which leave about e\ :sup:`-2` of the hand-off error.
With K1 = 0 it never counts as settled.
Such an update still counts toward the step of the stage. A transition that
falls early or late in a dump can turn the angle by less than 3/8 turn, and
then it moves the word by part of a step. The pull-in should therefore end
before the unique word.

The FLL works on coherent sums of 4\ :sup:`s` consecutive dumps, where s is
the stage, 0 after every start. At stage 0 every dump is a sum of its own. The
first sum after a start only serves as the reference for the second, and every
later sum S\ :sub:`m` gives one update from its angle to the sum before it, so
with ``fll_steps`` = 0 the ``fll_dumps`` dumps give ``fll_dumps`` - 1 updates.
``i_cmd.discard`` marks the next dump (or a dump in the same cycle) as the
first of the new main finger. That dump is counted, drops the partial sum and
the reference, and starts a new sum, which then serves as the reference. When
the FLL stops with a sum half done, that sum is dropped.

Finger 0 can take its first chips before the hand-off word reaches them, so
the first dump after a hand-off lags behind the new word (see FLL bias in the
channel control guide). Channel control gives that lag with
``i_cmd.fll_bias_valid`` and ``fll_bias``, a signed 12-bit angle with 4096 =
2π. The FLL subtracts it, modulo 4096, from the angle of the first update
after ``fll_start``, whose reference is the first sum, and from no other
angle. ``fll_start``, ``set_valid`` and ``restore`` set the bias to 0, and a
``discard`` before that update drops it with the reference. The bias must
come before the dump that completes the first update.

Stepped coherent length
~~~~~~~~~~~~~~~~~~~~~~~

A longer sum measures the frequency more finely but has a narrower range. With
D-chip dumps at stage s the angle between two sums aliases beyond a word error
of 2\ :sup:`30` / (D 4\ :sup:`s`), so the length is raised only once the loop
has brought the error well inside the range of the next stage. The stage
goes from s to s + 1 when all of these hold at the end of a sum:

- the sum gives an update, and it is the 2\ :sup:`K1+1`-th update at stage s
  (K1 = ``cfg.fll_k1``, so two time constants of the proportional path,
  which leave about e\ :sup:`-2` of the error, for every K1; for K1 of 16 or
  more the stage never changes);
- s is below ``cfg.fll_steps``;
- c + 2(s + 1) is at most 16, with c the dump length exponent defined under
  the loop filter, so a sum never covers more than 65,536 chips.

The sum that makes the step still gives its update, and the next sum (of
4\ :sup:`s+1` dumps) is a reference only. The rate is cleared after that last
update at the old length, because the noise it gathered would count four times
at the new length.

Channel control sets the word between bins from the winning bin and its two
neighbours (see Hand-off in the channel control guide), which leaves at most a
quarter bin without noise. Noise in the three bins can still leave half a bin
(2\ :sup:`20`), and more with few segments at a low chip SNR. For a whole
M = 128 cell of one path in white noise at 0.15 dB, 11% of hand-off words lie
beyond half a bin with the carrier in bin 0 and 21% with it in bin 6, up to
1.9 bins (``python3 dv/model/check_fraction.py --noise 0.15 --bin 6``). The
FLL rule of the interface specification does not cover such a hand-off. With that residual the first stage needs a sum of at most 256
chips, which turns by a quarter of the way to the alias point. At a chip SNR of
-15 dB a 64-chip dump is too noisy for the first stage, so set ``DUMP.CHIPS``
to 256 when you use the steps. The settings for each spreading factor are given
in the interface specification (FLL pull-in).

Angle
~~~~~

Each sum is accumulated in 30 bits and brought to a 16-bit mantissa without a
divider. With the ones' complement magnitudes of both rails::

    u  = (re XOR sign(re)) OR (im XOR sign(im))
    L  = index of the highest set bit of u among bits 1 to 29, or 0
    mr = floor(re * 2^14 / 2^L)
    mi = floor(im * 2^14 / 2^L)

Both mantissas lie in -2\ :sup:`15` to 2\ :sup:`15` - 1. With the mantissas
of the sum before, the product S\ :sub:`m` S\ :sub:`m-1`\ :sup:`*` is::

    d = floor(mr[m] * mr[m-1] / 2) + floor(mi[m] * mi[m-1] / 2)
    x = floor(mi[m] * mr[m-1] / 2) - floor(mr[m] * mi[m-1] / 2)

and bits 30 to 15 of d and x, as signed 16-bit values, go to a vectoring
CORDIC identical to the symbol unit's (``snf_cordic``). Its phase output θ,
a signed 12-bit value with 4096 = 2π, less the bias on the first update, is
the angle Δφ between the two sums.
The angle does not depend on the amplitude of the dumps, so the loop gain is
the same at every signal level.

Loop filter
~~~~~~~~~~~

With c = ceil(log2 ``cfg.dump_chips``), taken as the bit length of
``dump_chips`` - 1, and e = θ * 2\ :sup:`19` as a 32-bit signed value, every
update is::

    p = floor(e / 2^(K1 + c + 2s))                        (0 when K1 = 0)
    R = clamp(R + floor(e / 2^(K2 + c + 2s)), -2^30, 2^30) (R unchanged when K2 = 0)
    word = word + p + R

where K2 = ``cfg.fll_k2`` and R is the rate, set to 0 by ``fll_start``,
``set_valid``, ``restore`` and a step of the stage. A step reaches ``o_freq``
24 cycles after the dump that completes the sum.

At two samples per chip a word error δ turns a sum of D 4\ :sup:`s` chips by
Δφ = 2π δ D 4\ :sup:`s` / 2\ :sup:`31`, which makes e = δ D 4\ :sup:`s`. The
proportional path therefore removes a fraction a = (D / 2\ :sup:`c`)
2\ :sup:`-K1` of the error per update, between 1/2 and 1 times
2\ :sup:`-K1` and exactly 2\ :sup:`-K1` when D is a power of two, at every
stage and every signal level. The integral path adds b = (D / 2\ :sup:`c`)
2\ :sup:`-K2` of the error per update to the rate, so the loop follows a
frequency ramp without error. The integral path alone (K1 = 0) does not
settle. The angle is linear up to ±π, that is for word errors below
2\ :sup:`30` / (D 4\ :sup:`s`), and aliases beyond.

The carrier phase of a sum is that of its middle, so the angle between two sums
measures the mean of the errors during both. With e\ :sub:`m` the error during
sum m, the loop is::

    R[m+1] = R[m] + b (e[m] + e[m-1]) / 2
    e[m+1] = e[m] - a (e[m] + e[m-1]) / 2 - R[m+1]

and its characteristic equation is 2z\ :sup:`3` + (a + b - 4) z\ :sup:`2` +
(2 + b) z - a = 0. With K2 = 0 the rate stays 0 and the error follows
z\ :sup:`2` - (1 - a/2) z + a/2 = 0, whose roots are 0.70 and 0.18 for a = 1/4, so 8 updates leave 6% of the
error. The integral path adds a slow root, which at K2 = K1 + 4 holds the
error for tens of updates. The unit testbench's dumps carry the phase at their
end, for which the loop is z\ :sup:`2` - (2 - a - b) z + (1 - a) = 0.

AFC
---

``i_cmd.afc_start`` starts the AFC with a zero average. For every ``i_diff``
with ``valid`` high and a magnitude other than 0 the phase φ =
``i_diff.phase`` (signed 12-bit, 4096 = 2π) is folded to remove the data and
averaged on a circle::

    F = 4 φ mod 4096 (DQPSK) or 2 φ mod 4096 (DBPSK)
    d = (F * 2^14 - A) mod 2^26, as a signed value
    A = (A + floor(d / 2^s)) mod 2^26, as a signed value

with s = ``cfg.afc_avg_shift``. The average A is 26-bit signed with 14
fractional bits. It is divided back to the decision phase with rounding::

    o_afc_phase = floor((A + 2^15) / 2^16)   (DQPSK, -512 to 512)
    o_afc_phase = floor((A + 2^14) / 2^15)   (DBPSK, -1024 to 1024)

``o_afc_phase`` follows a symbol 4 cycles after ``i_diff.valid``. Symbols must
be at least two cycles apart, which an assertion checks. Every symbol also
steps the word, unless ``cfg.afc_gain`` is 0::

    step = floor(A * 2^3 / 2^(c + g))   (DQPSK)
    step = floor(A * 2^4 / 2^(c + g))   (DBPSK)

with g = ``cfg.afc_gain`` and c = ceil(log2 ``cfg.sf``), taken as the bit
length of ``sf`` - 1. The step reaches ``o_freq`` 5 cycles after the symbol.

A symbol lasts 2 SF samples at two samples per chip, so an average phase of
φ̄ per symbol (4096 = 2π) is a word error of φ̄ 2\ :sup:`19` / SF, and the step
is that error times 2\ :sup:`-g`. The shift by c stands in for the division by
SF. It applies SF / 2\ :sup:`c` of the intended step, exactly 1 when SF is a
power of two and just over 1/2 when SF is one above a power of two. The
remaining error only lowers the loop gain. The AFC loop integrates, so it
leaves no static frequency error either way. The average has a pole at
1 - 2\ :sup:`-s`, and the loop is critically damped for SF a power of two when
g = s + 2, more damped for larger g.

Reset values for the register map
---------------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Value
     - Meaning
   * - ``SEARCH_CENTRE.FREQ``
     - 0
     - Search around the nominal carrier
   * - ``FLL.K1``
     - 2
     - 1/4 of the error removed per update for dumps of a power of two
   * - ``FLL.K2``
     - 6
     - Rate gain 1/64 per update, K1 + 4
   * - ``FLL.DUMPS``
     - 64
     - Dumps per pull-in
   * - ``FLL.STEPS``
     - 0
     - Every dump is a sum of its own
   * - ``AFC.AVG_SHIFT``
     - 5
     - Average over about 32 symbols
   * - ``AFC.GAIN``
     - 7
     - Critical damping with ``AVG_SHIFT`` 5

Assertions
----------

Each module ends with assertions that its outputs carry no X after reset. The
FLL asserts that its dump count stays below ``fll_dumps`` while it runs, that
it makes no step once it has stopped and its pipeline is empty, that a bias
comes before the first update is formed, that every
mantissa fits in 16 bits, that the position within a sum stays below the sum
length, that a sum never exceeds 65,536 chips, and that an angle arrives from
the CORDIC whenever one is expected. A step of the stage and a dropped angle
have cover properties. The AFC asserts the symbol spacing and the range of
``o_afc_phase``. The top asserts that the word equals the search centre in
centre mode. The rate saturation has a cover property, and the testbench counts
it against its model.

Verification
------------

The testbench ``dv/unit/tb_carrier.sv`` holds a model of the arithmetic above,
written from this section. After every command, dump and symbol it waits for
the pipelines and compares ``o_freq``, ``o_afc_phase``, ``o_fll_running`` and
the centre mode with the model. The FLL and AFC tests close the loop in the testbench: each synthetic
dump or differential phase is rotated by the error between the true carrier and
the current ``o_freq``. Dumps are also driven on the other fingers to check the
selection. The tests are listed in ``dv/unit/carrier.tests`` and each runs in
under a second.

.. list-table::
   :header-rows: 1

   * - Test
     - Emphasis
   * - ``car_set_restore``
     - Word after reset, centre mode following the configuration, set,
       restore, clearing of both loops by ``set_valid`` and ``restore``, and
       ``set_valid`` with ``fll_start`` in the same cycle
   * - ``car_fll``, ``car_fll_seed12``
     - 128-chip dumps at a signal-to-noise ratio of 27 dB, a residual of half a
       bin (2\ :sup:`20`), K1 = 2, K2 = 6, 64 dumps. The word ends within
       1/16 bin (2\ :sup:`17`) and holds over 40 more dumps.
   * - ``car_fll_discard``
     - The same with 100-chip dumps and a change of main finger with
       ``discard`` and a phase jump after 30 dumps. One update fewer.
   * - ``car_fll_restart``
     - ``fll_start`` three times on a running FLL with no set or restore
       between. The first dump after each start gives no update.
   * - ``car_fll_level``
     - Noise-free 100-chip dumps at the AGC target (512 per chip) and 12 dB
       below, a residual of half a bin, K1 = 2, K2 = 6. At both levels the
       first update removes a + b = 0.2075 of the error within 2%, and over
       24 dumps the residual stays within 2% of the start from the loop of
       the characteristic equation above, computed in floating point.
   * - ``car_fll_steps``, ``car_fll_steps_seed13``
     - 256-chip dumps at a chip SNR of -15 dB, a residual of half a bin,
       ``fll_steps`` 2, K1 = 2, K2 = 6, 215 dumps. The stage steps after 9 and
       45 dumps, and the word ends within 2\ :sup:`12`, 1/8 cycle per
       65,536-chip symbol.
   * - ``car_fll_steps_cap``
     - 8,192-chip dumps with ``fll_steps`` 7. The stage stops at 1 (32,768
       chips).
   * - ``car_fll_transition_dbpsk``, ``car_fll_transition_dqpsk``
     - Noise-free 256-chip dumps, a residual of a quarter bin, K1 = 2, K2 = 0,
       60 dumps. From dump 20 on every fifth dump is turned by π (DBPSK) or a
       random multiple of π/2 (DQPSK). Every transition gives no update and the
       word stays within 1/128 bin (2\ :sup:`14`).
   * - ``car_fll_bias``
     - 16-chip dumps, K1 = 2, K2 = 6, a word 5 bins and 40/128 bin from the
       centre that is the carrier, and a first dump whose chips centred before
       sample 15 of the finger still turn at the centre word, summed chip by
       chip in floating point. Without the bias the first update moves the
       word by more than 1/16 bin. With the bias of the channel control
       guide's rule (43) it stays within 1/64 bin, and after a ``discard``
       the bias is dropped.
   * - ``car_rate_saturation``
     - K1 = 0, K2 = 1 with fast rotation, so that the rate saturates
   * - ``car_afc_dqpsk``
     - SF 100 (not a power of two). With ``afc_gain`` 0 a drift of 150 per
       symbol is tracked within 4 by ``o_afc_phase`` over random data while the
       word stays put. With ``afc_gain`` 4 the loop removes the frequency error
       to within 3 phase units per symbol.
   * - ``car_afc_dbpsk``
     - The same for DBPSK at SF 64 with a drift of 300
