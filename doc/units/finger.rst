Rake finger (snf_finger)
========================

A finger follows one propagation path. It receives the early, prompt and late
samples of every chip from its interpolator taps, multiplies them by the code
chip of its own generator and accumulates them in three complex correlators.
Each dump feeds a timing discriminator and a second-order loop filter, which
steers the finger's timing NCO in the interpolator by phase steps and
frequency updates. A lock detector compares the prompt energy per chip with a
threshold relative to the AGC target. The finger also passes every code-wiped prompt
chip to the symbol unit, and every prompt dump to the carrier loops and the
channel control. A chip can arrive in every cycle, and every recurrence holds
one carry-propagate add.

The top level instantiates the finger four times with ``INDEX`` 0 to 3. The
unit is built from six modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_finger``
     - Command decode, code wipe, dump and sub-dump control, early, prompt,
       late and prompt sub-dump accumulators, chip status, NCO control
   * - ``snf_finger_disc``
     - Block scaling, powers, dot product, reciprocal table, 10 stages
   * - ``snf_finger_loop``
     - Proportional and integral paths, frequency word, 3 stages
   * - ``snf_finger_weight``
     - Prompt magnitude, running level and loop weight of every dump,
       10 stages
   * - ``snf_finger_lock``
     - Two power pipelines, test lengths, test sums, choice of sum, thresholds,
       lock counter
   * - ``snf_finger_power``
     - Power per chip of a dump or sub-dump, 7 stages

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
     - Active configuration. The unit reads ``dot_disc``, ``el_offset``
       (through the taps), ``dll_k1``, ``dll_k2``, ``lock_max``, ``sf``,
       ``dump_chips``, ``lock_dwell``, ``lock_thresh`` and ``agc_target``.
   * - ``i_ctrl``
     - in
     - ``ctrl_t``
     - Not read. The nudge acts in the interpolator.
   * - ``i_taps``
     - in
     - ``chip_taps_t``
     - This finger's chip strobe and taps from ``snf_interp``
   * - ``i_code``
     - in
     - ``code_chip_t``
     - Code chip and flags of generator ``INDEX``, valid with the strobe
   * - ``i_cmd``
     - in
     - ``finger_cmd_t``
     - Assign and release from ``snf_dwell``, acted on when ``finger`` equals
       ``INDEX``
   * - ``i_symbol_locked``
     - in
     - ``logic``
     - Symbol timing is known, so dumps follow symbol boundaries
   * - ``o_nco``
     - out
     - ``nco_ctrl_t``
     - Arm, stop, phase step and increment of this finger's NCO
   * - ``o_wiped``
     - out
     - ``wiped_chip_t``
     - Code-wiped prompt chip with the code flags, to ``snf_symbol``
   * - ``o_dump``
     - out
     - ``prompt_dump_t``
     - Prompt dump, to ``snf_carrier`` and ``snf_dwell``
   * - ``o_status``
     - out
     - ``finger_status_t``
     - Assignment, lock, latest chip and discriminator

Assignment
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Command
     - Effect
   * - ``assign_valid``
     - ``o_nco.arm`` is driven in the same cycle with ``start_index``,
       ``nco_phase`` as ``start_phase`` and ``nco_freq`` as ``freq``. The
       correlators, the dump count, the discriminator, weight and loop
       pipelines, the weight level, the
       frequency correction and ``status.disc`` are cleared, the lock counter
       is set to ⌈``lock_max``/2⌉ (so a new finger counts as locked until
       proven otherwise) and ``status.active`` is 1 from the next cycle. A
       strobe in the cycle of the command is not taken.
   * - ``release_valid``
     - ``o_nco.stop`` is driven in the same cycle. The finger becomes
       inactive in the next cycle, its lock counter is 0 and its pipelines
       are cleared.

Assign and release are never given together for one finger. An assign to an
active finger restarts it.

The finger reads its code generator only on strobes, and the first strobe
after an assignment comes at least 16 cycles after the cycle of the start
sample (see Latency in the interpolator guide). Channel control therefore
assigns finger 0 while its generator may still be jumping, and the jump must
end before that strobe (see Hand-off in the channel control guide).

Correlators
-----------

While the finger is active, each strobe takes one chip. The code chip c
(0 means +1, 1 means −1) multiplies the early, prompt and late samples. A
negated −2048 becomes +2047, so every wiped value fits 12 bits. Three complex
28-bit accumulators add the wiped values.

A dump ends when a chip arrives, the current dump holds n ≥ 1 chips, and one
of these holds:

- ``i_symbol_locked`` is 0 and n ≥ ``dump_chips``;
- ``i_symbol_locked`` is 1 and the arriving chip starts a symbol (see below);
- n = 65,536 (a ceiling that keeps the accumulators from overflowing when a
  symbol-phase step lengthens a symbol).

The arriving chip is the first chip of the next dump. A dump therefore always
spans exactly ``dump_chips`` chips before symbol timing is known, whatever
the spacing of the chips in samples. ``o_dump.sym_aligned`` is the
start flag of the chip that ended the dump. The first dump after an
assignment starts with the first chip.

A chip starts a symbol when the generator flags it with ``sym_start``, or when
its ``sym_index`` is one above that of the previous chip the finger took since
its last assignment or release. The second rule covers a symbol timing step of
one chip earlier while the generator waits on chip 0 of a symbol. The step
skips that chip, and the symbol then begins at its chip 1. The finger's start
flag (in ``o_wiped``, ``o_status`` and the dump boundary) therefore marks every
symbol, so the symbol unit, the burst unit and the symbol-locked dumps see
each symbol begin. A step one chip later on chip 1 delivers chip 0 twice, and
both copies carry the flag.

