Symbol unit (snf_symbol)
========================

The symbol unit turns the code-wiped prompt chips of the four fingers into
data symbols. While the burst unit looks for the unique word, it integrates
the main finger's chips under 16 symbol timing hypotheses and gives a soft
decision for every hypothesis symbol. Once the unique word is found, it sets
the symbol phase of every code generator so that data symbol m has symbol
index m, integrates each finger on its own symbol boundaries, aligns the
fingers in a deskew buffer, combines their differential products, and
delivers hard and soft decisions. A fine timing search places the symbol
phase on the true boundary, within a chip, at the alignment, and a mid-symbol
transition detector keeps it there for the rest of the burst.

One pipelined CORDIC serves the hypotheses and the data symbols. The
hypotheses always win it, and data symbols use the cycles that the hypotheses
leave free.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_symbol``
     - Burst state, guard timer, data symbol sequencer, CORDIC arbiter,
       symbol phase commands
   * - ``snf_symbol_hyp``
     - Running sum of the main finger, 16 hypothesis integrators,
       differential products, alignment command, reading and combining of
       the product buffers
   * - ``snf_symbol_hyp_finger``
     - One per finger: running sum, hypothesis integrators, differential
       products and product buffer (``snf_ram_1r1w``, 256 x 64, with a
       written bit for each word) of that finger
   * - ``snf_symbol_fine``
     - Fine timing: two boundary search engines, the last windows and
       measurements of every hypothesis, the winner's estimate
   * - ``snf_symbol_bank``
     - Boundary bank: windows around the data boundaries of every finger in
       lock (one ``snf_ram_1r1w``, 128 x 64, per finger), per-candidate sums,
       the frame command
   * - ``snf_symbol_bank_dir``
     - Direction of each data symbol for the bank
   * - ``snf_symbol_finger``
     - One per finger: on-time and mid-symbol integrators, differential and
       timing products
   * - ``snf_symbol_deskew``
     - Deskew buffer (four ``snf_ram_1r1w`` columns, 32 x 97), readiness,
       combiner pipeline, eight result slots
   * - ``snf_symbol_weight``
     - Combining weights and the drop of weak fingers
   * - ``snf_symbol_agree``
     - Agreement check of each finger's products against the main finger's
   * - ``snf_symbol_norm``
     - Scaling of an integral to 16 bits
   * - ``snf_cordic``
     - 12-stage vectoring CORDIC
   * - ``snf_symbol_decide``
     - AFC correction, soft and hard decisions, phase error, gain of the
       timing error, outputs
   * - ``snf_symbol_timing``
     - Symbol timing loop and its one-chip steps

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
     - Active configuration. The unit reads ``sf``, ``dqpsk``,
       ``soft_shift``, ``stl_shift`` and ``stl_limit``.
   * - ``i_wiped``
     - in
     - ``wiped_chip_t [3:0]``
     - Code-wiped prompt chip of each finger with the flags of its generator,
       at most one per cycle per finger. ``chip_in_sym`` is only read from
       the main finger.
   * - ``i_finger_status``
     - in
     - ``finger_status_t [3:0]``
     - ``active`` and ``locked`` of each finger. The other fields are not
       used.
   * - ``i_main_finger``
     - in
     - ``logic [1:0]``
     - Finger whose chips feed the hypotheses. It can change during the
       search and must not change from ``uw_found`` until ``o_locked``
       rises.
   * - ``i_reacq``
     - in
     - ``logic``
     - High while channel control is in REACQ or raises ``o_erase`` in a
       fade check
   * - ``i_timing_cmd``
     - in
     - ``timing_cmd_t``
     - ``burst_start``, ``uw_found`` (with ``hyp`` and ``data_start``) and
       ``burst_end`` from the burst unit
   * - ``i_afc_phase``
     - in
     - ``logic signed [11:0]``
     - Phase subtracted from every decision phase, 4096 = 2π
   * - ``o_hyp``
     - out
     - ``hyp_decision_t``
     - One decision per completed hypothesis symbol, registered
   * - ``o_data``
     - out
     - ``data_decision_t``
     - One decision per data symbol, in order from data symbol 0,
       registered
   * - ``o_diff``
     - out
     - ``diff_phase_t``
     - Combined differential phase and magnitude of each data symbol that is
       not an erasure, in the same cycle as ``o_data``
   * - ``o_sym_phase``
     - out
     - ``sym_phase_cmd_t``
     - Symbol phase command to every generator, registered
   * - ``o_locked``
     - out
     - ``logic``
     - Symbol timing known. High from the handover to the end of the burst.

The unit supports SF from 4 to 65,536, the range of the ``SF`` register. The
configuration must not change during a burst.

Scaling of the symbol integrals
-------------------------------

An integral Y is the complex sum of the 12-bit chips of one symbol. Before
any product it is scaled to 16 bits with s = ceil(log2 SF) - 4::

    Y16 = clamp(floor(Y / 2^s), -32767, 32767)

For SF below 16, s is negative and the shift is to the left by -s. Because
abs(Y) is at most 2048 SF, the shifted value reaches 2\ :sup:`15` only in the
corner case of a full-scale negative sum, which the clamp takes to -32767. A
full-scale chip stream uses between half and all of the 16-bit range for
every SF.

The differential product of symbol m and its 16-bit form are::

    D  = Y16[m] * conj(Y16[m-1])
    Dq = floor(D / 2^16)      (each rail, -32765 to 32765)

D needs 32 bits per rail because the clamp keeps each product below
2\ :sup:`30`. Each pipeline stage holds at most one 16 x 16 multiply or one
add of about 32 bits.

Timing hypotheses
-----------------

``burst_start`` clears the unit and starts the search. The hypotheses count on
``chip_in_sym`` of the main finger's chips, from the chip on ``i_wiped`` in the
``burst_start`` cycle on. Hypothesis h has its symbol boundary at the chip with
``chip_in_sym`` equal to its offset.

.. list-table::
   :header-rows: 1

   * - SF
     - Hypotheses
     - Offset of hypothesis h
   * - 16 and above
     - 16
     - floor(h SF / 16)
   * - 4 to 15
     - SF
     - h

The first boundary of hypothesis h starts its symbol 0. Each later boundary
completes a symbol, and symbol n (n of 1 or more) gives the decision with
``o_hyp.sym_index`` = n from Dq = Y16[n] conj(Y16[n-1]) >> 16. Symbol 0 gives
no decision, so the first decision of every hypothesis has index 1. The
integrals come from a single running sum of the main finger, of which each
hypothesis keeps the value at its last boundary, so Y of a hypothesis symbol
is the difference of two sums (modulo 2\ :sup:`29`).

The soft values of ``o_hyp`` follow the data rule below, with the AFC phase,
and ``o_hyp`` leaves 24 cycles after the boundary chip is on ``i_wiped``.
``o_hyp`` is quiet from the second cycle after ``uw_found``.

Move of the main finger
-----------------------

The main finger can change during the search, for example when channel
control gives the main role to a stronger path while the unique word is
under way. Every generator follows the same symbol frame, so ``b`` (the
``sym_index`` of a boundary chip) names the same transmitted symbol on every
finger, and the index of a decision stays ``b`` - ``b0`` - 1 with ``b0`` the
``sym_index`` at the first boundary of its hypothesis, whichever finger gave
it. On a move the symbol integrals under way are dropped, and every
hypothesis starts again on the new finger's chips, which give their first
decision at the third boundary. The first chip of the new finger counts as a
jump for the fine timing.

Until then the products of the old finger, which ``snf_symbol_hyp_finger``
forms on its own chips, fill in. For each hypothesis the unit takes the
decision whose index is the last one given plus 1, from either finger. Once
the new finger reaches that index, or gives one already taken, the old
finger is no longer used for that hypothesis. A new finger ahead of the old
one by more than a symbol gives indices past the next one, and they are left
while the old finger is locked, so the old finger's products keep setting the
pace of the word. Each of them looks up its own symbol in the new finger's
product buffer, over the read port that is idle until ``uw_found``, and the
new finger's product is given in its place whenever the buffer holds that
symbol. The old finger's own product is given only for the symbols the new
finger has not decided, which are those before its first decision after the
move. When the old finger is not locked, the new finger's decision is taken
with the gap, as after a jump. Each index of a hypothesis
therefore leaves ``o_hyp`` once and in order, whether the word began before or
after the move. Decisions from the old finger give the fine timing no
measurement, because its windows lie on the new finger's chips.

A decision that meets another in the same cycle waits in a queue of four and
leaves a few cycles late. Each finger completes at most one hypothesis per
chip and the block delivers a chip at most every other cycle, so the queue
never fills. The unit bench's faster chip stream can fill it at SF 4, which
the assertion ``a_request_room`` flags.

When the main finger changes within about two symbols of ``uw_found``, the
new finger may not have written the first data symbols into its product
buffer. Such a symbol is combined from the other fingers whose words hold it,
and it leaves as an erasure when none does.

Unique word and handover
------------------------

``uw_found`` selects the winning hypothesis w and the hypothesis index
``data_start`` of data symbol 0. It is taken only during the search. 10 + n
cycles later, with n = min(SF, 16) hypotheses in use (13 cycles at SF 4 and
26 cycles from SF 16 on), after the step search of the fine timing (next
section), ``o_sym_phase`` carries the one command of the alignment::

    r            = offset of t + c + f
    delta        = r - SF if r >= SF, else r
    index_offset = -(b_w + data_start) - (1 if r >= SF, else 0)   (mod 2^20)

with t the hypothesis the step search takes and f its estimate, c the wrap
of t relative to w (next section), and b\ :sub:`w` the ``sym_index`` of the
main finger's chip at the first boundary of w. ``delta``
can be negative. The chip that starts data symbol m then has ``chip_in_sym``
0 and ``sym_index`` m on every generator. After ``uw_found`` the winner counts
its own chips from SF to SF, because the command rewrites the flags under it.

A finger symbol counts only if it starts on a ``sym_start`` chip that reaches
``i_wiped`` at least 30 cycles after the ``o_sym_phase`` pulse. The generators
change their flags two cycles after the pulse, so a finger must deliver every
wiped chip at most 28 cycles after its strobe. Symbols that started earlier
may mix old and new flags and are dropped.

Until the fingers take over, data symbols come from the product buffers.
Every finger (``snf_symbol_hyp_finger``) runs the hypotheses on its own chips
and keeps the 16 most recent Dq of every hypothesis, keyed by hypothesis and by
the ``sym_index`` of the chip at the boundary that ends the symbol, so the
products from ``data_start`` on survive the time the burst unit needs to
choose. Beside each word a register bit records whether the word was
written in the current search. A ``burst_start`` or ``burst_end`` clears these
bits in all four buffers in one cycle, and a word whose bit is clear never
counts, however many bursts ago it was written. The flags of every generator
follow the same symbol frame, so hypothesis h ends its symbols on the same
transmitted chip in every finger.
The buffers are read on the hypothesis t that the step search takes (Fine
timing), not on the winner, because equal unique-word correlations can put
the winner up to half a symbol from the boundary, and its products then mix
two symbols. Every hypothesis keeps integrating after ``uw_found`` until the
command, and from the command on only t does. Data symbol 0 on t ends at the
chip with the ``sym_index``::

    b_w + data_start + 1 + k

