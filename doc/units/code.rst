Code generators (snf_code)
==========================

The code unit holds five code generators. Generators 0 to 3 follow the four
rake fingers and generator 4 (``GEN_ACQ``) feeds the acquisition reference.
Every generator produces the same chip sequence, either the Gold pair of two
programmable LFSRs of degree 2 to 24 or a stored code of up to 4,096 chips, and
restarts it at phase 0 every ``cfg.code_period`` chips. The generators share a
64 x 64 code memory with a single read port and one jump engine that moves a
generator to an absolute phase.

The unit is built from three modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_code``
     - Configuration decode, command decode, head words, read arbiter, code
       memory (``snf_ram_1r1w``, 64 x 64), acquisition reference register
   * - ``snf_code_gen``
     - One generator: LFSR pair, epoch, chip-in-symbol and symbol counters,
       pending slew, two-word prefetch buffer
   * - ``snf_code_jump``
     - Jump engine: square-and-multiply of x\ :sup:`n` modulo the
       characteristic polynomials, conversion to register form, word fetch
       for the stored code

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
     - Active configuration. The unit reads ``stored_code``, ``sf``,
       ``code_period``, ``lfsr_degree``, ``lfsr_a_poly``, ``lfsr_a_fill``,
       ``lfsr_b_poly`` and ``lfsr_b_fill``.
   * - ``i_cfg_update``
     - in
     - ``logic``
     - One-cycle pulse when a new active configuration is applied
   * - ``i_code_write``
     - in
     - ``code_write_t``
     - Write of the bytes of one 64-bit word of the stored code whose ``strb``
       bit is set
   * - ``i_strobe``
     - in
     - ``logic [NUM_FINGERS-1:0]``
     - Chip strobe of each finger, steps generator 0 to 3
   * - ``i_cmd``
     - in
     - ``gen_cmd_t``
     - Generator command
   * - ``i_cmd_valid``
     - in
     - ``logic``
     - Command valid
   * - ``o_cmd_ready``
     - out
     - ``logic``
     - Command ready, combinational
   * - ``i_sym_phase``
     - in
     - ``sym_phase_cmd_t``
     - Symbol phase command to every generator
   * - ``i_ref_req``
     - in
     - ``logic``
     - Request for two reference chips from ``GEN_ACQ``
   * - ``o_ref``
     - out
     - ``ref_chips_t``
     - Reference chips, registered
   * - ``o_chip``
     - out
     - ``code_chip_t [NUM_GENS-1:0]``
     - Current chip and counters of each generator, combinational from the
       generator state

Chip sequence and generator state
---------------------------------

In Gold mode each LFSR register holds the next d chips of its sequence, bit k
being chip n + k. The register is loaded with the fill (bits 0 to d-1) at phase
0 and shifts toward bit 0 on every step, with the new bit d-1 being the parity
of the register ANDed with the polynomial bits. The code chip is bit 0 of LFSR
a XOR bit 0 of LFSR b. In stored mode chip n is bit n[5:0] of word n[11:6].

Each generator also holds its epoch (the phase of the current chip, 0 to P-1),
its chip-in-symbol counter (0 to SF-1) and its 20-bit symbol index. A step
moves all of them by one chip. When the epoch passes P-1 it returns to 0 and
the LFSRs are reloaded from the fills, so the period P can be shorter than,
equal to or longer than 2\ :sup:`d` - 1. When the chip-in-symbol counter passes
SF-1 it returns to 0 and the symbol index increments, wrapping at
2\ :sup:`20`.

``o_chip[g]`` shows the state of generator g in the current cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``chip``
     - Chip at the current epoch (0 means +1, 1 means -1)
   * - ``sym_start``
     - ``chip_in_sym == 0``
   * - ``sym_mid``
     - ``chip_in_sym == SF / 2``, rounded down
   * - ``chip_in_sym``
     - Chip-in-symbol counter
   * - ``sym_index``
     - Symbol index
   * - ``epoch``
     - Phase of the current chip in the code period

Stepping
--------