``o_dump`` carries the prompt sum. The early and late sums go only to the
discriminator.

For the lock detector the prompt sum is also split into sub-dumps. Every dump
end closes a sub-dump. While ``i_symbol_locked`` is 0, a sub-dump also ends
when it holds h = min(max(⌈``dump_chips``/2⌉, 4), ⌊``sf``/2⌋) chips, counted
from the start of its dump, and the arriving chip starts the next one. Once
``i_symbol_locked`` is 1 the sub-dumps are the dumps. A sub-dump that ends a
dump is scaled by that dump's chip count n, any other by ``dump_chips`` (the
length of every dump before symbol lock). The sub-dumps are not output.

``o_wiped`` carries every taken chip: ``chip`` is the wiped prompt sample,
``sym_start`` is the finger's start flag, and ``sym_mid``, ``chip_in_sym`` and
``sym_index`` are the generator's fields for that chip.

Output timing
~~~~~~~~~~~~~

Cycle s is the cycle of the strobe, and cycle d the cycle in which
``o_dump.valid`` is 1.

.. list-table::
   :header-rows: 1

   * - Output
     - Cycle
   * - ``o_wiped``
     - s + 1
   * - ``o_status.chip_valid`` with ``chip_index``, ``code_phase``,
       ``fine``, ``sym_start``, ``chip_in_sym``, ``sym_index`` of the chip
     - s + 1
   * - ``o_dump`` (s of the chip that ends the dump)
     - s + 2
   * - ``o_status.disc``
     - d + 11
   * - ``o_nco.step``
     - d + 11
   * - ``o_nco.freq_valid``
     - d + 14
   * - ``o_status.lock_count`` and ``lock_faint`` after the last dump of a
       lock test
     - d + 11
   * - ``o_nco.arm``, ``o_nco.stop``
     - cycle of the command

Status fields not listed hold their value between events.
``status.code_phase`` is the generator epoch of the latest chip and
``status.fine`` its fine timing in 1/64 chip.

Discriminator
-------------

The discriminator works on the early, prompt and late dumps E, P and L. It
is selected by ``cfg.dot_disc``.

1. Block scaling. B is the number of bits that the widest of the six values
   (real and imaginary parts of E, P and L) needs as a signed number. All six
   are shifted right arithmetically by max(0, B − 15), so each fits 15 bits.
   The primed values below are the shifted ones.
2. Powers. \|X'\|\ :sup:`2` = X'\ :sub:`re`\ :sup:`2` +
   X'\ :sub:`im`\ :sup:`2`, exact.
3. Numerator and denominator.

   .. list-table::
      :header-rows: 1

      * - ``dot_disc``
        - Numerator
        - Denominator
      * - 0, early-minus-late power
        - \|E'\|\ :sup:`2` − \|L'\|\ :sup:`2`
        - \|E'\|\ :sup:`2` + \|L'\|\ :sup:`2`
      * - 1, dot product
        - (E'\ :sub:`re` − L'\ :sub:`re`) P'\ :sub:`re` +
          (E'\ :sub:`im` − L'\ :sub:`im`) P'\ :sub:`im`
        - \|P'\|\ :sup:`2`

   The dot product is Re{(E − L) P*} normalized by the prompt power of the
   same dump.
4. Reciprocal. A zero denominator gives a zero output. Otherwise k is the
   position of its leading one, and j the 8 bits below the leading one
   (truncated). The table entry R[j] = round(2\ :sup:`24` / (513 + 2j)) is
   2\ :sup:`15` over the middle of the mantissa interval 1 + j/256 …
   1 + (j + 1)/256. No divider is used.
5. Scaled numerator. v = ⌊num * 2\ :sup:`13 − k`\ ⌋, limited to −32768 …
   32767.
6. Output. disc = ⌊v R[j] / 2\ :sup:`12`\ ⌋, limited to ±65,536 for the power
   ratio and ±131,072 for the dot product.

``status.disc`` is signed Q16 in 32 bits: 65,536 stands for 1.0. The power
ratio lies in −1 … 1 and the dot product is limited to −2 … 2. Against
65,536 num/den computed exactly from the scaled values, the error is at most
0.2 % of the value plus 9 LSB (the reciprocal's mantissa error, the
truncation of v and the final shift). The testbench checks every dump within
0.25 % plus 16 LSB.

A positive output means the prompt point is late, that is, after the chip
centre. The early tap then sees more of the chip than the late tap.

S-curve
~~~~~~~

Let τ be the prompt point minus the true chip centre in chips (positive
late) and δ = e/64 the early-late offset, e = min(``el_offset``, 32). For an
ideal rectangular chip with unlimited bandwidth and no noise the
correlations are R(τ − δ), R(τ) and R(τ + δ), with R(x) = max(0, 1 − \|x\|),
and the outputs over 65,536 are

- power: (R(τ − δ)\ :sup:`2` − R(τ + δ)\ :sup:`2`) / (R(τ − δ)\ :sup:`2` +
  R(τ + δ)\ :sup:`2`), which for \|τ\| ≤ δ is 2τ(1 − δ) / ((1 − δ)\ :sup:`2` +
  τ\ :sup:`2`), slope 2/(1 − δ) at zero;