with k = 1 when the wrap c is SF, -1 when it is -SF and 0 otherwise. The read
starts 3 cycles before the command leaves ``o_sym_phase``.

Hypothesis t can end its symbols up to ceil(SF/16) chips after the aligned
boundary (one chip below SF 16), which would hold the last data symbol that
long past the end of the burst. From the chips that reach ``i_wiped`` 30
cycles after the ``o_sym_phase`` pulse on, which carry the command's flags, t
therefore ends its symbols on the aligned frame in every finger. A chip with
``sym_index`` s is given the tag s - 1 plus the tag of data symbol 0, and it
ends the running symbol of t when that tag is 1 to 3 ahead of the tag of the
boundary that started the symbol, compared modulo 8. For the first such chip
of a finger, that boundary is the last one of t on its own count, and a chip
on that boundary itself counts as before it. A frame boundary before the own
boundary of t thus ends the symbol in its place, and one after it is not
taken twice. The symbol in which a finger changes over is up to ceil(SF/16)
chips shorter or longer than SF, and its integral, with the magnitude and
soft values of the two products that use it, scales with its length. The
later symbols are whole symbols of the aligned frame, which also follow the
frame moves of the boundary bank and the steps of the timing loop, so the last
data symbol leaves the buffer within the guard time of the interface
specification.

The main finger writes every product. Another finger writes a product only
when it is ``active`` and ``locked`` in the cycle the product is ready, and
its hypotheses start again when it becomes inactive or, during the search,
when a chip's flags do not follow those of the previous chip. After
``uw_found`` it counts its own chips as the main finger does, so a finger that
is inactive at any time from ``uw_found`` on, or that has delivered no chip
since it became active, writes nothing more in the burst.

Data symbol m is read once the main finger has written it and every other
finger in lock that has written on t has passed it, or once the main finger is
8 symbols past it, so that a finger that stops cannot cost the main finger's
products. Every finger whose word holds m contributes with equal weight, as
in the combiner before the weights exist::

    S = sum of Dq over the contributing fingers    (18-bit)
    C = S                  if both rails fit in 16 bits
    C = floor(S / 4)       otherwise, on both rails

``o_data.fingers`` is the set of contributing fingers, which holds the main
finger unless the main finger changed just before ``uw_found`` (see Move of
the main finger). A symbol that the main finger has overwritten before it is read
leaves as an erasure. The sequencer reads the buffers at up to one symbol
every two cycles, and up to four symbols are in flight between a read and the
sequencer. A symbol reaches the sequencer 3 cycles after its read when none
is waiting ahead of it.

The read starts 7 + n cycles after ``uw_found`` (10 cycles at SF 4), on a
hypothesis up to half a symbol before the winner, so ``uw_found`` must arrive
at most 17 T - 46 - T/2 cycles after the cycle in which ``o_hyp`` carries the winner's
decision for the last unique-word symbol, with T the symbol period in cycles
(about 85 cycles at SF 4 and 250 Mcps). The burst unit gives ``uw_found``
one or two symbols after the first match of the window it takes, well inside
the bound.

The handover happens at data symbol H. When the main finger first writes a
differential product on the new phase, for data symbol p, H becomes the larger
of p and the next data symbol to be issued, after a symbol issued in that
cycle. A symbol that the buffer has not given yet therefore comes from the
combiner once the main finger has it. Data symbols
below H come from the buffer and H on from the combiner, and ``o_locked`` rises in the
cycle the sequencer reaches H. If the main finger never delivers a product,
the buffers keep supplying symbols and ``o_locked`` stays low.

Fine timing
-----------

From SF 16 on the hypotheses are SF/16 chips apart, so the winner can be up to
SF/32 chips from the true boundary, and below SF 16 equal unique-word
correlations can put it up to half a symbol from the boundary. During the
search ``snf_symbol_fine`` therefore
estimates, for every hypothesis h and every phase change, where in the two
segments around offset h the change lies. The estimate is the maximum
likelihood position of a step between two known symbol values, found in one
pass over the chips.

The window of h runs from the chip at offset h - 1 to the chip before offset
h + 1 (the offset of the last hypothesis, in the previous symbol, for h = 0),
so one window of each parity covers every chip, and two engines process every
main-finger chip. The window that starts on the boundary of an even hypothesis
goes to one engine and that on an odd one to the other. Below SF 16 with an
odd SF the window of hypothesis 0 therefore holds a single chip, and that of
hypothesis SF - 1 runs on to the boundary of hypothesis 1. A single chip
cannot tell a boundary on the offset from a later one, so that window gives no
measurement. At the window
start the direction u is taken from the
symbol of h so far, from its last boundary to the chip before the window,
scaled as Y16. It is reduced to 8 bits per rail by an arithmetic shift right
of max(0, k - 6), with k the highest set bit of the ones' complement
magnitudes of both rails ORed together. Because a carrier offset turns the
chips by the AFC phase a every symbol, u is then turned on by 17/32 of a, the
turn from the middle of the partial symbol to the boundary::

    angle = ((a >> 1) + (a >> 5)) mod 4096
    k     = ((angle + 32) mod 4096) >> 6
    u'    = (u (C + jS)) >> 8        (each rail, arithmetic shift)

with S = 127 sin(k pi / 32) and C = 127 cos(k pi / 32), taken from a
quarter-wave table of 17 values (0, 12, 25, 37, 49, 60, 71, 81, 90, 98, 106,
112, 117, 122, 125, 126, 127). For every chip r of the window, with
a = Re(r conj(u')) and b = Im(r conj(u')), three terms are summed::

    180 degrees:   2a
    +90 degrees:   a - b
    -90 degrees:   a + b

each shifted right (arithmetic) by max(0, ceil(log2 SF) - 14), which keeps a
sum inside 32 bits. The sum after n chips is the log-likelihood of a boundary
n chips into the window, up to a constant. For every change the engine keeps
the first position of the largest sum, counting the window start itself with
a sum of 0, and reports it relative to offset h (from minus the chips before
offset h up to the chips after it).

The decision of hypothesis symbol n then tells which change, if any, took
place at the boundary in the middle of that window. With d the decision phase
after the AFC correction, the change is the nearest quarter turn of d for
DQPSK and the nearest half turn for DBPSK. No change gives no measurement
(the unmodulated preamble gives none). Otherwise the window's position for
that change is a measurement of h. The unit keeps the last eight measurements
of every hypothesis. It keeps the windows of the last two symbols of every
hypothesis from SF 9 on, of the last four from SF 5 to 8 and of the last
eight at SF 4. A decision comes about SF chips and 13 cycles after its window
is written, so it finds its window at SF 16 with one chip per cycle and at
every SF at 250 Mcps. A decision that finds its window overwritten, which only
a faster chip stream can cause (SF 9 to 11 at one chip per cycle), gives no
measurement, and the assertion ``a_pending_tag`` flags it.

The main finger can stop during the search while its generator runs on. Its
next chip then has flags that do not follow the previous chip (a jump), and
the boundaries in the gap are skipped. A window that holds a jump chip, or
whose direction comes from a partial symbol that spans one, gives no
measurement. When the jump chip reaches the window engines, 12 cycles after it
is on the hypothesis input, every window still waiting for its decision is
dropped, because that decision comes from a symbol that spans the gap. A
decision therefore never meets an older window of its hypothesis in place of
its own.

The estimate of a hypothesis is taken from the measurements made before
``uw_found``. The histories are held from that cycle on, so every estimate of
the step search below sees the same measurements. Every mean is rounded to the
nearest chip, and halves are rounded up:

.. list-table::
   :header-rows: 1

   * - Measurements
     - f
   * - 8
     - mean of the middle two of the newest four and the middle two of the
       four before them
   * - 4 to 7
     - mean of the middle two of the newest four
   * - 3
     - the median
   * - 2
     - mean of the two
   * - 1
     - the measurement
   * - none
     - 0

The middle two of each four, and the median of three, drop a wild
measurement of a noisy window.

The burst unit keeps the earlier of equal unique-word correlations, which at a
low error rate, or with soft values that clamp, can be up to half a symbol
from the boundary. The
measurements of such a winner can point to both edges of its window, and
their mean then lies inside it. The boundary is therefore found from the
estimates of all 16 hypotheses. Far from the boundary a window holds no change,
and its estimate lies at the later edge for a hypothesis before the boundary
and at the earlier edge for one after it. The estimates thus turn from positive
to negative at the boundary. From the cycle of ``uw_found`` on, the unit asks
for the estimate of every hypothesis, one a cycle from hypothesis 0, and then
scores the step from h to h + 1 by::

    score(h) = e(h) + e(h-1) + ... + e(h-K+1) - e(h+1) - e(h+2) - ... - e(h+K)

with e the estimates as signed chips, indices modulo the number of
hypotheses N (16, or SF below 16), and K = min(4, floor(N/2)), so that the
two sides never share a hypothesis. A hypothesis without a measurement
counts with e = 0. The largest score is taken, and equal scores go to the step
whose h lies nearest the winner (in hypotheses, either way round), then to the
lower h. Of h and h + 1, the hypothesis t that has a measurement is taken when
only one of them has. Otherwise t is the one with the smaller magnitude of e,
and h on equal magnitudes. With no measurement at all every score is 0, so t
is the winner and f is 0.

The boundary is counted from the winner the short way round, up to
floor(N/2) hypotheses later. The wrap c is SF when t lies 1 to floor(N/2)
hypotheses after w and t < w, -SF when t lies further round the ring (before
w) and t > w, and 0 otherwise. The sums take one stage each, the largest score a four-level tree,
and the choice of t and the sum r four more stages, so the command comes 26
cycles later than a command on the winner's own estimate would. This is less
than the 51 cycles of the seven-step walk that the unit used before.

Boundary bank
~~~~~~~~~~~~~

The alignment places the boundary within 24 chips of the true one, and
``snf_symbol_bank`` then refines it over the data symbols. It sums, for every
candidate boundary within W chips either side, the log-likelihood of every
data transition it sees, and at the frame point it moves the symbol phase to
the candidate with the largest sum. The time stamp, code phase and fine timing
of the report follow the frame at the last data symbol, so they carry the
bank's boundary. The bank runs at every SF and sums the transitions of every
finger that is in lock at ``uw_found``, each weighted by its path amplitude
relative to the reference finger's. The range is half a symbol at most::

    W = min(24, floor(SF / 2))

The unique-word transitions are not summed, because keeping a curve for every
hypothesis until ``uw_found`` costs 16 banks.

The deskew aligns the ``sym_index`` and ``chip_in_sym`` flags of every finger
to the same symbol frame, so the fingers share the transmitted boundary and
a second path adds its transitions to the same candidates. The bank follows
each finger on its own: its chip flags, the steps seen in them, its symbol
integrals and its windows. The finger that is the main finger at
``uw_found`` is the reference. It sets the frame point and s\ :sub:`chip` of
the move, and it is followed whether or not it is locked. The other fingers
take part when they are ``active`` and ``locked`` at ``uw_found``:

.. list-table::
   :header-rows: 1

   * - Finger
     - Summed
   * - Reference
     - Every whole window from its arm to the frame point
   * - In lock at ``uw_found``
     - Every whole window from its own arm until it unlocks, when it is
       dropped for the rest of the burst
   * - Assigned or locked after ``uw_found``
     - Nothing

A finger that unlocks is dropped because it would miss the steps counted in
its flags, which would shift its later windows against the reference's.

Each finger of the bank follows its chips from ``uw_found`` on. The first chip
whose (``sym_index``, ``chip_in_sym``) is not the successor of the previous
chip starts the new frame, as in the time stamp of the burst unit, and arms
the bank. After that a chip whose flags repeat those of the previous chip is a
timing step one chip later, a chip that skips one position is a step one chip
earlier, and any other break is a jump. The steps seen so far, counted later
positive from the arm, give s\ :sub:`chip`. A step one chip earlier on the
last chip of a symbol skips the next ``chip_in_sym`` 0 chip, so a symbol also
starts on a ``chip_in_sym`` 1 chip that follows such a step.

For the boundary of data symbol m the bank keeps the 2W chips from
``chip_in_sym`` SF - W of symbol m - 1 to ``chip_in_sym`` W - 1 of symbol m,
at positions n = 0 to 2W - 1, together with that finger's s\ :sub:`chip` at
the first of them. Every finger keeps its windows two chips to a word of its
own 128 x 64 ``snf_ram_1r1w``, one per value of m modulo the window count:

.. list-table::
   :header-rows: 1

   * - W
     - SF
     - Windows
     - Words a window
   * - 17 to 24
     - 34 and above
     - 4
     - 32
   * - 9 to 16
     - 18 to 33
     - 8
     - 16
   * - 2 to 8
     - 4 to 17
     - 16
     - 8

The decision of symbol m must come before the window of boundary m + N
opens, with N the window count. That is (N - 1) SF - W chips after the end of
symbol m, at least 58 chips (at SF 4). A window that sees a step or a jump before its last
chip is dropped. The direction u is the integral Y of symbol m - 1 on the
same finger, from its first chip up to the chip before the first chip of
symbol m, scaled to Y16,
reduced to 8 bits per rail as in the window engines, and turned on by half the
AFC phase a (taken at the ``chip_in_sym`` 0 chip of symbol m), the turn from
the middle of the symbol to its end::

    angle = (a >> 1) mod 4096

with the same table and rounding as above. The window keeps the right shift s
of the reduction to 8 bits with its direction. A symbol that holds a jump chip
gives no direction, and a step inside it leaves the direction valid. The
symbol in which the bank arms is the exception. It gives a direction from the
arm chip on when that chip lies at ``chip_in_sym`` SF - floor(SF/4) or below,
so that at least a quarter of the symbol is integrated. A direction is kept
only with a window that the finger has opened since the bank armed, so an arm
after the window of that boundary began gives none. A step one chip later
on chip 1 delivers the start chip twice, and the bank takes a direction at
each copy. The second one, from a single chip, is never used, because the
repeat drops the window of that boundary.

The data decision of symbol m tells the change at its boundary, taken from the
``o_diff`` phase less the AFC phase by the rule of the hypothesis decisions. An
erasure or no change gives nothing. For a change, every finger whose window
of boundary m is complete, with its direction known, makes a pass with the
combined decision, provided that the reference has a direction for boundary
m. Without it no finger makes a pass for that change. Each finger's direction
is first put on the reference's scale, with s\ :sub:`ref` the reference's
shift of boundary m and s that of the finger::

    d = max(0, s_ref - s)
    u' = u / 2^d, rounded toward zero on each rail (0 for d of 8 or more)

Because the finger's direction then carries its symbol amplitude and its chips
carry the same amplitude again, its curve is weighted as in maximal-ratio
combining. A finger with no path, such as one that the path search placed on
a side lobe of the code, has a small integral and adds little or nothing. A
finger whose shift exceeds the reference's keeps its own direction at full
scale, which weights it about as much as the reference. The reference itself
is never scaled.

The bank forms the per-chip term t\ :sub:`n` of the window
engines (2a, a - b or a + b for 180, +90 and -90 degrees) from u' without the
shift, and the curve of candidate j = -W to W is the prefix sum::

    C(j) = t(0) + t(1) + ... + t(j + W - 1),     C(-W) = 0

which is the log-likelihood of a boundary j chips after the frame's, up to a
constant. A term needs 22 bits and a curve 28 bits.

The bank holds B(i) for i = -W to W in 32-bit registers (49 of them, of
which 2W + 1 are in use), in the frame of the arm, and the curve of a window
captured after s\ :sub:`window` steps of its finger is added at i = j +
s\ :sub:`window`. Every finger arms at the same alignment command, so the
frames of the fingers agree. One window is added per pass, in the order of
the decisions and, within a decision, the lowest finger first. A pass takes
2W + 1 cycles. A window captured after steps earlier than the arm frame
(s\ :sub:`window` negative) starts its curve at i = -W, so its sums start at
j\ :sub:`0` = -W - s\ :sub:`window` rather than at -W::

    B(i) = B'(i) + C(i - s_window) - C(j0)    where i - s_window lies in -W to W
    B(i) = B'(i)                              otherwise, and i is marked as missed

with j\ :sub:`0` = max(-W, -W - s\ :sub:`window`). The same value leaves every
entry the pass reaches, and the others are missed, so the winner is that of
the plain sum except for the rounding of a halving.

with B'(i) = B(i), or floor(B(i) / 2) on every entry when an entry ended the
previous pass at 2\ :sup:`30` or above or below -2\ :sup:`30`. The halving keeps every
entry inside 32 bits in a long burst, and it weights the older transitions
less, which suits a boundary that drifts. A missed entry has not seen every
transition and never wins. After each pass the best candidate is the entry
with the largest B that is not missed, the lowest i on a tie.

The frame point is the reference finger's chip with ``sym_index`` F and
``chip_in_sym`` floor(SF/4) (or the first after it in that symbol), with L
the last data symbol the time stamp uses, the lower of ``data_symbols`` - 1
and 2\ :sup:`23 - floor(log2 SF)` - 1, and::

    F = L - 1 - n,     n = 2^(8 - floor(log2 SF)) - 1 below SF 256, 0 from SF 256 on

The bank is on when F is 1 or more. The bank takes no decision after the frame
point chip. Once the passes of the decisions before it are done
and no timing step has been commanded for 64 cycles, so that every step has
reached the chips, it sends one symbol phase command with ``index_offset`` 0
and::

    delta = best i - s_chip

No command is sent when no candidate can win (no transition summed, or every
entry missed) or when ``delta`` is 0. The bank then stops until the
next ``burst_start``. The frame point lies n SF + SF - floor(SF/4) chips
before the start of symbol L, which is at least 192 chips at every SF. At
250 Mcps a chip takes 2.1 cycles, so that is at least 400 cycles, which covers
the finger latency, a pass still running, the 64-cycle wait and a move of up
to W chips either way. A move that comes after the start of symbol L still
moves the later symbols, but the time stamp keeps the frame before it.

The bank's move and the loop's steps reach the generators on the same
``o_sym_phase``. The move leaves the bank in the cycle after its decision, so
the bank does not decide in a cycle in which the loop can decide a step,
which is the cycle after a timing update. A step that the loop decides there
goes out first, and the bank decides after another 64 cycles without a step,
once s\ :sub:`chip` counts it. The loop is held from the cycle in which the
decision leaves the bank (see below), because a step in the next cycle could
reach the generators between the same two chips as the move, and the chip
flags would then show a jump rather than two steps. The alignment command
comes before the bank arms, so it never meets the bank's move.

Below SF 16 the bank also decides at an early point. A frame one chip off
puts a chip of the neighbouring symbol in every symbol dump of the fingers.
At SF 4 in DQPSK that keeps 0.625 of the own path's part of the lock
statistic on average, so the lock counters can run down and the burst can be truncated
by the ``REACQ`` timeout long before the frame point (finger unit guide,
Lock detector). The early point is the reference finger's chip with
``sym_index`` 32 and ``chip_in_sym`` floor(SF/4), and it is on when F is 64
or more. From the early point chip on, the bank takes
no decision until it has decided there, so that the passes drain even when
a change comes at every symbol. Once the passes are done and the timing steps
allow a decision, as at the frame point, it sends a symbol phase command with
``index_offset`` 0 and ``delta`` of +1 or -1, one chip toward the best
candidate, when best i - s\ :sub:`chip` is not 0. It then takes decisions
again and keeps its sums. A move of one chip reaches the chip flags as a
step of the loop, so s\ :sub:`chip` counts it, and the frame point moves the
frame by whatever remains. The decisions of the few symbols that come while
the bank waits at the early point are not summed. A move at the early point
holds the timing loop as the frame point's decision does (below), and an
early decision without a move leaves the loop running. The early point sums
the changes of about the first 28 boundaries, and with the rule of Time stamp
accuracy in the interface specification a move there is wrong in about
2 x 10\ :sup:`-4` of bursts at K ρ = 7. The frame point then takes it back.

The bank arms late in data symbol 0, because the burst unit compares the
matches for SF - 1 chips before ``uw_found`` (at ``chip_in_sym`` 492 to 710
in 30 bursts of the SF 1,000 point of ``dv/top/target_stamp.py``). Symbol 0
then gives a direction only when the arm comes before its last quarter, and
the data decisions of symbols F and later come after the frame point. A burst
therefore sums the changes among boundaries 1 to F - 1, or 2 to F - 1 when the
arm comes in the last quarter of symbol 0. That is K = (F - 1)/2 on average
in DBPSK and 3 (F - 1)/4 in DQPSK. Below SF 256 the decisions of the last
symbols before the frame point also come after it, because of the combiner's
latency.

At SF 4 a symbol takes at least 8 cycles, and a pass with the cycle between
passes takes 2W + 2 = 6, so the bank keeps up with a change at every
boundary on one finger. From SF 5 on a pass takes at most SF + 2 cycles
against 2 SF for a symbol. The fingers share the pass pipeline, and at 2
cycles per chip the windows of two fingers fit at every boundary from SF 50
on, those of four fingers from SF 100 on. A decision that finds a pass queued
or running therefore queues the reference's window alone, and one that finds
the pipeline idle queues the window of every ready finger. A queue of 8
decisions absorbs decisions that come closer together.
The unit bench also drives one chip per cycle, faster than the block ever
delivers, and there the passes can fall behind. The bank then gives up the
burst and sends no move when a decision finds the queue full, when a window is
reopened before its pass starts, or when it is reopened during its pass.

The bank's decision restarts the symbol timing loop, whether it sends a move
or finds ``delta`` 0. The loop's sums hold transitions that the bank has
already weighed, and after a move they also hold the error that the move has
taken out. The loop is held in reset from the cycle in which the decision
leaves the bank until a timing update
arrives for a symbol at or above the highest started symbol index at the
decision plus n + 3, and then warms up again. The hold keeps out the updates
measured on the old frame, as after a step of the loop itself, and it keeps
every loop step out of the symbols up to L, so the time stamp carries the
bank's boundary. This matters when a second path lies less than a symbol from
the main path. It carries the same data, so it can bias the loop's error by
about a chip for a whole burst, and a step between the frame point and symbol
L would then put the stamp on the wrong chip. When the bank sends no command
because no candidate can win, no decision is made and the loop runs on. A
move of one chip reaches the generators in the same way as a step of the
loop, so the rules of Symbol timing tracking apply to it.