A finger strobe in cycle t means that the finger takes the chip shown in cycle
t. The generator then moves one chip, so it shows the following chip from cycle
t + 1. While ``i_ref_req`` is high, ``GEN_ACQ`` moves two chips per cycle. The
two chips stepped over in cycle t appear on ``o_ref`` in cycle t + 1 with
``o_ref.valid`` high, ``chips[0]`` being the earlier. The reference latency is
therefore one cycle. ``o_ref.valid`` is ``i_ref_req`` delayed by one cycle.

A generator never moves more than two chips in a cycle. The number of chips is
set by the first matching row below.

.. list-table::
   :header-rows: 1

   * - Condition
     - Generators 0 to 3
     - ``GEN_ACQ``
   * - Jump in progress for this generator
     - 0, state held
     - 0, state held
   * - ``i_ref_req``
     - not used
     - 2, pending slew unchanged
   * - Pending slew s > 0
     - 2 with a strobe (s decreases by 1), otherwise min(s, 2) (s decreases
       by that)
     - min(s, 2), s decreases by that
   * - Pending slew s < 0
     - 0, and s increases by 1 with a strobe
     - not allowed
   * - No pending slew
     - 1 with a strobe, otherwise 0
     - 0

In the cycle that accepts a ``GEN_SLEW`` for a generator, that generator steps
only on its own strobe and the pending slew does not move.

Commands
--------

Commands use a valid/ready handshake. Hold ``i_cmd`` stable with
``i_cmd_valid`` high until ``o_cmd_ready`` is high. ``o_cmd_ready`` is low while
the jump engine is busy and in the cycle of ``i_cfg_update``. Only one command
is accepted per cycle. A command accepted in cycle t takes effect at the end of
cycle t, except for the jump.

.. list-table::
   :header-rows: 1

   * - ``op``
     - Effect
     - New state visible
   * - ``GEN_COPY``
     - Generator ``gen`` takes the whole state that generator ``source`` has
       after its own step in cycle t, including the pending slew and the prefetch
       buffer. The strobe of ``gen`` in cycle t is ignored.
     - t + 1
   * - ``GEN_SLEW``
     - ``slew`` (signed) is added to the pending slew of ``gen``. The counters
       move with the chips.
     - From t + 1, one or two chips per cycle
   * - ``GEN_JUMP``
     - ``gen`` moves to epoch ``phase`` with ``chip_in_sym`` 0,
       ``sym_index`` 0 and no pending slew. ``phase`` must be below P.
     - t + J (see Jump)
   * - ``GEN_RESET``
     - ``gen`` returns to epoch 0 with both counters 0 and no pending slew.
     - t + 1

A positive slew of s makes the generator s chips further ahead than its strobes
alone would. A negative slew of -s absorbs the next s strobes. Slews add up, so
a second slew before the first has finished moves the generator by the sum.
``GEN_ACQ`` has no strobes, so it only accepts positive slews, which proceed in
cycles without ``i_ref_req``. Use ``GEN_JUMP`` to move it back.

Jump
----

A jump accepted in cycle t keeps ``o_cmd_ready`` low from cycle t + 1 to
t + J - 1. The target generator shows its old state, frozen, up to cycle
t + J - 1 and the new state from cycle t + J, when ``o_cmd_ready`` returns
high. The latency J depends on the active configuration only, never on the
phase:

* Gold mode: J = max(b x ceil(d/6), 2d - 1) + 4, with b the number of bits of
  P - 1 (at least 1) and d = ``lfsr_degree``,
* stored mode: J = 20.

The longest jump (d = 24 and P above 2\ :sup:`23`) takes 100 cycles, so the
jump bound of 128 cycles holds. With d = 5 and P = 31 a jump takes 13 cycles,
and with d = 10 and P = 1,023 it takes 24. Channel control computes J from the
same configuration with ``snf_pkg::jump_cycles``. The target must not be
strobed (or, for ``GEN_ACQ``, requested) from cycle t to t + J - 1. A symbol
phase command valid from cycle t - 1 to t + J - 2 does not reach the target.
An ``i_cfg_update`` cancels a jump in progress.