- dot product: (R(τ − δ) − R(τ + δ)) / R(τ), limited to ±2, which for
  \|τ\| ≤ δ is 2τ / (1 − \|τ\|), slope 2 at zero.

Both cross zero at τ = 0 with a positive slope and are odd in τ. At
``el_offset`` 32 (δ = 1/2, the reset value):

.. list-table::
   :header-rows: 1

   * - τ (chip)
     - Power ratio
     - Dot product
   * - 0
     - 0
     - 0
   * - 1/16
     - 0.2462
     - 0.1333
   * - 1/8
     - 0.4706
     - 0.2857
   * - 1/4
     - 0.8000
     - 0.6667
   * - 1/2
     - 1.0000
     - 2.0000

With RRC chips the S-curve is that of the whole receive chain. The
transmitted pulse passes the 33-tap receive filter, the cubic interpolator
works on two samples per chip, and each correlator also collects the
neighbouring chips, weighted by the code's autocorrelation at their distance.
The early and late points lie between chip centres, so these neighbours do
not cancel there. The interpolator's phase error moves the zero crossing by
a few thousandths of a chip, depending on where the chip centre falls
between samples. It is zero when the centre falls on a sample or half-way
between two.

When a dump spans whole code periods, each neighbour k chips away is
weighted by the periodic autocorrelation R[k]/P, and the curve is fixed. The
reference model computes it with ``floating.s_curve_chain``. For the reset
Gold code, the recommended receive filter, roll-off 0.35 and the chip centre
on a sample, the values are:

.. list-table::
   :header-rows: 1

   * - τ (chip)
     - Power ratio, δ = 1/2
     - Dot product, δ = 1/4
   * - 1/16
     - 0.2140
     - 0.0936
   * - 1/8
     - 0.4148
     - 0.1902
   * - 1/4
     - 0.7345
     - 0.3970
   * - 1/2
     - 0.9924
     - 0.8282

Over ±3/4 chip they differ from the ideal raised-cosine curve by up to 9%
(power) and 23% (dot product) of its peak. A dump shorter than the code
period sees only part of the code, so its neighbours weigh differently in
every dump. With 16-chip dumps a single output can be off by a large part of
the peak even without noise.

To measure the S-curve, set ``DLL_K1`` and ``DLL_K2`` to 0, so the loop
neither steps nor retunes the NCO, move the finger with ``NUDGE`` and read
``DISC``. Each reading is one dump, so make the dump one code period long
(the SF and ``DUMP_CHIPS`` equal to the period) and keep the data symbols
constant, as in the preamble.

Loop filter
-----------

Every discriminator output updates the loop, with K1 = ``dll_k1``,
K2 = ``dll_k2`` and the weight shift w of the dump (below). A gain field of 0
turns its path off.

.. list-table::
   :header-rows: 1

   * - Path
     - Update per dump
   * - Proportional (K1 ≠ 0)
     - ``o_nco.step`` with ``phase_step`` = ⌊disc * 2\ :sup:`16` /
       2\ :sup:`K1 + w`\ ⌋, limited to ±(2\ :sup:`30` − 1), in 2\ :sup:`-32` chip
   * - Integral (K2 ≠ 0)
     - c = c + ⌊disc * 2\ :sup:`11` / 2\ :sup:`K2 + w`\ ⌋, limited to
       ±2\ :sup:`24`, then ``o_nco.freq_valid`` with ``freq`` =
       ``nco_freq`` + c

The correction c starts at 0 on assignment. A step stays under a quarter
chip, so a step and a nudge piece together stay under half a chip. A
positive step advances the NCO and moves the prompt point earlier.

If g is the discriminator slope at zero (2/(1 − δ) for the power ratio, 2 for
the dot product), a timing error of τ chip gives a step of g 2\ :sup:`-K1` τ
chip and an increment change of g τ 2\ :sup:`27 − K2` per sample. With the
reset values (K1 = 4, K2 = 10, 64-chip dumps, δ = 1/2) the power-ratio loop
removes a quarter of the timing error per dump. The DLL tests below start
0.3 chip off at ±200 ppm with these values and are within 1/16 chip after
14,000 samples (about 110 dumps).

Weight before symbol lock
~~~~~~~~~~~~~~~~~~~~~~~~~

Before symbol lock a dump can straddle a data phase change, which cancels its
early, prompt and late sums together. Both discriminators are normalized per
dump, so such a dump still gives an output near full scale, and a dump
cancelled at its middle has an S-curve of negative slope. The loop therefore
takes every dump closed before symbol lock at a weight set by its prompt sum P
against a running level r:

1. m = max(\|P\ :sub:`re`\|, \|P\ :sub:`im`\|) +
   ⌊min(\|P\ :sub:`re`\|, \|P\ :sub:`im`\|) / 2⌋.
2. The first such dump after an assignment sets r = m and has w = 0.
3. Otherwise t = r − ⌊r/4⌋ and b is the number of j in 0 … 3 with
   m < ⌊t / 2\ :sup:`j`\ ⌋. The weight shift is w = 2b, so the dump counts
   with weight 4\ :sup:`−b`.
4. r becomes r + ⌊(m − r)/16⌋ when b = 0, and r + ⌊(m − r)/64⌋ otherwise.