The curve of one transition is the same log-likelihood as that of a window
engine, so the bank's sum is the joint estimate over K transitions, limited
to W chips around the alignment. W covers the error of the alignment at -6 dB
chip SNR: with four measurements the alignment is more than 16 chips off in
1.0 x 10\ :sup:`-5` of bursts and more than 20 chips off in 2.5 x
10\ :sup:`-6`, and none of 400,000 bursts is more than 24 chips off. The tail
falls by two to three times every 2 chips, which puts 24 chips below
10\ :sup:`-6` (``python3 dv/model/fine_stats.py --tail --snr -6 --counts 4 --trials
400000``). At -13.5 dB and SF 4,096 with three measurements the alignment is
more than 24 chips off in about 4 % of bursts (``fine_stats.py --tail --sf
4096 --snr -13.5 --counts 3 --trials 4000``), and the bank then finds the best
candidate inside its range only. Each chip of W costs two 32-bit entries, two
kept chips per window and two cycles per pass.

At SF 1,000 and -6 dB, with 6 or 7 unique-word measurements and 16 data
symbols in DQPSK, the bank puts 92 % of bursts on the true chip, where the
alignment alone puts 44 % (``python3 dv/model/fine_stats.py --snr -6 --counts
6 7``).

Finger integrators
-------------------

Each finger integrates its chips from one symbol start to the next. A symbol
starts at a ``sym_start`` chip, and also at a chip whose symbol index is one
above that of the running symbol, because a timing step can move a generator
past its start chip (see Symbol timing tracking). The second rule applies only
once the finger has started a symbol since it last became active. A symbol is
whole when it started under the guard rule above, the finger was active
throughout, and the next start has a symbol index one higher. The differential
product of symbol m needs whole symbols m - 1 and m. A finger therefore joins
from its second whole symbol on the current phase, after the alignment and
after an assignment during the burst alike. A symbol
contributes to the combiner when its product exists and the finger is
``active`` and ``locked`` in the cycle the product is ready.

The mid-symbol integral Z of symbol m runs from the ``sym_mid`` chip of symbol
m - 1 up to the chip before the ``sym_mid`` chip of symbol m, so it straddles
the boundary. For an odd SF both ``sym_mid`` chips count half, which centres
the window. Z is accumulated in half-chip units and scaled by s + 1 with the
same clamp as Y16. A finger also forms::

    H = floor((Y16[m-1] - Y16[m]) / 2)     (each rail)
    e = Re(Z16 conj(H))                      (32-bit signed)
    E = |H|^2                                (31-bit unsigned)

e and E are valid when Z16 of symbol m and both on-time integrals are whole.

Deskew and combining
--------------------

Each contributing finger writes Dq, e, E and their validity into its column of
a 32-entry buffer at entry m mod 32 and sets its contribution bit. A finger is
tracking while it is in lock, from its first whole symbol until it goes
inactive, and it has passed symbol m once it has completed a whole symbol
with index m or above. A finger out of lock is not waited for, because its
product would not contribute. Symbol m
is combined when every tracking finger has passed it, or, with no finger
tracking, when some finger has passed it before. The buffer combines at most
one symbol per cycle::

    S = sum of floor(Dq / 2^k) over the contributing fingers not dropped    (18-bit)
    C = S                        if both rails fit in 16 bits
    C = floor(S / 4)             otherwise, on both rails

k is the finger's combining weight below, in octaves, and the drop is either
of the two below. The weight and the drop of the weights are taken when the
finger writes the entry, and the drop of the agreement check when the symbol
is combined. The shift of S keeps the phase of a rare full-scale sum. ``o_data.fingers`` is the
set of contributing fingers, and a symbol with none is an erasure.

Maximal-ratio combining of differential products weights each finger's
product by A\ :sup:`2` / V, where A is the finger's symbol amplitude and V the
variance of its product. Every symbol of a finger also gives its power
P = floor(\|Y16\|\ :sup:`2` / 2\ :sup:`16`). For a constant envelope and
Gaussian interference plus noise of power s\ :sup:`2` per symbol, the mean of
P is A\ :sup:`2` + s\ :sup:`2` and its variance is 2 A\ :sup:`2`
s\ :sup:`2` + s\ :sup:`4`, which is also V. The square of the mean less the
variance is therefore A\ :sup:`4`, and the weight is measured as::

    n    = symbols taken since the finger became active, at most 64
    M    = M + floor((256 P - M) / 2^r(n))           (M in units of 2^-8)
    V    = V + floor((d^2 - V) / 2^r(n - 1))          from the second symbol on
    d    = |floor((256 P - M) / 256)|, M before the update
    r(n) = min(6, floor(log2 n))
    Q    = floor(l(max(1, floor(M / 256)^2 - V)) / 2) - l(max(1, V))

with l(x) = 8 floor(log2 x) plus the three bits below the leading one of x, so
Q is the log2 of A\ :sup:`2` / V in eighths. The shift r(n) makes the first 64
symbols a plain average and the later ones an average over about 64 symbols.
A finger is ready once it has taken 16 symbols, and a ready finger's weight is::

    k = min(15, floor((Qbest - Q) / 8))

where Qbest is the largest Q of the ready fingers. A finger that is not ready
has k = 0, so the weights are equal until the estimates exist (but see the
drop of a finger that is not ready below), and the best finger always keeps
its full scale. A symbol that arrives within two cycles of
the last one a finger took is not taken, which only a frame move can cause.
The statistics of a finger start again when it becomes inactive and at a burst
start or end.

Whole octaves keep the rule free of multipliers in the combiner, and they
round every weight down by less than a factor of 2 toward the best finger.
With two equal paths the weights stay equal unless one estimate is twice the
other.

A ready finger is also dropped when its symbol SINR r is far below that of the
best finger. Its product is then left out of S, while its timing error and
energy are summed as before and it stays in ``o_data.fingers``. The entry
keeps the product with a drop bit, because the agreement check below scores
dropped fingers too. At a low SF
the other paths fall over the neighbouring symbols, and in a weak finger that
interference is neither Gaussian nor independent of the main finger's, so even
a small weight can raise the error rate above that of the main finger alone.
For a constant envelope in Gaussian interference V / M\ :sup:`2` = (2r + 1) /
(r + 1)\ :sup:`2`, which the unit inverts with a table of 64 entries::

    i = max(0, l(max(1, floor(M / 256)^2)) - l(max(1, V)))
    S = T[i]      for i < 64
    S = i + 8     otherwise, where r is close to 2 M^2 / V
    T[i] = max(-64, round(8 log2 r)) at V / M^2 = 2^(-i/8)

S is log2 r in eighths, and a ready finger with::

    Sbest - S >= 20

is dropped, where Sbest is the largest S of the ready fingers. The best finger
is never dropped. ``python3 dv/model/symbol_weight.py --table`` prints T.

A finger that is not ready is also dropped while any other finger is ready, so
a finger assigned during a burst stays out of the sum until its own estimates
exist. At SF 4 a finger on a side lobe of a short code can despread products
as large as the main path's, and at equal weight over its first 16 symbols
they flipped a decision of ``top_random_s81``. The main finger is never
dropped by either rule. A finger ahead of the main finger writes its entry for
a symbol first, so when such a finger becomes ready as the new best one, the
main finger's entry is the only product left in the symbols written in
between. The cost is the gain of a true new path over its first 16 symbols.

The table below gives the bit error rates that ``python3 dv/model/symbol_weight.py
--study 20000`` computes for DQPSK with a second path at half amplitude, from
40,000 bits a point. With the drop no point is worse than the main finger
alone by more than 2%, where the shifts alone lose up to 57% at SF 4 and a
delay of 3 chips.
It costs most of the gain of a weak path in noise at SF 16 and -2 dB, and about
half of it at SF 64 and -8 dB, because the SINR of a weak finger is
underestimated there. With two equal paths no finger is dropped. The last
column adds the agreement check below, on as it is with a short code, which
moves no point by more than one bit error.

.. list-table:: Bit error rates in the model, second path at half amplitude
   :header-rows: 1

   * - SF
     - Chip SNR
     - Delay (chips)
     - Main finger alone
     - Shifts alone
     - Shifts and drop
     - With the agreement check
   * - 4
     - 10 dB
     - 1
     - 6.8e-4
     - 7.0e-4
     - 6.8e-4
     - 6.8e-4
   * - 4
     - 10 dB
     - 3
     - 2.6e-3
     - 4.0e-3
     - 2.6e-3
     - 2.6e-3
   * - 4
     - 10 dB
     - 17
     - 4.2e-3
     - 4.0e-3
     - 4.3e-3
     - 4.2e-3
   * - 4
     - 12 dB
     - 1
     - 2.0e-4
     - 2.0e-4
     - 2.0e-4
     - 2.0e-4
   * - 4
     - 12 dB
     - 3
     - 1.5e-3
     - 2.4e-3
     - 1.5e-3
     - 1.5e-3
   * - 4
     - 12 dB
     - 17
     - 2.9e-3
     - 2.7e-3
     - 2.9e-3
     - 2.9e-3
   * - 16
     - -2 dB
     - 1
     - 9.2e-3
     - 6.8e-3
     - 9.0e-3
     - 9.0e-3
   * - 16
     - -2 dB
     - 3
     - 1.1e-2
     - 7.6e-3
     - 1.0e-2
     - 1.0e-2
   * - 16
     - -2 dB
     - 17
     - 1.3e-2
     - 1.1e-2
     - 1.3e-2
     - 1.3e-2
   * - 16
     - 2 dB
     - 1
     - 5.0e-5
     - 2.5e-5
     - 5.0e-5
     - 5.0e-5
   * - 16
     - 2 dB
     - 3
     - 1.7e-4
     - 1.0e-4
     - 1.7e-4
     - 1.7e-4
   * - 16
     - 2 dB
     - 17
     - 6.8e-4
     - 8.5e-4
     - 6.8e-4
     - 6.8e-4
   * - 64
     - -8 dB
     - 1
     - 8.2e-3
     - 5.1e-3
     - 6.3e-3
     - 6.3e-3
   * - 64
     - -8 dB
     - 3
     - 8.7e-3
     - 5.0e-3
     - 6.6e-3
     - 6.6e-3
   * - 64
     - -8 dB
     - 17
     - 8.6e-3
     - 4.1e-3
     - 5.6e-3
     - 5.6e-3
   * - 64
     - -4 dB
     - 1
     - 7.5e-5
     - 2.5e-5
     - 7.5e-5
     - 7.5e-5
   * - 64
     - -4 dB
     - 3
     - 2.5e-5
     - 0
     - 2.5e-5
     - 2.5e-5
   * - 64
     - -4 dB
     - 17
     - 2.5e-5
     - 0
     - 2.5e-5
     - 2.5e-5