The engine relies on a property of linear recurrences. For a characteristic
polynomial f(x) = x\ :sup:`d` + sum of q\ :sub:`i` x\ :sup:`i`, let r(x) be
x\ :sup:`n` mod f(x) with coefficients r\ :sub:`j`. Then chip a[n + k] is the
sum (XOR) of r\ :sub:`j` a[j + k] over j. In this representation a step is a
multiplication by x modulo f(x), and the register after n steps has bit k
equal to the parity of r AND a[k .. k + d - 1]. The engine works on both LFSRs
in parallel.

.. list-table::
   :header-rows: 1

   * - Cycles after acceptance
     - Work
   * - 1 to b ceil(d/6)
     - For each of the b bits of ``phase`` that P - 1 can hold, most
       significant first, r is squared modulo f(x) and, for a 1 bit,
       multiplied by x. Each square is a Horner product over d coefficients,
       six per cycle in ceil(d/6) cycles. Polynomials are kept left-aligned
       (multiplied by x\ :sup:`24-d`) so that the reduction always tests
       bit 23.
   * - 1 to 2d - 1
     - A copy of the register steps from the fill and collects the first
       2d - 1 chips a[0 .. 2d - 2] of each sequence.
   * - J - 3
     - r is shifted back to its natural alignment.
   * - J - 2
     - Each register bit is formed as a parity of up to 24 products.
   * - J - 1
     - The target generator is loaded.

In stored mode the engine fetches the word of ``phase`` and the word after it
through the read arbiter during the first 16 cycles, which is more than the
two grants of at most seven cycles each need.

Symbol phase command
--------------------

A symbol phase command with ``i_sym_phase.valid`` high in cycle t is applied
by every generator in cycle t + 1, on the state after that cycle's step. The
adjusted counters are visible from cycle t + 2. With c the chip-in-symbol value
after the step, the new value is (c - ``delta``) mod SF, and the symbol index
also adds ``index_offset`` plus w, where w is -1 if c - ``delta`` is negative,
+1 if it is SF or more, and 0 otherwise. ``delta`` must satisfy
abs(``delta``) < SF. Commands can be given in consecutive cycles. A copy,
reset, jump load or configuration update of a generator in cycle t + 1 takes
precedence over the command for that generator.

Stored code and prefetch
------------------------

A write on ``i_code_write`` stores the bytes of one 64-bit word whose ``strb``
bit is set in the code memory at the end of its cycle, and leaves the other
bytes of the word as they were. Registers hold copies of words 0 and 1 (the
head words), and every generator and the jump engine update the same bytes of
any buffered copy of the written word, or of the word that their read returns,
in the same cycle. The buffers therefore stay consistent with the memory even
if you write while the channel runs. The contract issues writes only while the
channel is disabled. Write every word that the period uses before stepping a
generator in stored mode.

Each generator buffers the word of its current chip and the word after it in
the sequence, which is word 0 after the word holding chip P-1. A reset, a
reload or a period wrap takes both words from the head words, so it needs no
read. When a generator moves into a new word, its new following word comes
from the head words if it is word 0 or 1, otherwise the generator requests it
from the memory.

The memory read port serves six requesters (the five generators and the jump
engine) in round-robin order, one read per cycle with one cycle of read
latency. A requester whose read is in flight, or whose word is being written
in that cycle, is skipped. A write of all eight bytes delivers the word
directly. After a write of fewer bytes an empty buffer stays empty and reads
the merged word from the memory. The argument that a buffer never runs dry is
as follows.

* A request is granted within six cycles, because at most five other
  requesters go first. The word is in the buffer by the seventh cycle.
* A generator requests a word only when it has just entered a full 64-chip
  word, at chip 0 or 1. Only the last word of a period can be shorter, and the
  word after it is word 0. At two chips per cycle the generator needs its next
  word 31 cycles later at the earliest.
* A copy inherits the source buffer, whose request has been open for at most
  six cycles, and the copy issues its own request at once. That leaves at
  least 31 - 6 - 7 = 18 cycles of margin.
* A jump loads both words, fetched by the engine.

The assertion ``a_prefetch_dry`` in ``snf_code_gen`` checks that no generator
moves into an empty buffer, and ``a_pair_dry`` checks the second reference
chip.

Configuration update
--------------------