A dump closed after symbol lock has w = 0 and leaves r unchanged, so the loop
after symbol lock is as in the table above. A dump cancelled at its middle
keeps little more than its noise and counts with a small weight, and one that
holds a quarter of its chips on the other side of a change keeps about half
of the path's magnitude and counts with about 1/4. Weak dumps move r four
times more slowly, so the 16 changes of a unique word of ones lower it by at
most about a fifth. A dump that keeps
three quarters of the level counts in full, so noise and a small timing error
seldom lower the gain. A lasting drop of the path's power lowers the gain
until r follows it, at 1/64 per dump.

The weight works on the dump that the discriminator output belongs to and
adds no latency. Level updates must lie at least four cycles apart, which
the minimum ``dump_chips`` of 4 ensures.

Lock detector
-------------

For each dump of n chips the detector forms the dump power per chip
c = \|P\|\ :sup:`2` / n in squared LSB of the tap samples, without a
divider:

1. B is the number of bits the wider part of P needs as a signed number.
   P' = ⌊P * 2\ :sup:`16 − B`\ ⌋ fits 16 bits (the shift can be left or
   right).
2. w = P'\ :sub:`re`\ :sup:`2` + P'\ :sub:`im`\ :sup:`2` (32 bits) and
   w\ :sub:`h` = ⌊w / 2\ :sup:`16`\ ⌋.
3. k is the position of the leading one of n and j the 7 bits below it
   (truncated, so j is exact for n < 256). The table entry is
   Q[j] = round(2\ :sup:`15` / (1 + j/128)).
4. c = min(2\ :sup:`24` − 1, ⌊w\ :sub:`h` Q[j] * 2\ :sup:`−a`\ ⌋) with
   a = k − 2B + 31. The exponent a can be negative for a strong dump, and
   the value then saturates.

The same steps give, for every sub-dump of P\ :sub:`j` with scale n, the
value c\ :sub:`j` = \|P\ :sub:`j`\|\ :sup:`2` / n, so the sub-dumps of a
dump add up to a noncoherent version of c.

A lock test compares two sums, each with its own threshold: S, the sum of the
c values of its dumps, and S\ :sub:`sub`, the sum of the c\ :sub:`j` of all
their sub-dumps (saturating at 2\ :sup:`32` − 1). A test ends with the first
dump at which it holds at least ``lock_dwell`` dumps (0 acts as 1) and these
dumps hold at least a minimum of chips. The minimum is 256 chips before symbol
lock and 32 chips once symbol timing is known. A dump closed before symbol
lock counts as ``dump_chips`` chips and a dump closed after it as ``sf`` chips.
The minimum that applies is that of the dump that ends the test, by whether
the dump was closed after symbol lock. After symbol lock a test therefore
holds max(``lock_dwell``, ⌈32/``sf``⌉) dumps, 8 at SF 4 and 4 at SF 8, and
from SF 32 on it holds ``lock_dwell`` dumps as before. With D dumps in the
test::

   passes when S ≥ lock_thresh * agc_target * D
   passes when S_sub ≥ u * D

The sub-dump threshold per dump u is ``lock_thresh`` * ``agc_target``, as for
S, unless the test ended before symbol lock, ``lock_thresh`` is above 0x0100
and the test covers D * ``dump_chips`` ≥ 16 h chips, where h is the longest
sub-dump (Correlators). The excess over the AGC target power is then halved,
and from 64 h chips halved again::

   u1 = floor((lock_thresh * agc_target + 256 * agc_target) / 2)    16 h chips or more
   u2 = floor((u1 + 256 * agc_target) / 2)                          64 h chips or more

On a wrong code phase a test of k sub-dumps is at worst chi-square with k
degrees of freedom over k (below), whose spread falls as 1/√k, so four times
as many sub-dumps keep the rate of false passes with half the excess. The reset
threshold is derived for four dumps, and the halved one (1.4727) is what the
same rule gives for 16 degrees. The quartered one (1.2363) lies just above the
value for 64 degrees (1.2322). Because no sub-dump is longer than h, a test
never holds fewer sub-dumps than D * ``dump_chips`` / h, even with a short last
sub-dump of each dump. Note that the quartered threshold lies only 24 % above
the mean of a wrong code phase, so it relies on the AGC holding the power at
its target.

One of the two sums is chosen. A test chooses S\ :sub:`sub` when the previous
test found S\ :sub:`sub` > S, and S otherwise, and the first test after an
assignment chooses S. The test passes when the chosen sum passes its
threshold, holds when only the other sum passes, and misses when neither
passes. A test that ends with a symbol-locked dump but holds or follows a dump
closed before symbol lock also holds when neither sum passes. Its dumps from
before symbol lock (the first symbol-locked dump among them, since it opened
before) can hold phase changes and too few chips for a lowered threshold.
Below SF 8, where h is less than 4 chips, a test that ends before symbol lock
also holds when neither sum passes (see below).

Until symbol timing is known, the dumps are not aligned with the symbols, and
from the unique word on a data phase change can fall inside a dump and cancel
its coherent sum. A sub-dump holds at most half a symbol, so a phase change
cancels at most one of a symbol's sub-dumps. With the path's share s of the
AGC target power and the noise share ν (table below), a steady path at the
worst alignment keeps a mean of about h (1 − h / ``sf``) s + ν per dump in
S\ :sub:`sub`, against at most 1 on a wrong code phase. This is 2 s + ν at SF
8 with 4-chip sub-dumps, and 256 chips hold 64 such sub-dumps, which is why a
test covers at least 256 chips and why a sub-dump holds at least 4 chips.
Such a change makes S\ :sub:`sub` larger than S, so the next test chooses
S\ :sub:`sub`, while the unmodulated preamble keeps S larger and its tests
keep the full gain of the dump. A test cannot foresee the first change after
a stretch without one, so its chosen S can cancel while S\ :sub:`sub` still
holds the path's power. The test then holds, and the counter does not fall.
Because the choice depends only on earlier dumps and only the chosen sum can
pass a test, a finger on a wrong code phase passes a test no more often than
on its more frequent sum alone. A test that counted a pass on either sum would
pass such a finger more often (0.158 of its tests with 1,000-chip dumps at SF
100, below). After symbol lock the two sums are equal and share one
threshold, so a test never holds.