A finger is also dropped while its products do not agree with the main
finger's. A path more than P/2 chips from the main finger, with P the code
period, gets a finger on its code phase with a symbol frame a whole period
away (channel control guide, Limitations). With P a multiple of SF that
finger's products belong to the symbol P/SF symbols away at full power, and
otherwise they straddle two symbols, so its weight and SINR look like those
of a good finger. When symbol m is combined, the unit compares the stored
product D of every other finger that wrote m with the main finger's product
R of m, and keeps a score s for each finger::

    turned = Re(R) <= |Im(R)|
    agree  = Re(D) Re(R) + Im(D) Im(R) > 0
    s      = min(48, s + 1)    if turned and agree
    s      = max(0, s - 2)     if turned and not agree

The stored products carry the weight shift k, which leaves the sign of the
test unchanged. A finger is taken into the sum when its score reaches 32 and
stays in until the score falls to 0. Every other finger is dropped, the main
finger never. Every score starts at 0 when its finger becomes active, at a
burst start or end, and when the main role moves, because the scores are
measured against the old main finger. Only symbols whose main product lies
45 degrees or more from no turn are scored. The preamble has no turns, so
there a finger a period off agrees with the main finger on every symbol.

The check runs only when a path in the search windows can lie more than P/2
chips from the main finger, that is when::

    P <= 2 (W + 2)

with W the larger of ``PATH.WINDOW`` and ``REACQ_WINDOW`` (68 chips at the
reset values). The 2 chips cover a path found just outside its window. With
a longer code no finger is dropped by the check.

A finger of the wrong frame agrees on half of its scored symbols, so its
score falls by 0.5 a symbol. The level of 32 lies far above the excursions
of that walk, and its chance to reach the level falls by a factor of 1.618
for each step of the level. A finger of the right frame rises while it agrees
on more than 2/3 of its scored symbols, and once in, it leaves only after a
long run of disagreement, so a weak finger is rarely lost again. The ceiling
of 48 bounds that run to at least 24 scored symbols of net disagreement. A
symbol's score reaches the drop 5 cycles after its columns are read, and the
drop applies to the symbols combined from then on.

The table below gives ``python3 dv/model/symbol_weight.py --fold 500``, a
symbol model of the rule over 500 bursts a point of a 64-symbol preamble and
1,000 data symbols, with the finger assigned at the first preamble symbol.
The points are the lowest symbol SINR of each path in ``make target-rake``,
two equal paths at SF 16 and -6 dB chip SNR, a finger at the lowest SINR that
the drop of the weights keeps beside a main finger at 6 dB (19 eighths of an
octave below it), and a high SINR. No finger of the wrong frame was kept on
any data symbol at any point.

.. list-table:: Agreement check in the model
   :header-rows: 1

   * - Modulation
     - Symbol SINR, main finger and finger
     - Right frame, first kept (median, 99%)
     - Right frame, dropped after that
   * - DBPSK
     - 7.0 and 7.0 dB
     - 54, 84 data symbols
     - 0
   * - DBPSK
     - 3.0 and 3.0 dB
     - 110, 284 data symbols
     - 0
   * - DBPSK
     - 6.0 and -1.1 dB
     - 238, 762 data symbols
     - 1.2e-2
   * - DBPSK
     - 30 and 30 dB
     - 63, 81 data symbols
     - 0
   * - DQPSK
     - 7.0 and 7.0 dB
     - 39, 56 data symbols
     - 0
   * - DQPSK
     - 3.0 and 3.0 dB
     - 71, 160 data symbols
     - 0
   * - DQPSK
     - 6.0 and -1.1 dB
     - 149, 547 data symbols
     - 9.6e-4
   * - DQPSK
     - 30 and 30 dB
     - 41, 51 data symbols
     - 0

With a short code the check costs the gain of a finger of the right frame
over its first 40 to 60 scored symbols at a high SINR, and more at a low one,
so a burst of fewer data symbols gets no gain from a second finger. At SF 4, where the
other path falls over the neighbouring symbols, the SF 4 and 10 dB rows of
``symbol_weight.py --study 20000 --gain 1.0`` give a BER of 3.76 x
10\ :sup:`-2` with the check against 3.74 x 10\ :sup:`-2` without it at a
delay of 1 chip, and 3.83 x 10\ :sup:`-2` against 3.80 x 10\ :sup:`-2` at 3
chips, and with ``--gain 0.7`` it changes neither delay by more than 1%. A weak finger beside
a main finger near the lowest SINR is taken in late, because its agreement
rate (0.73 at 6 and -1.1 dB) lies close to 2/3, and in 1% of bursts only
after more than 760 data symbols. When the main
finger itself is the one a period off, for example after the main role has
moved onto such a path, every other finger disagrees with it and is dropped,
and the burst is decided on the main finger alone. The check cannot tell
which frame is true, and the main finger also sets the frame of the unique
word and the time stamp. In the same way, when the main finger's own path
fades while the finger stays in lock, the other fingers disagree with its
noise and leave the sum after 24 to about 96 scored symbols, unless the main
finger loses lock or the main role moves.

The same script replays the ``weight.txt`` dump of ``tb_symbol``
(``+weight_dump=1``) and checks every ratio, SINR, shift and drop bit-exactly,
and the agreement drops edge by edge from the columns read, the main finger
and the resets.
The dump also records the main finger and every finger's reset and return to
active, which the rule for fingers that are not ready needs. It writes the
shifts and drops when they change and also in the cycle after any ratio,
main finger or return to active, so that an output that should have changed
and did not is checked too. ``symbol_weight_sf4_late_join`` assigns a noisy
second finger after the first one is ready. Its replay, and those of the
other two weight tests, fail on the unit before the drop of fingers that are
not ready (35, 1 and 2 mismatches) and pass on it.

Both agreement tests use a code of period 48 at SF 16, so the check is on.
In ``symbol_weight_sf16_fold`` the second finger reads the main path at its
power with symbol labels 3 symbols ahead (``+fold1=3``), as a finger a period
off does, and the replay (``--dropped 1``) requires it out of every symbol
combined. On the unit before the check the bench counts 145 errors, with 3
decision errors allowed, and with the check 2 decision errors are seen. In
``symbol_weight_sf16_short_code`` the second finger has the right frame, and
the replay (``--kept 1``) requires it in the sum on the last symbol combined.
It is taken in at the 54th symbol combined and stays in. The other weight
tests use a code of period 1,023, where the check is off, and their replays
confirm that it drops nothing.

A write for a symbol that has already been combined is dropped. A write for a
symbol 32 or more ahead of the oldest symbol not yet combined is dropped and
fires an assertion. When no finger is tracking, the buffer is empty, and a
finger comes back with a symbol 16 or more ahead, the buffer moves to that
symbol at once, and the sequencer sends the symbols in between as erasures.

A combined symbol leaves ``o_data`` 31 cycles after the start chip of
symbol m + 1 of the last tracking finger is on ``i_wiped``, unless earlier
symbols are still queued. This bound holds across timing steps and
one-chip frame moves. When a step one chip later delivers that start chip
twice, the 31 cycles count from the first copy, because symbol m ends there.
The sequencer issues data symbols at most every other cycle, so ``o_diff``
pulses are never in consecutive cycles.

CORDIC
------

``snf_cordic`` is the vectoring CORDIC of the symbol unit contract, bit-exact
with the model: pre-rotation into the right half-plane, 12 stages with the
table 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5 (65536 = 2π),
``mag`` = min(65535, x >> 1) and ``phase`` = ((z + 8) >> 4) mod 4096. It
accepts one vector per cycle and returns it 14 cycles later with a tag that
travels alongside. The hypotheses feed it Dq, the data path C, and an erasure
passes through it with a zero vector so that symbols stay in order.

Decisions
---------

With ``phase`` and ``mag`` from the CORDIC and a = ``i_afc_phase``::

    d     = (phase - a) mod 4096
    phi   = d + 512 (DQPSK) or d (DBPSK), as a signed 12-bit value
    c_re  = 1024 - |phi|
    c_im  = 1024 - |wrap(phi - 1024)|
    soft  = clamp((c mag) >> (10 + soft_shift), -31, 31), then 0 -> +1

.. list-table::
   :header-rows: 1

   * - Field
     - DBPSK
     - DQPSK
   * - ``soft0``
     - soft of c_re
     - soft of c_im (first bit)
   * - ``soft1``
     - 0
     - soft of c_re (second bit)
   * - ``phase_error``
     - ((d + 1024) mod 2048) - 1024
     - ((d + 512) mod 1024) - 512

A bit reads 1 for a negative value and 0 for a positive one. ``phase_error``
is the distance of the AFC-corrected phase to the nearest decision point, and
a phase exactly halfway between two points gives the negative value (-1024 or
-512).

A product that floors to 0 gives +1, because the output stream keeps 0 for
erasures. A data symbol therefore never carries a zero value.

.. list-table::
   :header-rows: 1

   * - Output
     - Data symbol
     - Erasure
   * - ``o_data.soft0``, ``soft1``
     - as above
     - 0, 0
   * - ``o_data.erasure``
     - 0
     - 1
   * - ``o_data.mag``
     - CORDIC ``mag``
     - 0
   * - ``o_data.phase_error``
     - as above
     - 0
   * - ``o_data.fingers``
     - contributing fingers
     - 0
   * - ``o_diff``
     - ``valid``, ``phase`` (the CORDIC phase before the AFC correction, as a
       signed value), ``mag``
     - not valid

Symbol timing tracking
----------------------

From the handover on, every combined data symbol with a phase change updates
the symbol timing loop. A symbol has a phase change when its DBPSK ``soft0``
is negative, or when either DQPSK value is negative. The error is summed over
the fingers whose e and E are valid::

    L   = floor(log2(sum E)),  f = floor(log2 SF)
    w   = clamp(floor(sum e * 2^(f + 7 - stl_shift - L)), -32767, 32767)
    k   = the five bits of sum E below its leading one (zeros below bit 0)
    R   = round(2^21 / (65 + 2 k))
    a   = floor(SF * 2^(14 - f))
    tau = clamp(floor(floor(w R / 2^15) a / 2^14), -16383, 16383)

tau is the boundary error in 1/256 chip times 2\ :sup:`-stl_shift`, and it
is positive when the true boundary is later than the generators' one. With
Y = A SF, a transition and a boundary error of t chips, e / E is close to
2 t / SF. The powers of two take the division to within a factor of two, R
(in units of 2\ :sup:`-15`) divides by the mantissa of sum E taken at the
middle of its bin of 1/32, and a (in units of 2\ :sup:`-14`) multiplies by the
mantissa of SF. The gain G of tau is therefore 1 to within half a bin, between
0.984 and 1.016 at every SF and every level of sum E. The clamp of w loses
nothing, because the two factors together lie between 1/2 and 2. The deskew
buffer forms w and R, and ``snf_symbol_decide`` forms tau from them in three
pipeline stages that run alongside the decision.

The symbol boundary can only move in whole chips, and the fingers keep the
chips themselves aligned, so the true boundary error is a whole number of
chips. The loop therefore tests an error of one chip either way against no
error, with two one-sided cumulative sums in units of 1/256 of tau::

    U = min(max(U, 0), 2^30) + 256 tau - D
    W = min(max(W, 0), 2^30) - 256 tau - D        with D = 2^(15 - stl_shift)