``i_cfg`` must carry the new configuration in the cycle of ``i_cfg_update``
and must not change in any other cycle. At the end of that cycle every
generator is reloaded to epoch 0 with both counters 0, no pending slew and a
full prefetch buffer, and any jump is cancelled. The reloaded state is visible
from the next cycle. In the update cycle itself, ``o_chip.chip`` and
``o_chip.sym_mid`` combine the new configuration with the old state, so do not
use them. Do not raise ``i_ref_req`` in that cycle.

The configuration must satisfy the following. ``snf_code`` checks it at each
update (assertion ``a_cfg_legal``).

.. list-table::
   :header-rows: 1

   * - Field
     - Legal values
   * - ``code_period``
     - 1 to 2\ :sup:`24` - 1 in Gold mode, 1 to 4,096 in stored mode
   * - ``sf``
     - 1 to 2\ :sup:`17` - 1
   * - ``lfsr_degree``
     - 2 to 24 in Gold mode. Polynomial and fill bits at d and above are
       ignored.

Assertions
----------

Each module ends with concurrent assertions (not compiled under
``SYNTHESIS``). Those that state rules for the units around ``snf_code`` are
listed here.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_cmd_held``
     - A command that is not accepted stays valid and unchanged.
   * - ``a_cmd_legal``
     - ``gen`` and ``source`` are below ``NUM_GENS`` and ``op`` is defined.
   * - ``a_jump_phase``
     - A jump phase is below P.
   * - ``a_acq_slew_forward``
     - No negative slew of ``GEN_ACQ``.
   * - ``a_no_step_in_jump``
     - No strobe or reference request for a generator while it jumps, from the
       cycle of acceptance.
   * - ``a_cfg_stable``, ``a_cfg_legal``
     - The configuration changes only with ``i_cfg_update``, and only to a
       legal set.
   * - ``a_epoch_range``, ``a_chip_in_sym_range``
     - Epoch below P and chip-in-symbol below SF.
   * - ``a_prefetch_dry``, ``a_pair_dry``
     - No prefetch buffer runs dry.
   * - ``a_jump_bound``
     - A jump finishes within 128 cycles.

Verification
------------

The testbench ``dv/unit/tb_code.sv`` compares every output of every
generator and ``o_cmd_ready`` and ``o_ref`` in every cycle against a model
inside the testbench. The model builds the Gold sequences as arrays straight
from the recurrence, reads stored chips from its own copy of the memory and
keeps the counters as integers. Strobes come every cycle or with random gaps,
with random reference bursts, commands and symbol phase commands. The tests
are listed in ``dv/unit/code.tests`` and each runs in under three seconds.

.. list-table::
   :header-rows: 1

   * - Test
     - Emphasis
   * - ``code_gold_d5_p31_sf7``
     - Degree 5, P = 31, SF 7
   * - ``code_gold_period_short``, ``_equal``, ``_long``
     - P below, equal to and above 2\ :sup:`d` - 1, including P of 1 and 2
       and P below d
   * - ``code_gold_sf``
     - SF 1, 4, 16, 1,000 and 65,536
   * - ``code_jump_d5``, ``_d10``, ``_d18``, ``_d24``
     - Jumps to random phases, with the latency of every jump checked
       against J, both where the squares and where the first chips set it
   * - ``code_stored_4096``, ``code_stored_short``
     - Stored code with P of 1, 63, 64, 65, 128, 129, 3,000, 4,095 and 4,096
   * - ``code_stored_full_rate``
     - All five generators at two chips per cycle for most of the run
   * - ``code_stored_jump``, ``code_stored_write_after``
     - Stored-code jumps, and code written after the update
   * - ``code_stored_live_write``
     - Random code writes while the generators step
   * - ``code_stored_live_strobes``
     - The same with 80% of the writes under random byte strobes, none and
       all included
   * - ``code_slew``, ``code_sym_phase``, ``code_acq_ref``
     - Slews both ways, symbol phase commands, reference chips
   * - ``code_cfg_reload``
     - Updates between Gold and stored configurations, some during a jump
   * - ``code_copy_chain``
     - Commands in most cycles, mostly copies. Each phase must reach a set
       number of copies from a generator copied in the cycle before and, in
       stored mode, of copies while the source moves into a new word or
       while one of its buffered words is written.