The AGC target T = ``agc_target`` stands for a mean power of 256 T squared
LSB per complex sample (frontend section) and ``lock_thresh`` is unsigned
8.8, so a test passes when the mean of c is at least ``lock_thresh``/256
times the AGC target power. Because c saturates, a test can pass only while
``lock_thresh`` * ``agc_target`` is below 2\ :sup:`24`.

The statistic is normalized to the noise floor of the dump, so one threshold
serves every dump length. The AGC holds the total power ahead of the chip
filter at its target, and the filter passes half of the noise. With the power
of the finger's own path, of the other paths and of the noise ahead of the
filter given as shares s, i and 2ν of the AGC target power (s + i + 2ν = 1),
the mean of c is:

.. list-table::
   :header-rows: 1

   * - Finger
     - Mean of c over the AGC target power
   * - On a path, at the chip centre
     - n s + i + ν
   * - On a wrong code phase or on noise
     - s + i + ν, between 1/2 and 1

On a wrong code phase the largest pass rate comes with one path and no
noise. The sum of n code chips then tends to a real Gaussian, so each dump is
chi-square with one degree of freedom and a test is chi-square with
``lock_dwell`` degrees over ``lock_dwell``. The reset threshold 0x01F2
(1.945) is the smallest 8.8 value that such a finger passes with probability
0.1 or less at the reset ``lock_dwell`` of 4. Noise lowers the rate (0.007
at 0 dB chip SNR), and short dumps lower it too (0.079 at 4 chips, where the
sum of chips is not yet Gaussian).

On S\ :sub:`sub` the sum of a test spans more sub-dumps than dumps, so its
spread is smaller, and its threshold is lowered only as far as the number of
sub-dumps allows. Before symbol lock a wrong code phase chooses
S\ :sub:`sub` in about half of its tests, and it holds in some of the others.
A test that covers more than ``lock_dwell`` dumps has a smaller spread on S
too, so a wrong code phase passes it less often than at ``lock_dwell`` dumps.

The script ``python3 dv/model/lock_stats.py`` derives the value and estimates
the pass rates at every dump length and at the operating points of the
top-level path tests (model test ``lock_stats``). For twenty-two sets of
dump length, SF and ``lock_dwell`` (ten at ``lock_dwell`` 4, with uneven last
sub-dumps, and twelve from 4-chip dumps at SF 4 to 64-chip dumps at SF 64
with ``lock_dwell`` 1), it runs a wrong code phase through 20 tests in a row
with the test lengths, thresholds, choice of sum and hold above. The table
below gives the largest rates it found at the reset values (seed 1), leaving
out the holds and the share of the three sets below SF 8.

.. list-table::
   :header-rows: 1

   * - Wrong code phase before symbol lock
     - Largest rate
     - Dumps
   * - S passes
     - 0.102
     - 4,096 chips at SF 1,000
   * - S\ :sub:`sub` passes
     - 0.073
     - 1,000 chips at SF 100
   * - Either sum passes
     - 0.158
     - 1,000 chips at SF 100
   * - Test passes (counter rises)
     - 0.085
     - 1,000 chips at SF 100
   * - Test holds
     - 0.073
     - 1,000 chips at SF 100
   * - Share of tests locked, p/(1 − p − h)
     - 0.101
     - 1,000 chips at SF 100

The script also estimates the rates of a single path at 10 dB chip SNR whose
phase changes at every symbol, at every alignment of the symbols against the
dumps, with ``lock_dwell`` 1 unless noted. Its counter falls only when neither
sum passes. At fourteen points (4-, 8- and 12-chip dumps at SF 16, 4-, 5-, 8-
and 16-chip dumps at SF 8, 16-chip dumps at SF 16 with ``lock_dwell`` 1, 2
and 4, 32- and 64-chip dumps at SF 16, 64-chip dumps at SF 64, and 256-chip
dumps at SF 64 with ``lock_dwell`` 4) at least one sum passes every test at
every alignment. The script fails if a test passes a wrong code phase more
than 4 sigma above 0.1, if such a finger is locked in more than 0.116 of its
tests, or if one of these steady paths passes neither sum in more than 0.001
of its tests at the worst alignment.

Below SF 8 a sub-dump holds h = ⌊``sf``/2⌋ chips, fewer than 4 (2 at SF 4).
At the worst alignment half of them hold a phase change, so S\ :sub:`sub`
keeps no more than a wrong code phase (mean s + ν). With 4- or 8-chip dumps at
SF 4 and a phase change at every symbol neither sum passes at the worst
alignment, and the mean over the alignments is 0.5. No threshold separates
the path from a wrong code phase there, so before symbol lock a miss holds the
counter, and only a pass moves it. A finger then keeps the lock it was
assigned with until symbol lock, which at these SF comes a few hundred chips
after the preamble. A finger on a wrong code phase keeps it just as long, and
after a hand-off on a false alarm the burst ends by the unique-word timeout
rather than by a loss of lock. Its counter seldom rises, because with tests
of 256 chips the chosen sum passes it in about 0.0015 of its tests (4- and
8-chip dumps at SF 4). The script prints these points and does not check
them.