D is half a chip at the nominal gain. On a correct boundary both sums lose D
per update on average and stay near zero, and with an error of one chip U
grows by (2G - 1) D per update. The threshold follows the noise of tau, which
the loop measures from the difference d of each update's tau and the previous
one, because a constant error cancels in it::

    N = N + floor(d^2 / 16)                      for the first 32 differences
    N = N - floor(N / 32) + floor(d^2 / 16)      from the 33rd on

The loop steps one chip later when U meets both tests below, and one chip
earlier when W meets them and U does not::

    U >= 2^15    and    floor(U / 2^(stl_shift + 7 - m)) >= N

with m = 3 while N holds 8 to 15 differences, 4 for 16 to 31 and 5 from 32
on. N is taken as it stands after the previous update, and no step is taken
before it holds 8 differences. A step sets both sums to zero, and the update
after a step forms no difference. An ``stl_limit`` of 0 stops the loop, and 1
allows one step of one chip per decision. The other values are reserved. A
larger step would need an estimate of the size of the error, which the sums do
not form, and a single update spreads by 2 to 34 chips at the working points
below, so such an estimate would take as many updates as the one-chip steps
it replaces. An error of more than a chip is removed by the fine timing at
the alignment.

With a variance s\ :sup:`2` of tau, 16 N / 2\ :sup:`m` estimates 2 s\ :sup:`2`
(up to twice that before the 32nd difference), so the second test asks for U
of at least 2\ :sup:`stl_shift + 4` s\ :sup:`2`. That is 16 (256 s)\ :sup:`2`
/ (2 D), the level that a sum on a correct boundary, a random walk with drift
-D and spread 256 s, reaches with a probability of about e\ :sup:`-16` by
Wald's bound. The first test sets the pace when the noise is small. Without
noise, a one-chip error is removed after 2\ :sup:`stl_shift` / (2G - 1)
updates, rounded up, once N holds 8 differences. With G of 0.984 or more, that
is at most 2\ :sup:`stl_shift` + 1 updates for an ``stl_shift`` of 1 to 4. The
sums replace a leaky phase with a half-chip threshold, which near 0 dB chip
SNR at SF 16 stepped 23 times in 1,000 symbols on a correct boundary on
average, because one update there spreads by about 2 chips. The rule trades
that for a pull-in that slows down as the noise grows.

.. list-table::
   :header-rows: 1

   * - Case
     - Spread of one update
     - Runs with a step on a correct boundary, leaky phase
     - The same, sums
     - Updates to remove one chip (median)
   * - SF 16, 0.09 dB (``symbol_sf16_noisy_steady``), 750 updates
     - 2.2 chips
     - 100 %
     - 0.3 %
     - 134
   * - SF 16, 1.67 dB, 375 updates
     - 1.8 chips
     - 78 %
     - 0.1 %
     -
   * - SF 64, 0 dB, 96 updates
     - 4.5 chips
     - 99.5 %
     - 0 %
     -
   * - SF 256, -2.59 dB, 200 updates
     - 11.7 chips
     - 100 %
     - 0 %
     -
   * - SF 1,000, -6 dB, 12 updates
     - 34 chips
     - 100 %
     - 0 %
     -

The figures come from ``python3 dv/model/stl_noise.py`` (the ``stl_noise``
test), which forms e and E from noisy chips by the rules above and runs both
rules on 2,000 bursts with the reset ``stl_shift`` of 4 at the gain of 1.01
that the normalization gives for a chip amplitude of 300. It also checks G
over every SF from 4 to 4,099 and 256 levels of sum E, and finds 0.985 to
1.012. At SF 1,000 and -6 dB no rule can tell a one-chip error from noise in a
burst of 16 data symbols, so the loop takes no step there and the time stamp
keeps the fine timing's error.

N therefore starts from zero and not from a prior. The script also starts N
as if it held 8 differences of updates that spread by 8, 17 or 34 chips, or
32 differences at 34 chips, so that the loop may decide from the first update
of such a burst. In every case the loop steps on a correct boundary in none of
the 2,000 runs and removes a one-chip error in none of them, because the
first test alone needs 16 updates at the reset ``stl_shift`` and the
measured differences soon outweigh any prior. No rule does much better: the
best threshold on the mean of the 12 updates (10 chips spread) that steps on
a correct boundary in 1 % of the bursts removes a one-chip error in 1.3 %.

A step is decided in the cycle after its update and reaches ``o_sym_phase``
two cycles later, as a command with ``delta`` +1 (boundary later) or -1
(boundary earlier) and ``index_offset`` 0. Updates must be at least two cycles
apart, which the sequencer's spacing ensures. Updates from symbols below
h + 3, with h the highest symbol any finger had passed when the step was
decided, are ignored, because those symbols were measured before the step
took effect.

The loop also ignores an update whose symbol magnitude (``mag`` of the
decision) is below a quarter of the mean ``mag`` of the updates it has taken.
The mean is kept as a sum that loses 1/16 of itself and gains the new
``mag`` at every update taken, and it starts from 0 with the loop, so the
test is loose for the first updates after the handover or the bank's
decision. This
keeps the frame still in a fade. The fingers stay locked on the noise until
their lock tests have seen the fade, and because tau is normalized by the
symbol's own energy, a single update on that noise can take U or W past both
tests. Note that the mean follows only the updates taken. A path whose level
falls by more than a factor of four and stays there therefore holds the loop
until the loop restarts.

The loop is meant for the residual error of the fine timing and for a
boundary that slips by a chip, not for a pull-in over a segment. Burst
framing takes the time stamp from the frame at the last data symbol, so the
time stamp carries the fine timing's error as far as the loop has not removed
it by then.

A step changes only the symbol in progress on each finger, which gains or
loses one chip. Symbol indices stay consecutive, no symbol is lost or
repeated, and every finger keeps contributing. With ``delta`` +1 at
``chip_in_sym`` 0 the next chip becomes the last chip of the previous symbol,
and at ``chip_in_sym`` 1 the start chip is delivered twice and the symbol
restarts at the second copy, so it keeps SF chips. With ``delta`` -1 at
``chip_in_sym`` SF - 1 the next chip becomes the start chip of the next
symbol, and at ``chip_in_sym`` 0 the start chip is skipped, so the symbol
starts at its chip 1 by the index rule of the finger integrators. A step
across a ``sym_mid`` chip spoils the mid-symbol integral of that symbol, which
then gives no update.

Gaps and erasures
-----------------

When every finger loses lock, the fingers coast and keep delivering chips.
Their symbols stay whole but do not contribute, so the gap symbols leave as
erasures at the symbol rate. Every data symbol combined while ``i_reacq`` is
high also leaves as an erasure, with no contributing finger, because a finger
that locks on noise or on a path not yet held in the gap would otherwise
decide it. When the fingers stop instead, nothing passes the
gap symbols until a finger is active again. It must then resume with
generator flags that count on from the burst's symbol phase. Its first whole
symbol passes every symbol before it, and those symbols leave as erasures. A
finger contributes again from its second whole symbol.

Note that the lock flag decides alone. When ``LOCK.THRESH`` lies above a
finger's lock statistic, every lock test misses and the fingers drop out of
lock during the preamble. Every data symbol after the handover then leaves as
an erasure, although the fingers track and the hypotheses decide the first
symbols correctly. The reset value keeps a single path locked down to about
-13 dB chip SNR with 64-chip dumps. Below that you should set
``LOCK.THRESH`` to about half the on-path mean of the statistic (see the
finger unit).

Burst end
---------

``burst_end`` clears the hypotheses, the written bits of the product
buffers, the deskew buffer, the loop and ``o_locked``. Results still in the
pipelines are dropped, so no output is valid after the cycle in which
``burst_end`` is sampled. A ``burst_start`` clears the same state and starts a
new search in the same cycle.

Assertions
----------

Every module checks its own rules at the end of its source. The main ones are
listed here.

.. list-table::
   :header-rows: 1

   * - Module
     - Check
   * - ``snf_symbol``
     - Data symbols leave once each in order from 0. No combined symbol is
       behind the sequencer. The alignment command and a timing step never
       coincide. The bank's move meets no other command, and no timing step
       comes in the cycle after the bank's decision. ``delta`` is below SF.
       No output valid is unknown after reset.
   * - ``snf_symbol_deskew``
     - The deskew buffer never overflows. The result slots never overflow, and
       only a ready result is taken.
   * - ``snf_symbol_agree``
     - No score exceeds 48, and no drop is unknown after reset.
   * - ``snf_cordic``
     - Every vector comes out exactly 14 cycles later, and the count of
       vectors in flight matches the pipeline occupancy.
   * - ``snf_symbol_hyp``
     - At most one hypothesis completes per chip. ``uw_found`` names a
       hypothesis that has given a decision. A buffer read returns the symbol
       it was issued for, and a read never meets a write to the same entry.
       A word read with its written bit set holds a symbol of its own
       address. The registered copy of the winner's last index matches the
       buffer state, and one hypothesis never completes in consecutive
       cycles. On the aligned frame, the chip flags of a finger that writes
       never skip a symbol.
   * - ``snf_symbol_fine``
     - An engine never starts a window before its direction is loaded. The
       engines never report in the same cycle. A decision never finds its
       window overwritten by a later one.
   * - ``snf_symbol_bank``
     - The pass queue never overflows, a window is never reopened during its
       pass, the frame move is below SF, and a move at the early point is one
       chip.
   * - ``snf_symbol_finger``
     - No chip is both a symbol start and a symbol middle. The transition
       energy does not overflow.
   * - ``snf_symbol_timing``
     - At most 64 steps are pending. No two updates come in consecutive
       cycles.

Verification
------------

``tb_cordic`` drives the CORDIC with corner vectors (zero, both axes, every
octant on both sides of its boundaries, -32768 on either rail) and random
vectors, in bursts and with gaps. It checks the latency and order of every
result, and the phase against ``$atan2`` within 2 LSB and the magnitude
against the CORDIC gain within 0.5 % for vectors of radius 2,048 and above. It
writes ``cordic.txt``, which ``dv/model/check_cordic.py`` compares with the
model bit for bit.

``tb_symbol`` models one to four fingers with chosen delays, the generators
(including the symbol phase command as the code unit applies it), a spread
DBPSK or DQPSK burst with noise, and the burst unit, which sends
``uw_found`` for the true hypothesis after the unique word. It checks:

* the true hypothesis's decisions and their 24-cycle latency, and the index
  sequence of every hypothesis;
* every data symbol once and in order from 0, its hard decisions, its soft
  values and phase error against ``o_diff`` by the decision rule, and the
  31-cycle latency once the fingers have settled;
* the generator alignment at lock against the true boundary (from SF 16, within
  ``fine_tolerance`` chips of it when the true boundary lies in the winner's
  window or ``fine_anywhere`` is set, and closer than the winner otherwise),
  and its value at the end of the burst;
* the contributing fingers, including the exact symbol at which a finger
  assigned during the burst joins, and, for every data symbol, that only
  fingers assigned in the burst contribute;
* the tau of every loop update, bit for bit, against the rule of Symbol
  timing tracking applied to the e and E of the fingers that contributed;