After symbol lock the dumps follow the symbols, so a dump holds no phase
change, and a single dump below SF 8 cannot tell a path from a wrong code
phase. A 4-chip dump of a path at 10 dB chip SNR misses the reset threshold in
0.015 of its tests at the chip centre, while a wrong code phase passes it in
0.14 (two such dumps pass it in 0.24, because the sum of 4 chips takes few
values). The 32-chip minimum was chosen from the script's symbol-lock points
(SF 4 to 64 with ``lock_dwell`` 1, 2 and 4, seed 1):

.. list-table::
   :header-rows: 1

   * - SF, ``lock_dwell`` 1
     - Dumps a test
     - Wrong phase passes
     - Without the minimum
     - Path at 10 dB misses, 13/64 chip off
     - Without the minimum
   * - 4
     - 8
     - 0.027
     - 0.138
     - below 1e-5
     - 0.061
   * - 8
     - 4
     - 0.084
     - 0.290
     - below 1e-5
     - below 1e-5
   * - 16
     - 2
     - 0.166
     - 0.210
     - below 1e-5
     - below 1e-5
   * - 32
     - 1
     - 0.215
     - 0.215
     - below 1e-5
     - below 1e-5

The timing error of 13/64 chip is the largest that finger 0 showed after
symbol lock in ``top_lock_dump8_sf4_max1_uw_ffff`` and
``top_lock_dump8_sf4_max2_uw_ffff`` (bench traces, not a test check). Up to SF 8 every test then
holds at least four dumps, and a wrong code phase passes within the bound of
the reset threshold at every ``lock_dwell``. A minimum of 16 chips would leave
two dumps at SF 8, and one of 64 chips would double the test of the fade and
reacquisition tests (SF 16, ``LOCK.DWELL`` 2), whose loss of lock must stay
at ``LOCK_MAX`` x ``LOCK.DWELL`` symbols. Above SF 8 a test of fewer than four
dumps still passes a wrong code phase more often than a tenth of the time
(0.17 at SF 16 and ``lock_dwell`` 1). The script fails if a test after symbol
lock passes a wrong code phase above the bound up to SF 8, if the minimum
raises that rate at any of its points, if the path misses more than 0.001 of
its tests 13/64 chip off, or if the fade tests' test grows.

The table below gives its estimates at the reset values (seed 1, 100,000
tests a point) for the second path, at half the main path's amplitude, for
tests of four dumps. At SF 4 the minimum makes a test after symbol lock eight
dumps long, which the table does not cover.

.. list-table::
   :header-rows: 1

   * - SF
     - Chip SNR
     - Dump
     - Second path passes
     - Wrong phase passes
   * - 4
     - 12 dB
     - 4 chips (symbol)
     - 0.2347
     - 0.0566
   * - 16
     - 6 dB
     - 16 chips (symbol)
     - 0.8672
     - 0.0384
   * - 64
     - 0 dB
     - 64 chips
     - 0.9997
     - 0.0088
   * - 1,000
     - −6 dB
     - 64 chips
     - 0.6483
     - 0.0008
   * - 1,000
     - −6 dB
     - 1,000 chips (symbol)
     - 1.0000
     - 0.0010

A single path on its own finger passes more than half of its tests at the
reset values down to about −13 dB chip SNR with 64-chip dumps, and lower with
longer dumps. Short symbol dumps need more. At SF 16 a test of four symbol
dumps misses a single path at -5.9 dB chip SNR in 0.34 of its tests at the
chip centre and 0.40 an eighth of a chip off. A symbol frame one chip off the
transmitted boundary puts a chip of the neighbouring symbol in every dump, and
the misses then rise to 0.46 and 0.52, so the counter drifts down and loses
lock within 115 tests in about 0.1 to 0.4 of the bursts (``python3
dv/model/lock_stats.py --frame 16 -5.9 115``). A frame four chips off at
-5.34 dB raises the misses from 0.23 to 0.67 at the chip centre, and a counter
that starts at a ``lock_max`` of 12 runs out within 20 tests in about 0.2 to
0.7 of the bursts (``lock_stats.py --frame 16 -5.34 20 --slips 0 4 --lock-max
12``). At SF 4 a single path needs about
+2 dB chip SNR, and a path at a quarter of the main path's power lies too
close to the floor of a 4-chip dump, so its finger loses lock once the dumps
follow the symbols. A longer ``LOCK.DWELL`` keeps such a path at the cost of
a slower loss of lock.

Two paths of nearly equal power at SF 4 leave each finger a small margin,
because the other path adds its whole power to the dump while the own path
brings only half of the total. At 9.36 dB chip SNR with the second path at
0.98 of the first one's amplitude, the mean statistic of a test after symbol
lock is 2.32 and 2.26 times the AGC target power for the fingers on the first
and second path, and a test of eight symbol dumps misses them in 0.25 and 0.29
of the tests. The AGC holds its gain wherever it stands at the hand-off once
the power lies within 3 dB of the target (frontend unit guide, Freezing), and
with two such paths the power over 128 chips changes by several per cent with
the code and the data. At 0.95 of the target the misses rise to 0.32 and 0.37,
and a counter with ``lock_max`` 8 falls to 0 within a burst of 231 tests in
0.11 and 0.28 of the bursts. At 1.10 of the target neither falls (``python3
dv/model/lock_stats.py --paths 4 9.36 0.98 231 --lock-max 8``, which counts
the other path as random chips at the chip centre and prints these points
without checking them). A symbol frame one chip off lowers the means to 1.63 and
1.60, and at the target a test then misses in 0.77 and 0.78 of the tests, so
both counters run down in every such burst and a finger that a REACQ run
assigns on the same frame never reaches ``lock_max`` (``--slip 1``). Below SF
16 the boundary bank moves such a frame by a chip at its early point in data
symbol 32 (symbol unit guide, Boundary bank).

The lock counter moves once per test. A pass raises it by one, up to
``lock_max``, a hold leaves it, and a miss lowers it by one, down to 0. It starts at
⌈``lock_max``/2⌉ on assignment and is 0 after a release.
``status.locked`` is 1 while the finger is active and the counter is above 0.
``status.lock_count`` shows the counter. With ``lock_max`` = 0 a finger is
never locked.

``status.lock_faint`` is 1 after a miss whose sums S and S\ :sub:`sub` both
lie below 256 * ``agc_target`` * D, the AGC target power per dump, and 0
after any other test, an assignment or a release. Once the finger's path
has faded and the AGC has restored the total power, the mean of c is ν, half
the AGC target power, so nearly every test of that finger is faint. A finger on its path whose mean
statistic lies above ``lock_thresh`` seldom falls that low even when it
misses, which lets channel control tell a fade from a marginal path (channel
control guide, Fade check). A finger that passes with probability p and holds with
probability h drifts to 0 when p < 1 − p − h, and in the long run it is
locked in about p/(1 − p − h) of its tests. A wrong code phase at the reset
values is therefore locked about a tenth of the time after symbol lock, where
h is 0, and at most about as often before it (table above), except below SF 8,
where it stays locked until symbol lock.

Reset and assertions
--------------------

Reset makes the finger inactive with every valid bit, counter and correction
at 0. Data registers of the discriminator and lock pipelines are not reset.

``snf_finger`` ends with assertions that a strobe arrives only while the
finger is active, that assign and release never come together, that every
phase step is under a quarter chip, that no dump grows past 65,536 chips, that
no sub-dump spans two dumps, that every discriminator output meets the weight
of its dump, and that the control outputs, ``o_status`` and
every valid output carry no X out of reset. The discriminator asserts that the
power ratio stays within ±1, the weight that two level updates lie at least
four cycles apart, the loop filter that steps and the correction stay within their
limits, each power pipeline that a nonzero product of its
scaling is at least 2\ :sup:`26` (so a left shift always saturates), and the
lock detector that the last sub-dump of every dump leaves with the dump, that
the end of every test leaves the power pipelines with its dump, and that the
counter stays at or below ``lock_max``.

Verification
------------

The testbench ``dv/unit/tb_interp_finger.sv`` holds ``snf_interp``, four
fingers and a behavioural code generator per finger that steps on the strobe
and shows its chip combinationally. It makes its own samples: a random code of
1,023 chips at two samples per chip with raised-cosine (roll-off 0.5) or
rectangular chips,
a chosen timing and chip-rate offset, a fixed carrier phase and Gaussian
noise, quantized to 12 bits, or random full-scale samples. It checks:

- every strobe against its own timing NCO (index, fine timing and cycle) and
  every tap against a double-precision cubic Lagrange value (interpolator
  section);
- every prompt point against the transmitted chip the generator shows, so a
  lost or doubled chip fails at once;
- every wiped chip, chip status and prompt dump exactly, with the dump rule
  and latencies above, and the length of every dump before symbol lock;
- every discriminator output against an exact division of the block-scaled
  values (0.25 % plus 16 LSB);
- every phase step and frequency word exactly from the discriminator output
  and the weight of its dump;
- every lock test against the exact per-chip powers of the dumps and
  sub-dumps, the test lengths, both thresholds, the choice of sum and the
  hold, with a 2 % band around each threshold in which either outcome of that
  sum is accepted (where S and
  S\ :sub:`sub` lie within 2 % of each other, the bench takes the design's
  choice for the next test);
- in the ``lock`` tests, every dump and sub-dump power exactly.

The tests are in ``dv/unit/interp_finger.tests`` and run with ``make test``.
The amplitude is 700 (complex magnitude at the chip centre) with noise of
standard deviation 40 to 60 per rail unless noted.