* erasures inside a gap and none outside it, and quiet outputs after the burst
  end;
* after a slip of the symbol counters against the code (``slip_symbol``,
  ``slip_every``), the alignment on the true boundary from ``settle`` data
  symbols later on.

A test that runs at a noise level where some decisions are wrong sets
``decision_errors``, the number of wrong hypothesis and data decisions it
accepts. A test that names a hypothesis off the boundary (``hyp_shift``) can
set ``hyp_errors``, which accepts wrong decisions of that hypothesis only.
Every other check stays exact.

.. list-table::
   :header-rows: 1

   * - Test
     - Scenario
   * - ``cordic``, ``cordic_seed9``
     - Corner and random vectors, checked by the model
   * - ``symbol_sf4_two_fingers``
     - SF 4 at one chip per cycle, second finger 3 chips ahead
   * - ``symbol_sf4_late_uw``
     - As above at 2.13 cycles per chip, with ``uw_found`` 82 cycles after the
       last unique-word decision, within 4 cycles of the bound of Unique word
       and handover
   * - ``symbol_sf16_dqpsk``
     - DQPSK at SF 16, two fingers, two bursts
   * - ``symbol_sf100_between``
     - DQPSK at SF 100, true boundary 2 chips from the nearest hypothesis,
       found at the alignment
   * - ``symbol_sf1000_between``
     - DBPSK at SF 1,000, true boundary 28 chips from the nearest hypothesis,
       found at the alignment, fine timing checked by the model
   * - ``symbol_sf37_coprime``
     - DQPSK at SF 37 with code period 1,023, three fingers, a carrier drift of
       600/4096 per symbol removed by ``i_afc_phase``, no timing step allowed
   * - ``symbol_join_mid_burst``
     - A finger 5 chips ahead assigned at data symbol 30
   * - ``symbol_sf16_noisy_steady``
     - DQPSK at SF 16, two bursts of 1,000 symbols with the boundary found
       exactly, noise that leaves up to 40 decisions wrong, the reset
       ``stl_shift`` of 4 and ``stl_limit`` of 1. The boundary must not move.
   * - ``symbol_join_main1``
     - Main finger 1, a finger behind it assigned during the burst
   * - ``symbol_erasure_unlock``
     - Both fingers unlocked for 10 symbols
   * - ``symbol_erasure_stop``
     - Both fingers stopped for 40 symbols
   * - ``symbol_fade_locked``, ``symbol_fade_locked_dqpsk``
     - A fade of 40 symbols from data symbol 60 (``gap`` 3) in which the
       fingers stay locked on the noise, DBPSK with one finger and DQPSK with
       two, the reset ``stl_shift`` of 4 and ``stl_limit`` of 1. The
       boundary must not move
   * - ``symbol_track_one_chip``
     - SF 40 with the burst unit naming a hypothesis two away from the
       nearest, so the true boundary lies outside the winner's window. The
       step search finds the boundary one hypothesis on (checked by the
       model), and the loop must not move it for 300 data symbols
   * - ``symbol_sf7_two_bursts``
     - Odd SF below 16 at one chip per cycle, two bursts
   * - ``symbol_buffer_stale_nine_bursts``
     - DQPSK at SF 16 with 8 data symbols, nine bursts of the same timing.
       Finger 1 (3 chips ahead) is in lock in burst 0 only
       (``later_fingers``), so in burst 8 its words from burst 0 still hold
       the hypothesis and indices of data symbols 0 to 4, which are read from
       the product buffers. A read of burst 8 must meet such a word
       (``stale_words``), and the word must not contribute
   * - ``symbol_sf65536``
     - Largest SF at one chip per cycle, a short burst
   * - ``symbol_slow_finger``
     - Fingers with the largest allowed wiped-chip latency, 28 cycles
   * - ``symbol_fine_sf256_noisy``
     - DQPSK at SF 256 with noise of 500 against a chip amplitude of 300,
       true boundary 5 chips from the winner, fine timing checked by the model
       and within 4 chips at the alignment
   * - ``symbol_fine_sf4096``
     - DBPSK at SF 4,096 at one chip per cycle, boundary 24 chips before the
       winner, fine timing checked by the model
   * - ``symbol_fine_sf65536``
     - DBPSK at SF 65,536, a 4-symbol unique word and 6 data symbols,
       boundary 1,328 chips after the winner, fine timing checked by the model
   * - ``symbol_fine_search_gap``
     - DQPSK at SF 256, the main finger stopped for 45 chips in the unique
       word while its generator runs on, so three hypothesis boundaries are
       skipped. Fine timing checked by the model
   * - ``symbol_fine_search_gap_short``
     - As above with a gap of 5 chips, so that a decision arrives 10 cycles
       after the jump chip and still finds its window
   * - ``symbol_fine_sf65536_noisy``
     - DBPSK at SF 65,536 and -13.5 dB chip SNR with a carrier turn of
       600/4096 per symbol removed by ``i_afc_phase``, a 6-symbol unique word,
       fine timing checked by the model and within 1 chip at the alignment
   * - ``symbol_fine_half_early``
     - DQPSK at SF 300 with a 3-symbol unique word, noise 300 and the winner
       at hypothesis 1 (offset 18), 128 chips before the boundary at chip 146,
       with two measurements a hypothesis. The step search must place the
       boundary within 2 chips (checked by the model)
   * - ``symbol_fine_half_late``
     - As ``symbol_fine_half_early``, with the winner at hypothesis 15 (offset
       281), 135 chips after the boundary
   * - ``symbol_buffer_half_early``
     - DQPSK at SF 4,096 with a 2-symbol unique word and 8 data symbols, with
       the winner at hypothesis 13 (offset 3,328), 1,768 chips before the
       boundary at chip 1,000. The first data symbols come from the product
       buffer and must be decided right. On this seed two of them are wrong
       when the buffer is read on the winner. Two wrong decisions are allowed
       on the winner's unique word (``hyp_errors``)
   * - ``symbol_buffer_half_late``
     - As ``symbol_buffer_half_early``, with the winner at hypothesis 11
       (offset 2,816), 1,816 chips after the boundary
   * - ``symbol_buffer_half_early_s38``
     - As ``symbol_buffer_half_early`` on a seed whose unique word has no
       phase change. Hypotheses 12 and 13 measure the change into data symbol
       0 at the later edge of their windows, and the alignment must lie closer
       to the boundary than the winner (1,512 chips, checked by the model).
       The data decisions are not checked (all 8 may be wrong) and the final
       symbol phase is held to half a symbol, because the specification bounds
       neither for a frame this far off
   * - ``symbol_buffer_half_early_s55``
     - As ``symbol_buffer_half_early_s38`` on a seed that also sends no
       change in data symbol 0, so no measurement is made before
       ``uw_found`` and the alignment must stay on the winner (checked by the
       model)
   * - ``symbol_buffer_half_late_s55``
     - As ``symbol_buffer_half_early_s55``, with the winner 1,816 chips after
       the boundary
   * - ``symbol_fine_sf1000_drift``
     - DQPSK at SF 1,000 with a carrier turn of 900/4096 per symbol removed by
       ``i_afc_phase``, fine timing checked by the model, noise 300 and the
       timing loop on (``stl_shift`` 5, ``stl_limit`` 1). The boundary must
       stay within a chip for the 30 data symbols
   * - ``symbol_fine_sf8_early``
     - DQPSK at SF 8 and 2.13 cycles per chip, two fingers, the winner 3 chips
       before the boundary. The step search must put the alignment on the
       boundary (checked by the model), and every data symbol, from the
       product buffers and from the combiner, must be right
   * - ``symbol_fine_sf5_late``
     - DBPSK at SF 5, an odd number of hypotheses, with the winner 2 chips
       after the boundary
   * - ``symbol_fine_sf4_one_chip``
     - DQPSK at SF 4 and one chip per cycle, where the fine timing keeps eight
       windows of each hypothesis, with the winner one chip late
   * - ``symbol_sf4_step_on_start``
     - SF 4, two fingers one chip apart, the winner one chip late and the
       search plain (``plain_search``) in this and the other SF 4 step and
       bank move tests. The loop's
       -1 step skips the start chip of the leading finger, which must keep
       contributing, with the 31-cycle latency, through the step
   * - ``symbol_sf4_step_four_phases``
     - SF 4, four fingers on the four chip phases, the winner one chip early.
       The loop's +1 step meets one finger on each chip of the symbol
   * - ``symbol_sf4_join_at_step``
     - SF 4, the winner one chip late, 128 data symbols, which leave the
       bank without an early point, so that the loop steps before the bank's
       frame point. A second finger is assigned 4
       chips ahead just before the loop's -1 step, so that its first whole
       mid-symbol span ends on the shortened symbol. The test fails when that
       case does not occur (``+short_first=1``).
   * - ``symbol_sf4_long_steady``
     - DQPSK at SF 4 and one chip per cycle, 3,000 data symbols with the
       boundary on a hypothesis, ``stl_shift`` 4 and ``stl_limit`` 1. No
       timing step is allowed.
   * - ``symbol_sf1000_one_chip``
     - DQPSK at SF 1,000, ``stl_shift`` 1, noise 2 against a chip amplitude
       of 300. At data symbol 20 the bench moves the symbol counters of the
       generators one chip on against the code and the data, and the
       boundary must be back within 30 data symbols. The rule above gives
       3 updates at most.
   * - ``symbol_sf1000_pull_in``
     - As above with ``stl_shift`` 2, at an SF just below a power of two.
       The bench counts the data symbols with a phase change after the slip
       from the second one on, and the boundary must be back from the second
       symbol after the fifth of them, the bound of 2\ :sup:`stl_shift` + 1
       updates above. Without the normalization the gain here is 0.67 and
       the rule gives 12 updates.
   * - ``symbol_sf16_drift``
     - DQPSK at SF 16, 3,000 data symbols, noise 100, ``stl_shift`` 4 and
       ``stl_limit`` 1. The symbol counters slip one chip every 5,000 chips,
       the rate at which a 200 ppm offset would move a boundary that no
       finger followed. The loop must follow every slip, never be more than
       one chip off, and be back on the boundary 200 data symbols after each
       slip.

   * - ``symbol_bank_sf16``
     - DQPSK at SF 16 with two fingers, 8 candidates either side, and the
       boundary exact at the end of the burst
   * - ``symbol_bank_sf4_shift``
     - DBPSK at SF 4 with the unique word matched one chip late, a plain
       search and the timing loop off (``stl_limit`` 0). The bank must put
       the boundary on the true chip.
   * - ``symbol_bank_sf8_shift``
     - As above at SF 8 in DQPSK with two fingers and the match one chip
       early
   * - ``symbol_bank_sf4_early``, ``symbol_bank_sf8_early``
     - As the two tests above, with every symbol start of the main finger
       on the true chip from data symbol 48 (SF 4) and 40 (SF 8) on, so the
       bank must have moved the frame at its early point. Both fail when the
       bank moves it only at its frame point.
   * - ``symbol_bank_sf4_pull``
     - As ``symbol_sf4_step_four_phases``, so that the loop steps one chip
       later while the bank sums
   * - ``symbol_bank_sf4_skipped_start``
     - As ``symbol_sf4_step_on_start`` with 128 data symbols, which leave the
       bank without an early point, so that the loop's step one chip earlier
       skips a start chip while the bank sums.
       The replay compares the direction of every window, and it fails on the
       direction of the next window when the bank's start rule for a skipped
       start chip is taken out.
   * - ``symbol_bank_sf4_move_four_phases``
     - As ``symbol_sf4_step_four_phases`` with its original 120 data symbols,
       so that the bank's move of +1 chip comes before the loop's step. The
       move finds the main finger, the last to start each symbol, on chip 1,
       so its start chip is delivered twice.
   * - ``symbol_bank_sf4_join_at_move``
     - As ``symbol_sf4_join_at_step`` with 108 data symbols, 5 cycles of
       wiped-chip latency and the join at data symbol 47, so that the bank's
       -1 move comes before the loop's step and meets the first whole
       mid-symbol span of the joining finger. The test also fails when the
       bank sends no move (``+bank_move=1``).
   * - ``symbol_bank_sf4_repeated_start``
     - As ``symbol_bank_sf4_skipped_start`` with the winner one chip early,
       4 cycles of wiped-chip latency and 120 data symbols, which leave the
       bank without an early point, so that the loop's step one chip later
       delivers a start chip of the main finger twice while the bank sums. The
       replay compares the directions in the order the model takes them, and
       the bench fails when no start chip is repeated (``+repeated_start=1``).
   * - ``symbol_bank_sf4_early_repeated_start``
     - As above with 200 data symbols, so that the bank's move at the early
       point delivers the start chip twice (``+bank_move=1`` and
       ``+repeated_start=1``).
   * - ``symbol_bank_sf4_move_meets_step``
     - As ``symbol_bank_sf4_repeated_start`` with seed 15, in which the loop
       steps in the cycle after the bank is ready at its frame point. The
       bench fails when no step comes while the bank is ready to decide
       (``+bank_step_wait=1``). The replay of this and every other bank
       test checks the cycle of each decision of the bank against the timing
       steps by the rule of Boundary bank.
   * - ``symbol_bank_sf4_early_meets_step``
     - As ``symbol_bank_sf4_early_repeated_start`` with one finger, 1.5
       cycles per chip, ``stl_shift`` 2 and seed 31, so that the same happens
       at the early point, with ``+bank_step_wait=1`` and the same replay.
       Both fail when the bank may decide in the cycle before a step
       (``a_bank_alone``, and the replay finds the step in the cycle of the
       move).
   * - ``symbol_bank_sf37_shift``
     - DQPSK at SF 37 with three fingers, noise 200 and the match on the next
       hypothesis, 18 candidates either side, with the boundary exact at the
       end of the burst
   * - ``symbol_bank_sf256_noisy``
     - As ``symbol_fine_sf256_noisy``, with the boundary exact at the end of
       the burst
   * - ``symbol_bank_sf1000_low_snr``
     - DBPSK at SF 1,000 and -6 dB chip SNR (noise 423 against a chip
       amplitude of 300), an 8-symbol unique word and 16 data symbols
   * - ``symbol_bank_sf1000_two_paths``
     - As above with two fingers 5 chips apart, each at noise 700 (-10.4 dB
       chip SNR). The alignment lands a chip off, and the sum over both
       fingers must move it to the true chip. The bank of the main finger
       alone picks the alignment's chip and fails the test.
   * - ``symbol_bank_sf32_unlock``
     - As ``symbol_erasure_unlock`` with the bank dump, so that both fingers
       unlock at data symbol 40 while the bank sums. The replay fails on a
       chip of finger 1 after its unlock, which a bank that keeps following
       the finger delivers.
   * - ``symbol_bank_sf1000_drift``
     - As ``symbol_fine_sf1000_drift``, with the boundary exact at the end of
       the burst
   * - ``symbol_bank_sf1000_step``
     - As ``symbol_sf1000_one_chip``, so that the loop steps while the bank
       sums, with the boundary exact at the end of the burst
   * - ``symbol_bank_sf65536``
     - DBPSK at SF 65,536 with noise 300, 6 data symbols
   * - ``symbol_bank_sf16_side_lobe``
     - DBPSK at SF 16, 28 data symbols, with finger 1 20 chips behind the
       reference and wiping the path with the code 8 chips away
       (``+side1=8``), as a finger on a side lobe does. Both fingers sum the
       same changes. The boundary must be exact at the end of the burst and
       every data symbol right. A bank that gives finger 1 the reference's
       weight ends a chip off.
   * - ``symbol_bank_sf16_side_lobe_alone``
     - As above with 24 data symbols and seed 6, where finger 1 alone has a
       whole window at the first change, before the reference's first
       direction. A bank that sums it ends a chip off.
   * - ``symbol_move_in_word_later``
     - SF 32, the main role moves to a finger 20 chips behind at burst symbol
       11, inside the unique word (``+move_to=1 +move_symbol=11``). Every
       hypothesis must give each ``sym_index`` once and in order, and the
       true hypothesis the right decisions. The latency check stops at the
       move.
   * - ``symbol_move_in_word_earlier``
     - As above in DQPSK with the new finger 12 chips ahead
   * - ``symbol_move_in_word_sf4``
     - DQPSK at SF 4 with the new finger 9 chips behind
   * - ``symbol_move_in_word_sf8_far``
     - SF 8 with the new finger 20 chips ahead, more than two symbols, so that
       the old finger's products set the pace of the rest of the word
   * - ``symbol_move_in_word_one_chip``
     - SF 16 with the new finger one chip behind, so that the old finger's
       decision of a hypothesis is taken one cycle before the new finger's
       decision of the same hypothesis
   * - ``symbol_move_in_word_sf4_one_chip``
     - As above at SF 4
   * - ``symbol_move_ahead_noisy_old``
     - DQPSK at SF 4, the main role moves from finger 1 to finger 0, 14 chips
       ahead, at burst symbol 10. Finger 1 takes noise 800 per rail from the
       move up to the last word symbol (``+noise1_in_word=1``). Every decision
       of the true hypothesis must be right, which holds only when the new
       finger's products replace the old finger's.