.. list-table::
   :header-rows: 1

   * - Test
     - Emphasis and result
   * - ``finger_count_p200``, ``finger_count_m200``
     - ±200 ppm, fingers started at nominal increment, DLL on, 150,000
       samples, symbol-timed dumps (SF 100) in the second half. Every strobe
       is the next transmitted chip, and the strobe count equals the chips
       that passed. The timing error after settling stays within 1/16 chip
       (largest 0.022 chip measured).
   * - ``finger_skip_mid_dwell``, ``finger_repeat_mid_dwell``
     - +200 and −200 ppm over 60,000 samples. At least 16 one-sample
       (skip) or three-sample (repeat) chip intervals must fall inside a
       dump (48 and 49 measured). Every dump spans exactly ``dump_chips``
       chips and matches the bench sum.
   * - ``dll_emlp_p200``, ``dll_emlp_m200``, ``dll_dot_p200``,
       ``dll_dot_m200``
     - Both discriminators at ±200 ppm, two fingers starting 0.3 chip late
       and two 0.3 chip early, reset gains. After 14,000 samples every
       prompt point is within 1/16 chip of the truth (largest 0.020 chip
       measured).
   * - ``scurve_emlp``, ``scurve_dot``
     - Gains at 0, chip rate exact, nudged from −40/64 to +40/64 chip in
       4/64 steps, 10 dumps averaged per point, noise 10. Exactly one zero
       crossing within ±1/4 chip, within 1/64 chip of the truth, with a
       positive slope (0.005 to 0.007 chip measured, chip centres 0.3 sample
       after a sample).
   * - ``scurve_emlp_rect``, ``scurve_dot_rect``
     - As above with rectangular chips whose centres fall half-way between
       samples. A rectangular chip sampled at two samples per chip gives the
       same samples for any centre within half a sample, so only this
       symmetric phase has a defined true timing. Zero crossing within
       0.001 chip measured.
   * - ``interp_arm``
     - Arm, re-arm, release, and a finger on a wrong code phase whose lock
       counter falls to 0 while the others reach ``lock_max``
   * - ``interp_reset``
     - Reset in mid-dump with steps in flight, quiet outputs during reset,
       new assignments after it
   * - ``finger_sf4_step_on_start``
     - SF 4 with symbol-locked dumps. The bench's generators take 48 symbol
       timing steps, 16 of them one chip earlier while waiting on chip 0, the
       others on chips 1 and 3 either way. Every symbol that follows the
       previous one must begin with a start flag, and every dump and status
       must match the bench. Without the index rule the test fails at the
       first step on chip 0.
   * - ``interp_lagrange``, ``interp_short_dumps``
     - Random data with the DLL on, so the discriminator, loop filter and
       lock detector see arbitrary dumps, including 4-chip dumps
   * - ``finger_lock_floor``
     - Reset ``LOCK`` values and 64-chip dumps at amplitude 200 with noise
       447 per rail (−10 dB), the AGC target set to the total power and the
       DLL off. Three fingers on the path never lose lock and end at
       ``lock_max``, and a finger on a wrong code phase falls to 0. With the
       earlier share threshold 0x0030 on \|P\|\ :sup:`2`/n\ :sup:`2` the three
       path fingers fell to 0.
   * - ``finger_lock_phase``
     - A phase change of π every 16 chips (SF 16, no symbol lock), amplitude
       700 at 10 dB chip SNR, 16-chip dumps, ``lock_dwell`` 1, ``lock_max`` 2,
       DLL off. Three fingers start 4, 6 and 8 chips into a symbol, so a
       change falls in the middle of a sub-dump or of a dump. They never lose
       lock, and a finger on a wrong code phase falls to 0. Tested on the
       dump sums alone, the two fingers whose changes fall 8 and 10 chips
       into their dumps fell to 0.
   * - ``finger_lock_phase_max1``
     - As ``finger_lock_phase`` with ``lock_max`` 1, so a single miss drops
       lock. Without the hold, the finger whose changes fall 12 chips into its
       dumps fell to 0.
   * - ``finger_lock_phase_dump4_sf16``, ``finger_lock_phase_dump4_sf8``,
       ``finger_lock_phase_dump8_sf16``, ``finger_lock_phase_dump8_sf8``
     - As ``finger_lock_phase_max1`` with 4- or 8-chip dumps and a phase
       change every symbol at SF 16 or 8. The fingers start half a symbol,
       and 2 and 4 chips less, into a symbol, so with 4-chip sub-dumps the
       changes of one finger fall in the middle of a sub-dump. With tests of
       one dump and sub-dumps of half a dump, every path finger fell to 0
       with 4-chip dumps, and the finger whose changes fall in the middle of
       a sub-dump with 8-chip dumps.
   * - ``finger_lock_phase_dump4_sf4``, ``finger_lock_phase_dump8_sf4``
     - As ``finger_lock_phase_dump4_sf8`` at SF 4 with 4- or 8-chip dumps, so
       the sub-dumps hold 2 chips. The path fingers start 1, 0 and 3 chips into
       a symbol and must keep lock until symbol lock, which comes after 30,000
       samples. The finger on a wrong code phase must fall to 0 after it.
       Without the hold below SF 8, the fingers that start 1 and 3 chips in
       fell to 0 in the first test.
   * - ``finger_dll_phase_dump4_sf4``, ``finger_dll_phase_dump8_sf8``,
       ``finger_dll_phase_dump16_sf16``
     - As ``finger_lock_phase`` with the DLL at the reset gains and dumps of
       one symbol (4 chips at SF 4, 8 at SF 8, 16 at SF 16). The phase holds
       for 2,000 chips, changes on 16 symbols and then follows random data,
       and symbol lock comes after 12,000 samples (20,000 at SF 16). The path
       fingers start half a symbol, and one chip either side of it, into a
       symbol, and every prompt point must stay within a quarter chip of the
       truth (largest 0.16, 0.10 and 0.05 chip measured). Without the weight
       the finger half a symbol in walked 0.93, 0.79 and 0.57 chip off.
   * - ``finger_lock_symbol_sf4``
     - As ``finger_lock_phase_dump4_sf4`` with symbol lock after 4,000
       samples, and the path fingers must keep lock to the end of the run
       (about 4,000 symbol dumps). With a lock test of one symbol dump after
       symbol lock all three path fingers fell to 0.