The fine timing tests set ``+fine_dump=1``, so that the bench writes the main
finger's chips, the hypothesis decisions, the measurements and the command to
``fine.txt``. ``dv/model/check_fine.py`` replays the chips through the model
(``dv/model/snf_model/fine.py``) and checks every decision's change, every
measurement in order, the estimate and ``delta``. It fails on a missing or
unparsed line, and when the winner has no measurement. The bank tests also
set ``+bank_dump=1``, so that the bench writes the chips of every finger the
bank takes, the unlocks of the fingers it follows, the decisions, the window
directions of every finger with their shifts, the timing steps, the best
candidates and the moves at the early point and the frame point to
``bank.txt``, and ``check_fine.py {dir} --bank`` replays them through the
model's ``BoundaryBank``. It checks every direction of every finger with its
slot and shift, in the order the model takes them, the best candidate and the
move of every burst at both points exactly, and fails when a bank that is on
has summed no transition.

A test that must leave the alignment on a winner off the boundary, so that the
timing loop or the bank has to move it, sets ``+plain_search=1``. The bench
then sends no phase change before data symbol 2, the fine timing measures
nothing before ``uw_found``, and the bench expects the alignment on the
winner's offset. ``check_fine.py {dir} --plain`` then fails on any
measurement before ``uw_found`` instead of on a winner without one.

Run them with ``python3 dv/run_tests.py -k symbol -k cordic``. Each finishes
within seconds, ``symbol_fine_sf65536`` within about 20 seconds. Two rules have no test that fails without them: the loop's
blanking after a step, and the handover case in which the main finger's first
product is ahead of the next symbol to be issued. The exact halfway ties of
``phase_error`` occur only by chance in the random bursts.

Limitations
-----------

- The alignment carries the noise of the unique-word changes that the fine
  timing measures, and below F = 2 the bank sums no change to refine it. A
  long SF with a short unique word leaves few measurements. At SF 65,536 in
  DBPSK with two half-turn measurements, the alignment is more than 16 chips
  off in 18% of bursts and 45 or more chips off in 1.5% at -15 dB chip SNR,
  and 45 or more off in 0.12% at -13 dB. With four measurements at -13.5 dB
  it is more than a chip off in 63% (``python3 dv/model/fine_stats.py --tail
  --dbpsk --sf 65536 --snr -15 -13 --counts 2 --trials 20000 --beyond 1 4 8
  16 24 32 44``, and ``--snr -13.5 --counts 4 --trials 10000 --beyond 0 1 4 8
  16 24``). The time stamp, the code phase and the burst end follow the
  aligned frame, so a frame that lands late also ends the burst and restarts
  the search that much later. Seed 18 of ``top_sf65536`` and
  ``top_sf65536_pullin_uw`` is such a case, 45 and 46 chips late.
  ``dv/model/fine_noise.py`` prints, for a run with ``+fine_dump=1`` and its
  true boundary, how far each measurement lies from the boundary and how
  unlikely the noise on the chips between them was. To keep a burst inside
  the guard time at low chip SNR, use a longer unique word, which gives the
  fine timing more measurements. The bank can move the frame by W chips at
  most, and only when F is 2 or more.
- At SF 16 each window holds two chips, so a measurement is -1, 0 or +1, and
  a false change decided on the unmodulated preamble adds a measurement with
  no boundary in it. With one path at -5.9 dB chip SNR and the 16-symbol
  unique word of the top testbench, the step search puts 69% of bursts on the
  true chip, 24% one chip off and 7.5% further off (``python3
  dv/model/fine_stats.py --search --sf 16 --snr -5.9 --trials 600``, which
  runs the model of the hypotheses on noisy chips with the winner on the
  true hypothesis). At -5.34 dB it puts 73.5% on the true chip, 5.9% more
  than a chip off and 0.83% four or more chips off, up to 7 chips (``--snr
  -5.34 --trials 4000 --beyond 1 3``). Such an error comes from the
  hypotheses beside the boundary, whose two-chip windows can point away from
  it, and the step search then leaves a winner that lies on the boundary.
  From SF 16 on the bank has no early point, so it corrects such a frame
  only at its frame point, near the end of the burst. Until then every symbol dump of the fingers
  holds chips of the neighbouring symbol, which at these SNRs leaves the lock
  test passing about half of the time one chip off and a third of the time
  four chips off (finger unit guide, Lock detector). A
  burst whose lock runs down before the frame point is erased from the fade
  gap on, and the time stamp keeps the frame from before the gap, so the
  bank's move in the gap does not reach the report.
  ``top_lowsnr_single_path_2009``, ``_2006`` and ``_101`` are such bursts,
  one chip off, and ``top_lowsnr_single_path_3017`` is one 4 chips off.
- A unique word without a phase change gives the hypotheses at the boundary
  no measurement before ``uw_found``. With no measurement at all the
  alignment stays on the winner's offset, which can lie up to half a symbol
  from the boundary. A later change that hypotheses away from the boundary
  decide before ``uw_found`` gives measurements on the edges of their own
  windows, and the step search then puts the boundary on such an edge. In
  ``symbol_buffer_half_early_s38`` this leaves the alignment 1,512 chips from
  the boundary, 256 chips closer than the winner.
