Interface specification
=======================

Sunfish-DSSS is one receive channel of a burst-mode direct-sequence
spread-spectrum receiver. You give it complex baseband samples at two samples
per chip, configure it over APB4, and read soft decisions and burst reports
from a 64-bit AXI4-Stream. This document specifies everything that can be seen
at the ports and registers. The unit sections under ``doc/units/`` give the
internal arithmetic where a number seen at a port depends on it.

Ports
-----

Every port is synchronous to ``i_clk``. There is one clock and one reset, so
there is no clock crossing inside the block.

.. list-table::
   :header-rows: 1
   :widths: 18 6 8 68

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 533 MHz in the ASAP7 reference flow.
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``i_sample_valid``
     - in
     - 1
     - A sample is presented in this cycle.
   * - ``i_sample_i``, ``i_sample_q``
     - in
     - 12
     - In-phase and quadrature sample, two's complement.
   * - ``i_psel``, ``i_penable``, ``i_pwrite``
     - in
     - 1
     - APB4 select, enable and direction.
   * - ``i_paddr``
     - in
     - 12
     - APB4 byte address. Bits 1:0 are ignored.
   * - ``i_pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``i_pstrb``
     - in
     - 4
     - APB4 write strobes, one per byte.
   * - ``i_pprot``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``o_prdata``
     - out
     - 32
     - APB4 read data.
   * - ``o_pready``
     - out
     - 1
     - APB4 ready.
   * - ``o_pslverr``
     - out
     - 1
     - APB4 error response.
   * - ``o_tdata``
     - out
     - 64
     - Stream data.
   * - ``o_tkeep``
     - out
     - 8
     - Byte qualifiers of the stream.
   * - ``o_tlast``
     - out
     - 1
     - Last word of a burst's output.
   * - ``o_tuser``
     - out
     - 1
     - The word belongs to a burst report.
   * - ``o_tvalid``
     - out
     - 1
     - Stream word valid.
   * - ``i_tready``
     - in
     - 1
     - Stream sink ready.
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, high while any enabled interrupt status bit is set.

Sample input
------------

A sample is taken in every cycle in which ``i_sample_valid`` is high. Samples
may arrive in every cycle while ``SLIP.RATE`` is 0 or positive. With a negative
``SLIP.RATE`` at least one cycle without a sample must pass in every
``ACQ.WINDOW`` samples, which any chip rate up to 250 Mcps gives on the 533 MHz
clock. Lower chip rates may use any pattern of gaps. There is no backpressure,
and the block never drops or repeats a sample. The block counts samples from 0
after reset. This count is the time base of the report's time stamp.

The block expects two samples per chip within 200 ppm. The channel's chip rate
is set by the rate at which you present samples, not by a register.

Reset
-----

``i_rst_n`` low for at least one rising edge of ``i_clk`` resets the whole
block. Reset clears every control state, sets every register to its reset
value (shadow and active sets alike), empties the output FIFO, clears the
statistics and the sample count, and puts the channel in ``IDLE``. While
``i_rst_n`` is low the block accepts no transfer on any port:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Port
     - Value during reset
   * - ``o_pready``
     - 0, so an APB access waits until reset ends
   * - ``o_pslverr``, ``o_prdata``
     - 0
   * - ``o_tvalid``, ``o_tlast``, ``o_tuser``
     - 0
   * - ``o_tdata``, ``o_tkeep``
     - 0
   * - ``o_irq``
     - 0
   * - samples
     - ignored and not counted

In the first cycle after ``i_rst_n`` rises the block accepts an APB access
phase and a sample. A sample in that cycle is sample 0. There is only one reset
domain.

A reset does not stop the burst on the air. When it falls inside a burst, the
rest of that burst still arrives after you enable the channel again, and its
data symbols carry the same spreading code, so the search can hand off on them.
Each such hand-off opens a burst that holds the channel for up to
``UW.TIMEOUT`` symbols and normally ends with a unique-word miss, and a long
rest can take one hand-off after another. When the unique word happens to match
in the rest or in the noise after it, the block delivers a burst that was never
sent. A burst that follows is received as specified only if it starts no
earlier than the minimum preamble length (see Preamble length) plus
``UW.TIMEOUT`` symbols and the guard time between bursts after the last chip of
the cut burst. An earlier burst can be missed. The same holds when
``CTRL.ENABLE`` is cleared and set again inside a burst. A reset between bursts
costs only the time you take to configure and enable the channel again.

Reset does not clear the delay line of the acquisition engine's matched
filter. The first search after reset therefore waits until the line holds 2M
samples from after the reset (M = 64 ``SEGMENTS`` chips), so no search uses a
sample from before it. Its first dwell starts 2M samples after reset at the
earliest, which costs nothing when you enable the channel later than that.

APB4 slave
----------

A write has no wait state. ``o_pready`` is high in its access phase, so it
takes the two cycles of the APB4 protocol and takes effect at the end of its
access phase. A read has one wait state. ``o_pready`` is low in the first cycle
of its access phase and high in the second, which carries ``o_prdata`` and
``o_pslverr`` from flops, so a read takes three cycles. It returns the value the
register held at the start of its access phase. The read data and the read error
are registered because the address decode and the read multiplexer do not fit
between the port budgets of a single cycle.

``o_pslverr`` is raised with the ``o_pready`` of the access, and the access has
no effect, in these cases:

- an address that is not in the register map (reads and writes);
- a write to a read-only register;
- a write to the stored-code window while ``CTRL.ENABLE`` is 1;
- a write to a shadow register while an update is pending.

Gaps in the map (0x034 to 0x03C, 0x06C, 0x0D0 to 0x0FC and every address
not listed) are unmapped. A read of a write-only location returns 0 without an
error. ``i_pstrb``
selects the bytes written to read-write and shadow registers and to the stored
code. For command and write-one-to-clear registers a byte that is not strobed
writes zeros.
``i_pprot`` is ignored.

Configuration, shadow registers and burst boundaries
----------------------------------------------------

Registers fall into four kinds:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Kind
     - Behaviour
   * - RO
     - Read-only status. A write returns PSLVERR.
   * - RW
     - Read-write, acts at once.
   * - W1C
     - Read-write, writing 1 to a bit clears it.
   * - SH
     - Shadow configuration. Reads return the shadow value. The units work
       from a separate active copy.

You configure the channel by writing shadow registers and then writing 1 to
``UPDATE.REQUEST``. The request runs the legality check on the whole shadow
set in the cycle of the write. A legal set becomes pending
(``STATUS.UPDATE_PENDING`` is 1). An illegal set is not pending, and the block
sets ``CFG_ERROR`` to the code of the first rule it broke and raises
``IRQ_STATUS.CFG_ERROR``.

A pending set is copied whole to the active configuration at the next burst
boundary, or in the cycle after the request while ``CTRL.ENABLE`` is 0. A
burst boundary is every entry of the channel to ``SEARCH`` (enable, the end of
every burst, loss of lock outside a burst) and the start of every new search
round. A search round starts when it is presented to the engine, the first one
at the enable. A boundary never falls inside a burst, so a burst is always decoded with
one configuration. An enabled channel that receives no samples reaches no
boundary, so its pending set stays pending. While a set is pending, writes to shadow registers return
PSLVERR and change nothing, so the set that is applied is exactly the set that
was checked. ``UPDATE.CANCEL`` drops the pending set, and shadow writes are
accepted again.

Collisions on one register or resource resolve as follows:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Update request in the cycle of a boundary
     - The set waits for the next boundary.
   * - Request and cancel written together
     - Cancel wins and nothing is pending. The set is not checked, so
       ``CFG_ERROR`` and its interrupt do not change.
   * - APB write of 1 to a W1C bit in the cycle the hardware sets it
     - The bit stays set (the new event wins).
   * - Statistics clear in the cycle a counter increments
     - The counter reads 1 afterwards, so no event is lost.
   * - Stored-code write while ``CTRL.ENABLE`` is 1
     - PSLVERR, memory unchanged.
   * - ``CTRL.ENABLE`` cleared during a burst
     - The burst ends with an aborted report (truncation code 3). A pending
       set is applied in the next cycle.
   * - FIFO overflow, then ``CTRL.ENABLE`` cleared in the same burst
     - Truncation code 3. ``DROPPED_WORDS`` counts the words dropped before
       the abort.
   * - Report reservation when the FIFO lacks room
     - The burst is lost and counted (see Output stream).
   * - Finger assignment and release in one cycle
     - Never issued together for one finger. A release and an assignment of
       different fingers in one cycle both act.
   * - Symbol-timing step on a symbol boundary
     - The step applies to the symbol that starts at that boundary. No
       symbol is lost or repeated.

Register map
------------

Addresses are byte offsets. Every register is 32 bits wide, and fields not
listed read as 0.

.. list-table::
   :header-rows: 1
   :widths: 10 20 8 62

   * - Offset
     - Name
     - Kind
     - Description
   * - 0x000
     - ``ID``
     - RO
     - 0x534E4601
   * - 0x004
     - ``CTRL``
     - RW
     - Channel enable and immediate controls
   * - 0x008
     - ``UPDATE``
     - RW
     - Update request, cancel and statistics clear
   * - 0x00C
     - ``STATUS``
     - RO
     - Channel state
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - Interrupt status
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - Interrupt enables
   * - 0x018
     - ``NUDGE``
     - RW
     - Timing step for one finger (write-only, reads 0)
   * - 0x01C
     - ``CFG_ERROR``
     - RO
     - Code of the last refused configuration
   * - 0x020
     - ``AGC_GAIN``
     - RO
     - Current AGC gain
   * - 0x024
     - ``POWER``
     - RO
     - AGC power estimate
   * - 0x028
     - ``FREQ``
     - RO
     - Current carrier frequency word
   * - 0x02C
     - ``DISC``
     - RO
     - Last discriminator output of finger 0
   * - 0x030
     - ``BURST_SEQ``
     - RO
     - Sequence number of the latest burst
   * - 0x040 to 0x0BC
     - configuration
     - SH
     - See Configuration registers
   * - 0x0C0 to 0x0CC
     - ``UW_PATTERN_0`` to ``_3``
     - SH
     - Unique word, 128 bits, word 0 holds bits 31:0
   * - 0x100 to 0x124
     - statistics
     - RO
     - See Statistics
   * - 0x180 to 0x1C0
     - ``RRC_COEF_0`` to ``_16``
     - SH
     - Chip filter coefficients
   * - 0x800 to 0x9FC
     - ``CODE``
     - W
     - Stored code, 128 words (write-only, reads 0)

Control and status registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 64

   * - Register
     - Bits
     - Reset
     - Field
   * - ``CTRL``
     - 0
     - 0
     - ``ENABLE``. 1 starts the channel (``IDLE`` to ``SEARCH``), 0 stops it.
       ``STATUS.STATE`` reads ``SEARCH`` from a read whose access phase
       starts 2 cycles after the enable write, and ``IDLE`` from a read whose
       access phase starts 5 cycles after the disable write, whatever the
       state.
   * -
     - 1
     - 0
     - ``AGC_FREEZE``. 1 holds the AGC gain in every channel state.
   * - ``UPDATE``
     - 0
     - 0
     - ``REQUEST`` (write 1). Reads as ``UPDATE_PENDING``.
   * -
     - 1
     - 0
     - ``CANCEL`` (write 1). Reads 0.
   * -
     - 2
     - 0
     - ``STATS_CLEAR`` (write 1). Reads 0.
   * - ``STATUS``
     - 2:0
     - 0
     - ``STATE``: 0 ``IDLE``, 1 ``SEARCH``, 2 ``VERIFY``, 3 ``HANDOFF``,
       4 ``TRACK``, 5 ``REACQ``
   * -
     - 3
     - 0
     - ``UPDATE_PENDING``
   * -
     - 4
     - 0
     - ``IN_BURST``
   * -
     - 11:8
     - 0
     - ``FINGER_ACTIVE``, one bit per finger
   * -
     - 15:12
     - 0
     - ``FINGER_LOCK``, one bit per finger
   * - ``NUDGE``
     - 7:0
     - 0
     - ``STEP``, signed, in 1/64 chip. A write moves the sampling point of
       finger ``FINGER`` earlier by ``STEP``/64 chip (later for a negative
       ``STEP``). The move is applied in steps of at most 15/64 chip on
       consecutive samples, so it is complete within 9 samples.
   * -
     - 9:8
     - 0
     - ``FINGER``
   * - ``CFG_ERROR``
     - 7:0
     - 0
     - Rule number of the last refused set (table below)
   * - ``AGC_GAIN``
     - 15:0
     - 0x1000
     - Gain, unsigned with 12 fraction bits
   * - ``POWER``
     - 31:0
     - 0
     - Power estimate, unsigned with 8 fraction bits, in LSB^2
   * - ``FREQ``
     - 31:0
     - 0
     - Carrier word, cycles per sample times 2^32
   * - ``DISC``
     - 31:0
     - 0
     - Signed discriminator output of finger 0, format in the finger section
   * - ``BURST_SEQ``
     - 31:0
     - 0
     - Sequence number given to the latest burst

Interrupts
~~~~~~~~~~

``IRQ_STATUS`` and ``IRQ_ENABLE`` share one layout. ``o_irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Bit
     - Name
     - Set when
   * - 0
     - ``BURST_DONE``
     - a burst report with status complete is written
   * - 1
     - ``UW_MISS``
     - a burst ends with a unique-word miss
   * - 2
     - ``TRUNCATED``
     - a burst ends truncated (any truncation code)
   * - 3
     - ``LOST_BURST``
     - a burst is lost for lack of report room
   * - 4
     - ``CFG_ERROR``
     - an update request fails the legality check
   * - 5
     - ``OVERFLOW``
     - a data word is dropped because the FIFO is full
   * - 6
     - ``LOCK_LOSS``
     - every finger has lost lock
   * - 7
     - ``HANDOFF``
     - a candidate is handed off to finger 0

Configuration registers
~~~~~~~~~~~~~~~~~~~~~~~

All are shadow registers. A field's legal range is checked when you write
``UPDATE.REQUEST``. Numbers in the rule column are the ``CFG_ERROR`` codes.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 14 10 10 34

   * - Offset
     - Register
     - Bits
     - Field
     - Reset
     - Rule
     - Meaning
   * - 0x040
     - ``MODE``
     - 0
     - ``DQPSK``
     - 0
     -
     - 0 DBPSK, 1 DQPSK
   * -
     -
     - 1
     - ``STORED_CODE``
     - 0
     -
     - 0 Gold pair, 1 stored code
   * -
     -
     - 2
     - ``TRIGGERED``
     - 0
     -
     - 0 periodic search, 1 triggered search (long codes). With ``LEVELS``
       of 2 or more, every verify run loads the candidates' code phase from
       the acquisition generator, so give each verify level one dwell.
   * -
     -
     - 3
     - ``DOT_DISC``
     - 0
     -
     - 0 early-minus-late power, 1 dot-product discriminator
   * - 0x044
     - ``SF``
     - 16:0
     - ``SF``
     - 16
     - 1: 4 to 65,536
     - chips per symbol
   * - 0x048
     - ``CODE_PERIOD``
     - 23:0
     - ``PERIOD``
     - 1023
     - 2: 2 to 2^24-1, at most 4,096 with a stored code
     - code period in chips
   * - 0x04C
     - ``LFSR_DEGREE``
     - 4:0
     - ``DEGREE``
     - 10
     - 3: 2 to 24
     - degree of both LFSRs
   * - 0x050
     - ``LFSR_A_POLY``
     - 23:0
     - ``POLY``
     - 0x000009
     -
     - feedback taps of LFSR a
   * - 0x054
     - ``LFSR_A_FILL``
     - 23:0
     - ``FILL``
     - 0x0003FF
     -
     - initial state of LFSR a
   * - 0x058
     - ``LFSR_B_POLY``
     - 23:0
     - ``POLY``
     - 0x00034D
     -
     - feedback taps of LFSR b
   * - 0x05C
     - ``LFSR_B_FILL``
     - 23:0
     - ``FILL``
     - 0x0003FF
     -
     - initial state of LFSR b
   * - 0x060
     - ``FRONTEND``
     - 3:0
     - ``DC_SHIFT``
     - 10
     -
     - DC high-pass time constant 2^DC_SHIFT samples
   * -
     -
     - 11:8
     - ``AGC_SHIFT``
     - 4
     - 15: 2 to 15
     - AGC loop gain 2^-AGC_SHIFT. Values 0 and 1 are rejected because the
       loop can oscillate with them.
   * -
     -
     - 31:16
     - ``AGC_TARGET``
     - 0x0400
     -
     - target mean power per sample, in units of 256 LSB^2. While the
       channel is in ``TRACK`` or ``REACQ`` the gain holds as long as
       ``POWER`` lies within 3 dB of the target and keeps converging
       otherwise. In every state the gain is halved or doubled when the
       power is more than 6 dB off the target (frontend unit guide, AGC)
   * - 0x064
     - ``SEARCH_CENTRE``
     - 31:0
     - ``FREQ``
     - 0
     -
     - carrier word at the centre of the Doppler search
   * - 0x068
     - ``FLL``
     - 4:0
     - ``K1``
     - 2
     -
     - proportional gain 2^-K1, 0 turns it off
   * -
     -
     - 12:8
     - ``K2``
     - 6
     -
     - integral gain 2^-K2, 0 turns it off
   * -
     -
     - 15:13
     - ``STEPS``
     - 0
     -
     - times the FLL's coherent length is multiplied by 4 during the pull-in,
       see the carrier section
   * -
     -
     - 31:16
     - ``DUMPS``
     - 64
     -
     - prompt dumps the FLL runs for after hand-off
   * - 0x070
     - ``AFC``
     - 3:0
     - ``AVG_SHIFT``
     - 5
     -
     - averaging weight 2^-AVG_SHIFT per symbol
   * -
     -
     - 12:8
     - ``GAIN``
     - 7
     -
     - frequency correction gain 2^-GAIN
   * - 0x074
     - ``ACQ``
     - 4:0
     - ``SEGMENTS``
     - 16
     - 4: 1 to 16
     - matched-filter length M in 64-chip segments
   * -
     -
     - 19:8
     - ``WINDOW``
     - 256
     - 5: 64 to 2,048, a multiple of 8. 19: at least 2 ``PERIOD`` when
       ``PERIOD`` is below 64 ``SEGMENTS`` - 1
     - offsets per dwell N (half-chip offsets)
   * -
     -
     - 27:24
     - ``IN_SHIFT``
     - 4
     - 17: 0 to 11
     - requantization shift of the filter input. The preamble run uses
       ``IN_SHIFT`` + 3, because the carrier check reads its cells and a
       finer clamp turns their estimates toward the word in use, and every
       other path run ``IN_SHIFT`` + 2, at most 11 (acquisition engine guide,
       Samples and offsets and Path mode)
   * - 0x078
     - ``ACQ_SCALE``
     - 4:0
     - ``MAG_SHIFT``
     - 8
     -
     - rounding shift of the magnitude squared
   * -
     -
     - 11:8
     - ``LEVELS``
     - 1
     - 6: 1 to 8
     - levels L of the dwell tree
   * - 0x07C
     - ``SLIP``
     - 31:0
     - ``RATE``
     - 0
     - 18: -(2^24-1) to 2^24-1
     - code-rate slip, signed offsets per dwell, 8 integer and 24 fraction bits,
       below one offset per dwell in magnitude
   * - 0x080 + 4(l-1)
     - ``LEVEL_l``, l = 1 to 8
     - 9:0
     - ``DWELLS``
     - 1
     - 7: 1 to 512 for l up to L
     - dwells K_l of level l
   * -
     -
     - 31:16
     - ``THRESH``
     - 0x0800
     -
     - threshold T_l over the mean cell, unsigned, 8 integer and 8 fraction
       bits. With M above N/2 chips the dwells of a round share samples, and
       T_l must count it (Search in the channel control guide).
   * - 0x0A0
     - ``PATH``
     - 15:0
     - ``THRESH``
     - 0x0A00
     -
     - path-search threshold of a run of one symbol, 8.8 like ``THRESH``. A
       reference shorter than 1,024 chips sums more symbols against a scaled
       threshold (Symbols of a path run, in the channel control guide). The
       reset value 10.0 passes a noise cell with probability 4.5e-5.
   * -
     -
     - 21:16
     - ``WINDOW``
     - 32
     - 12: 1 to 32
     - path search covers the main path plus or minus WINDOW chips, as measured, so a path at about WINDOW chips is taken in only part of the runs
   * -
     -
     - 29:24
     - ``REACQ_WINDOW``
     - 32
     -
     - reacquisition window in chips either side
   * - 0x0A4
     - ``REACQ``
     - 15:0
     - ``TIMEOUT``
     - 64
     -
     - main-finger symbols in ``REACQ`` with no finger locked, since a
       finger last held its path, before the burst is truncated. Every data
       symbol decided in ``REACQ`` or in a fade gap (Burst report) is an
       erasure. A burst truncated by the
       timeout carries the symbols decided before the cut: up to
       the symbols of ``LOCK_MAX`` lock tests (``LOCK.DWELL``) decided while
       the lock counts ran down, then the erasures of the gap. These are the ``TIMEOUT``
       counted symbols and the symbols in which a finger was locked, less
       any that a finger lagging the main one holds back past the cut,
       since a symbol is decided only when every tracking finger has passed
       it. A path that comes back more than about a chip from the main
       finger is found by a REACQ run, which repeats about every 38 symbols
       at SF 16 and M = 512, so ``TIMEOUT`` must cover the fade and two
       REACQ runs.
   * - 0x0A8
     - ``FINGER``
     - 5:0
     - ``EL_OFFSET``
     - 32
     - 8: 2 to 32
     - early and late offset from prompt in 1/64 chip
   * -
     -
     - 12:8
     - ``DLL_K1``
     - 4
     -
     - DLL proportional gain 2^-DLL_K1, 0 turns it off
   * -
     -
     - 20:16
     - ``DLL_K2``
     - 10
     -
     - DLL integral gain 2^-DLL_K2, 0 turns it off
   * -
     -
     - 31:24
     - ``LOCK_MAX``
     - 16
     -
     - ceiling of the lock counter. A finger at the ceiling holds its path
       and returns the channel from ``REACQ`` to ``TRACK``. The main finger
       that a fade check has moved onto a returned path does so once its
       counter is above ceil(``LOCK_MAX``/2) (Lock loss and reacquisition,
       in the channel control guide). No other finger ends ``REACQ``.
   * - 0x0AC
     - ``DUMP``
     - 16:0
     - ``CHIPS``
     - 64
     - 11: 4 to 65,536
     - dump length in chips before symbol timing is known. Until then the
       DLL takes a dump whose prompt falls below three quarters of a running
       level at a lower gain (finger unit guide, Loop filter).
   * - 0x0B0
     - ``LOCK``
     - 7:0
     - ``DWELL``
     - 4
     - 14: 1 to 255
     - prompt dumps per lock test. A test also covers at least 256 chips
       before symbol lock, counted as ``DUMP.CHIPS`` per dump, and at least
       32 chips after it, counted as SF per dump, so that after symbol lock
       it holds max(``DWELL``, ⌈32/SF⌉) symbols. Below SF 8 a test before
       symbol lock never lowers the lock counter (finger unit guide, Lock
       detector).
   * -
     -
     - 31:16
     - ``THRESH``
     - 0x01F2
     -
     - lock threshold on the dump power per chip over the AGC target power,
       unsigned 8.8. The reset value passes a finger on a wrong code phase in
       at most one test in ten (finger unit guide, Lock detector).
   * - 0x0B4
     - ``SYMBOL``
     - 3:0
     - ``STL_SHIFT``
     - 4
     -
     - symbol timing loop gain 2^-STL_SHIFT
   * -
     -
     - 13:8
     - ``STL_LIMIT``
     - 1
     -
     - symbol timing loop off (0) or on (1), one chip per step. Values 2 to
       63 are reserved and must not be written
   * -
     -
     - 19:16
     - ``SOFT_SHIFT``
     - 4
     -
     - scale of the soft decisions
   * - 0x0B8
     - ``UW``
     - 6:0
     - ``LENGTH``
     - 32
     - 9: 1 to 64
     - unique-word length in symbols
   * -
     -
     - 14:8
     - ``MAX_ERR``
     - 2
     - 13: at most the UW's bit count
     - bit errors allowed on any one timing hypothesis. A hypothesis off the
       symbol boundary can match a word with more errors.
   * -
     -
     - 31:16
     - ``TIMEOUT``
     - 256
     -
     - symbol starts of the main finger after the hand-off before a
       unique-word miss
   * - 0x0BC
     - ``DATA_SYMBOLS``
     - 19:0
     - ``COUNT``
     - 256
     - 10: 1 to 2^20-1
     - data symbols per burst
   * - 0x0C0 + 4w
     - ``UW_PATTERN_w``
     - 31:0
     - ``BITS``
     - 0
     -
     - unique-word bits 32w+31 to 32w
   * - 0x180 + 4k
     - ``RRC_COEF_k``, k = 0 to 16
     - 15:0
     - ``COEF``
     - see frontend
     -
     - signed coefficient of taps k and 32-k (16 is the centre), 15 fraction
       bits. The reset set is the frontend section's root-raised-cosine.

The legality rules are checked in the order of their numbers, and
``CFG_ERROR`` holds the first that failed.

Rule 19 keeps the true code phase in every search round of a short code.
When the code period P is below M - 1 chips, the filter holds the code more
than once, and a round whose window misses the true code phase still sees the
burst's own correlation concentrated in a few Doppler bins (at multiples of
1,024/P bins, folded into the 16 bins). Such a cell stands about M/P times
above the mean of its window, so with M of 2P or more it can pass any usable
T\ :sub:`1` and hand off on a wrong code phase. A window of at least 2P
offsets covers every code phase in each round, where the true peak is P times
stronger than that correlation.

Statistics
~~~~~~~~~~

Each counter is 32 bits, read-only, wraps at 2^32 and is cleared by
``UPDATE.STATS_CLEAR`` and by reset.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Offset
     - Counter
     - Counts
   * - 0x100
     - ``HANDOFFS``
     - candidates handed off
   * - 0x104
     - ``FALSE_ALARMS``
     - level-1 detections that failed verification
   * - 0x108
     - ``UW_MISSES``
     - bursts ended by a unique-word miss
   * - 0x10C
     - ``LOCK_LOSSES``
     - times every finger lost lock, except after the last data chip of a
       burst
   * - 0x110
     - ``REACQS``
     - entries to ``REACQ``
   * - 0x114
     - ``BURSTS_DONE``
     - complete bursts
   * - 0x118
     - ``BURSTS_TRUNC``
     - truncated bursts
   * - 0x11C
     - ``SYMBOLS``
     - data symbols written to the FIFO
   * - 0x120
     - ``DROPPED_WORDS``
     - data words dropped on a full FIFO
   * - 0x124
     - ``LOST_BURSTS``
     - bursts lost for lack of report room

Stored code
~~~~~~~~~~~

The stored code holds up to 4,096 chips. Chip n of the code is bit (n mod 32)
of the word at 0x800 + 4 floor(n/32). The memory is 64 bits wide, so you write
the even word of a pair first and the odd word second, and the pair is stored
when the odd word is written. The pair write changes the bytes strobed in the
odd word and in the even writes since the last pair write, and leaves every
other byte of the stored code as it was. A second write of the even word before
the odd one replaces the bytes that it strobes. Writes are accepted only while
``CTRL.ENABLE`` is 0.

Spreading codes
---------------

With a Gold pair, the chip sequence is c[n] = a[n] xor b[n]. Each LFSR of
degree d obeys a[n+d] = xor of a[n+i] over the bits i (0 to d-1) that are set
in its ``POLY`` field, and its first d chips a[0] to a[d-1] are bits 0 to d-1
of its ``FILL`` field. With a stored code, c[n] is chip n of the stored code.
In both modes the sequence restarts every ``CODE_PERIOD`` chips, so the code is
c[n mod P]. With a Gold pair, ``CODE_PERIOD`` must not exceed 2^d - 1. A
longer period repeats chips, so the code phase is ambiguous. A chip value of 0
is transmitted as +1 and 1 as -1. The reset
values give the Gold code of period 1,023 from the polynomials
1 + x^3 + x^10 and 1 + x^2 + x^3 + x^6 + x^8 + x^9 + x^10.

Bursts
------

A burst is a preamble of unmodulated symbols, a unique word of ``UW.LENGTH``
symbols and ``DATA_SYMBOLS.COUNT`` data symbols, all at ``SF`` chips per
symbol. Symbols are differentially encoded. For DBPSK a bit of 1 is a phase
change of pi. For DQPSK a symbol carries two bits, first and second, and the
phase change is 0 for 00, +pi/2 for 01, pi for 11 and -pi/2 for 10. The unique
word's bits are ``UW_PATTERN`` bit i for symbol i in DBPSK, and bits 2i (first)
and 2i+1 (second) for symbol i in DQPSK. The phase reference of the first
unique-word symbol is the last preamble symbol.

The channel searches code phase and Doppler, verifies what it finds, and hands
the strongest candidate to finger 0. The hand-off starts the burst when the
channel enters ``TRACK`` and gives it the next sequence number (sequence
numbers count bursts from 0 after reset). Clearing ``CTRL.ENABLE`` in
``HANDOFF`` ends no burst, uses no sequence number and gives no report.
The block then searches for the unique word for up to ``UW.TIMEOUT`` symbols.
When it is found, the next ``DATA_SYMBOLS.COUNT`` symbols are delivered and the
report follows. Every burst end (data delivered, unique-word miss, truncation
or abort) returns the channel to ``SEARCH`` 1 cycle after the burst's end
event, and the first search run is presented to the acquisition engine within
16 cycles of the end event. The search restarts at most 24 samples and 104
cycles after the last sample of the burst's last data symbol on the main
finger's path, that is after the block has taken 24 more samples and then
104 cycles have passed (128 cycles at one sample per cycle). The samples are
those that the chip after the last one (2 samples later) still needs in the
chip filter (16) and the interpolator (3, and 1 for the position of the chip
between samples), with 2 to spare. The cycles cover the pipeline from the
sample port through the frontend (18), the interpolator (13) and the symbol
unit to the last data decision, and the 4 cycles from there to ``SEARCH``,
about 69 in all. This is the minimum guard time between bursts, and it holds
at every chip rate. The SNR and the report are finished after the end event
and do not delay the restart.

A complete burst ends only after every finger in lock has passed the last
chip of its last data symbol, also when that symbol was decided earlier during
the unique-word search, so the search never restarts on the rest of a burst
that it has delivered. A finger on a later path passes that chip later, so the
guard time grows by the delay of the latest path that a finger in lock
tracks, up to 64 chips. A finger that is still behind when the main finger is
64 chips past the end is not waited for, and neither is a finger out of lock
or one that has not delivered a chip since its assignment.
The next burst's preamble must satisfy the preamble length below counted from
the end of the guard.

A truncated burst can end while the rest of it is still on the air, and the
search that follows can hand off on its later data symbols, as after a reset.
Such a hand-off opens a new burst with the next sequence number. It normally
ends with a unique-word miss, or it is truncated before its unique word and
then has no data words and words 2 to 4 equal to 0 (Burst report). When the
unique word happens to match in the rest, the block delivers a burst that was
never sent.

The search that follows a burst end uses no sample from before the end event,
because the matched filter can still hold the burst's own preamble when its
unique word and data are shorter than M chips. Its first dwell starts 2M
samples after the end event, or 640 samples after it when 2M is smaller. The
preamble length already counts the M chips of filter fill, so the next burst
loses nothing by it.

Preamble length
~~~~~~~~~~~~~~~

The preamble must cover the filter fill, the alignment of the first whole
search run, every search round, every verification level, the hand-off and the
pull-in of the loops. With M = 64 ``SEGMENTS`` chips, N = ``WINDOW`` offsets,
dwells K_l, L levels, code period P and F chips of pull-in
(``FLL.DUMPS`` times ``DUMP.CHIPS``), the preamble needs at least

- periodic mode: M + (N/2)((ceil(2P/N) + 1) K_1 + K_2 + ... + K_L + 1) + F chips;
- triggered mode (L = 1): M + N + F chips.

In triggered mode with L of 2 or more, every verify level is placed from idle
and takes the engine's long start, so each level adds at least 320 + N/2
chips to the triggered formula (see Verification in the channel control
guide).

A 256-chip preamble works only at a high chip SNR, with M = 128, N = 64,
K_1 = 1, L = 1, P of at most 32 chips and a pull-in of at most 32 chips, at
one sample per cycle and at one every other cycle (``top_preamble_256_rate1``
and ``top_preamble_256``, SF 16, every alignment of the burst against the
rounds). The code and the paths must also give the burst a peak above
T\ :sub:`1` over its own mean cell (see Search threshold and the burst's own
energy), which a short code or a second path can prevent.

The last term of the periodic formula leaves N/2 chips for the hand-off, from
the last sample of the deciding dwell to the first chip of finger 0. With a
code jump of up to 22 cycles (see Jump in the code generator guide, 13 cycles
for the degree-5 code above) and ``DUMP.CHIPS`` of 9 or more, the hand-off
takes 60 or 61 samples (31 chips) at one sample per cycle and 30 or 31
samples (16 chips) at one sample every other cycle (see Preamble length in
the channel control guide). The formulas therefore hold at the worst
alignment of a burst against the search rounds for N of at least 61 at one
sample per cycle and at least 31 at one every other cycle. Below that, finger
0 starts inside the F chips of pull-in. Finger 0 starts before the hand-off's
carrier word has reached all of its first chips, and channel control corrects
the first FLL update for them (see FLL bias in the channel control guide).

With N below 2P (periodic mode) the search can meet a burst while it still
fills the filter and hand it off from a cell that holds it in part, whose bin
can lie several bins from the carrier, and at small M the fraction of a whole
cell is coarse as well. Channel control therefore checks the carrier word of
a hand-off on the preamble run that follows it and sets the word to an
average of the hand-off's estimate and those of the run's cells (see Carrier
check in the channel control guide). While the FLL still pulls in, it does
so only after a hand-off from a part-filled cell, and it then starts the FLL
pull-in again from the new word.
With N below 2P the preamble must therefore also meet the bound of the carrier
check, the larger of

- 2M + N + F + h + e + c chips, so that the pull-in from the new word after a
  hand-off from a part-filled cell ends before the unique word, and
- the periodic formula with F replaced by max(F, M + h + e + c), so that the
  run after the latest hand-off reads preamble chips only and its new word
  comes before the unique word.

Here h is the hand-off time above and c covers the 51 cycles from the run's
last sample to the new word, so h + c = 57 chips at one sample per cycle and
29 at one every other cycle for a jump of up to 22 cycles (58 and 29 for the
24 cycles of the default degree-10 code), and e is the move of the preamble run (below), at most
max(0, 658 + N/8 - 2M) chips and 0 for M of 512 or more. With the default
search (M = 1,024, N = 256, P = 1,023, K\ :sub:`1` = 1, L = 1, the reset
pull-in of 1,024 chips) at one sample every other cycle, both give 3,357
chips, against 3,328 from the periodic formula. With the FLL off (F = 0) the
second is the larger, the periodic formula plus M + h + e + c.

For the path search to find a second path in the preamble, with a code
period of at least M - 1 chips, F in both formulas is replaced by
max(F, M + N/4 + e + W) chips, with W = ``PATH.WINDOW``. This is the span that
the preamble run after the hand-off reads from finger 0's first chip on for a
path W chips behind the main path (see Preamble run in the channel control
guide), 1,120 chips with the default search and W = 32. e is 0 for M of 512
or more and grows as M shrinks (434 chips at M = 64 in
``dwell_paths_sf4_m64``), because the run's long start must fit after the
hand-off. The term holds at the worst alignment under the same condition on N
as the formulas. A shorter preamble is still received, and the second path is
then left to the symbol-anchored runs.

The first unique-word symbol takes the preamble symbol before it as its phase
reference, and that symbol must be whole on finger 0, so it must start at or
after finger 0's first chip. At the worst alignment of the hand-off against
the symbol boundaries this takes 2 SF - 1 chips from the first chip, so F in
both formulas is replaced by max(F, 2 SF - 1), or by
max(F, M + N/4 + e + W, 2 SF - 1) with the path term. With a shorter
preamble a burst whose hand-off lands late in the last whole preamble symbol
cannot match its unique word.

Search threshold and the burst's own energy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The level test compares a peak with T\ :sub:`l` times the mean of all 16N
cells of the window (Search in the channel control guide), and every
threshold in this document is drawn for a window that holds noise alone.
The burst adds its own energy to that mean. It contains every copy of a path
that the window holds, the periodic sidelobes of the code, the other paths
and the main lobe of the pulse and of the M/64-segment sum. Let R\ :sub:`s`
be the ratio of the strongest cell to the mean cell for the burst alone,
without noise. At a chip SNR ρ, with the noise on the peak neglected, the
test then sees a peak of about::

    r = 1 / (1 / (M ρ) + 1 / R_s)

times the mean cell, which never exceeds R\ :sub:`s` however high the chip
SNR.

The thresholds therefore assume that the burst is a small part of the noise
sum. A round passes reliably only where R\ :sub:`s` is above
T\ :sub:`1`, and the burst then needs a chip SNR higher by the factor
1 / (1 - T\ :sub:`1` / R\ :sub:`s`) than a burst of negligible energy.
Every setting of M, N and the code must give R\ :sub:`s` above
T\ :sub:`1` in the rounds of the preamble for the strongest multipath
profile that the link must acquire.
``python3 dv/model/acq_self_noise.py`` computes R\ :sub:`s` for a code, a
window and a set of paths. Note the following:

- The window should be no longer than one code period (N of at most 2P), so
  that it holds one copy of each path. With N above 2P it holds up to
  ceil(N/(2P)) copies of a path, and every further copy lowers
  R\ :sub:`s`. A code period below M - 1 chips also needs N of at least 2P
  (rule 19 of ``ACQ.WINDOW``), so give such a code the multiple of 8 at or
  just above 2P.
- Every further path adds its own lobes and sidelobes to the mean.
- Fewer segments widen the main lobe in frequency, and a short code has
  strong periodic sidelobes, so both lower R\ :sub:`s`.
- A cell saturates at 65,535 (Limitations in the acquisition engine guide),
  and ``acq_self_noise.py`` does not model that. A saturated peak can pass
  only while T\ :sub:`1` times the mean cell is at most 65,535, so
  ``MAG_SHIFT`` must be chosen as described below.

The requantizer limits every sample to a power of 98 (7 per rail), so the
mean cell of one dwell is at most 98 M on noise and 98 M ρ\ :sub:`s` with
the burst, before the shift. Here ρ\ :sub:`s` is the mean cell of the burst
alone over that of noise of the same power, which ``acq_self_noise.py``
prints beside R\ :sub:`s`. It grows with every copy of the path in the
window and as N shrinks. Choose ``MAG_SHIFT`` = m so that::

    T_1 x K_1 x 98 M x max(1, ρ_s) < 65,535 x 2^m

Otherwise no cell can pass while the burst fills the filter, however large
R\ :sub:`s` is. For example, a Gold code of period 15 with M = 1,024,
N = 256, K\ :sub:`1` = 3 and T\ :sub:`1` = 20.59 gives ρ\ :sub:`s` = 7.33
and needs m of at least 10 (``top_random_s170``). The default Gold code of
period 1,023 with one path gives ρ\ :sub:`s` = 1.36 at N = 256 and 1.77 at
N = 128, so the reset value of 8 meets the rule at M = 1,024 for every
K\ :sub:`1` and threshold of the Search table in the channel control guide.

R\ :sub:`s` changes from round to round with the place of the paths in the
window and with the sample phase. The table gives it from
``acq_self_noise.py`` (lowest of four sample phases, carrier at bin 0) with
M = 128, N = 64 and the Gold pair of ``top_preamble_256`` (polynomials 0x05
and 0x1D, both fills 0x1F), for the main path at the start of the window
and 10 chips into it. The second path, where there is one, lies 28.4 chips
behind the main path at a quarter of its power, and its phase alone can
move R\ :sub:`s` by a factor of two. With the main path at the start of a
window of 32 chips, a period of 31 chips puts a second copy of it at the
end of the window.

.. list-table::
   :header-rows: 1

   * - Code period P (chips)
     - Second path
     - R\ :sub:`s`, main path at the start
     - R\ :sub:`s`, main path 10 chips in
   * - 16
     - none
     - 19.0
     - 19.0
   * - 24
     - none
     - 20.9
     - 26.8
   * - 28
     - none
     - 28.8
     - 31.5
   * - 31
     - none
     - 28.0
     - 29.5
   * - 32
     - none
     - 33.7
     - 33.7
   * - 31
     - gain 0.5
     - 19.0
     - 22.3
   * - 31
     - gain 0.5j
     - 21.8
     - 24.7
   * - 31
     - gain -0.5
     - 37.1
     - 36.6

A burst can still be acquired where only some rounds pass. In
``top_preamble_256_second_path`` (second path at gain 0.5, T\ :sub:`1` =
0x1707, 12 dB chip SNR) every one of the 8 bursts is handed off in its
256-chip preamble, although its row of the table gives 19.0 and 22.3.

On noise alone the burst's energy is absent, so the false-alarm rate per
cell is the one that T\ :sub:`l` is drawn for.

Path search
~~~~~~~~~~~

After every hand-off with a code period of at least M - 1 chips, the channel
first makes a preamble run, one dwell of the whole M-chip reference on the
preamble, tested against ``PATH.THRESH``. Then it makes symbol-anchored runs
of K\ :sub:`p` dwells for as long as the burst lasts (Symbols of a path run,
in the channel control guide). In ``REACQ`` it makes REACQ runs of
K\ :sub:`r` dwells, an eighth of the chips of a path run, and a path run
still open when the channel enters ``REACQ`` is dropped (Lock loss and
reacquisition, in the channel control guide). The same holds while a fade
check is open, from a fall of the main finger's lock count below
``LOCK_MAX`` until a REACQ run has checked the finger's side lobes, or after
a move of the main role until the new main finger reaches ``LOCK_MAX`` (Fade
check, in the channel control guide). The per-cell false-alarm rate
on noise is e\ :sup:`-10` = 4.5 x 10\ :sup:`-5` at the reset
``PATH.THRESH`` for every kind of run.

No register bit turns the path search off, and the largest ``PATH.THRESH``
(0xFFFF, 255.996 over the mean) does not keep a path out of the preamble run.
Its one coherent dwell of M chips puts a path's cell far above the mean cell
(the main path's cell stood 266 times over the mean at -0.5 dB chip SNR per
path with M = 1,024 and N = 256, in a one-finger run of ``make target-rake``
read with ``+trace=3``). To receive on
one finger, write ``PATH.WINDOW`` and ``REACQ_WINDOW`` to 1. While tracking, no
candidate can then be taken, because it must lie within one chip of the main
finger and more than one chip from every assigned finger (Path search, in the
channel control guide). In REACQ only a candidate between half a chip and one
chip from the main finger can get a finger, so a path more than a chip away
stays without one.

The table gives the time from the assignment of finger 0 at the
hand-off to the result of the run and to the first chip of a finger on the
second path, at one sample per cycle with M = 1,024 and N = 256, and the
probability that one run finds a second path of half the main path's amplitude
17 chips behind it, at the chip SNR given. The probabilities come from
``python3 dv/model/path_stats.py --pulse rc --delay 17 --in-shift 6`` (200
runs for the preamble run, with ``--preamble``, 12 runs for the
symbol-anchored run) and the times from the top-level tests named, read from
their ``+trace=3`` output. The shift of 6 is that of the symbol-anchored
runs, and the preamble run's probability was not measured again at its
shift of 7 (Samples and offsets in the acquisition engine guide).

.. list-table::
   :header-rows: 1

   * - SF
     - Chip SNR
     - Run
     - Dwells
     - Result (samples)
     - First chip of the finger (samples)
     - Found in one run
     - Lowest path cell over the mean
   * - 4
     - 12 dB
     - preamble
     - 1
     - 2,480
     - 3,584
     - 200 of 200
     - 59.0 against 10.0
   * - 4
     - 12 dB
     - symbol-anchored, first
     - 32
     - 11,836
     - about 12,940
     - 12 of 12
     - 1.555 against 1.422
   * - 16
     - 6 dB
     - preamble
     - 1
     - 2,480
     - 3,584
     - 200 of 200
     - 55.1 against 10.0
   * - 16
     - 6 dB
     - symbol-anchored, first
     - 16
     - 7,764
     - about 8,870
     - 12 of 12
     - 3.172 against 1.762
   * - 64
     - 0 dB
     - preamble
     - 1
     - 2,480
     - 3,584
     - 200 of 200
     - 49.1 against 10.0
   * - 64
     - 0 dB
     - symbol-anchored, first
     - 16
     - 7,732
     - about 8,840
     - 12 of 12
     - 5.290 against 2.574
   * - 1,000
     - -6 dB
     - preamble
     - 1
     - 2,480
     - 3,584
     - 200 of 200
     - 23.7 against 10.0
   * - 1,000
     - -6 dB
     - symbol-anchored, first
     - 2
     - 6,352
     - about 7,460
     - 12 of 12
     - 30.28 against 10.0

The times were read from ``top_path_sf4_d17``, ``top_path_sf16_d17``,
``top_path_sf64_d17`` and ``top_path_sf1000_d17``, counted from the sample at
which finger 0 is assigned. A symbol-anchored run gives its finger about 200
samples after the result, and the finger's first chip follows 1,104 samples
after the result, as for the preamble run. In those tests the preamble run
found the path and the symbol-anchored runs found nothing new. The model
assumes the carrier word of the hand-off is exact. Beside the path, the
preamble run's cells hold the main path's code side lobes, which are the same
in every run because the preamble is not modulated. More than 1.5 chips from
both paths a cell passed in 6 of 200 runs at SF 1,000 and -6 dB and in none
at the other points, against about 1 in 90 for noise alone over the 256
offsets.

The main path of a burst is the one that its unique word, time stamp, code
phase and FLL are read on. The hand-off gives it to finger 0, which can be the
weaker of two paths, for example when the stronger one arrives later in the
search window. When the preamble run gives a finger to a path whose cell is
above the handed-off path's cell, that path becomes the main path at its
finger's first chip, provided the unique word has not been found yet
(``top_path_minus32``). The FLL then drops its coherent sum (see FLL pull-in).
The unique-word search goes on across the move: every symbol of the word is
decided once, on the old finger until the new finger's own decisions reach
it (symbol unit guide, Move of the main finger), so a word that has begun
before the move is still found (``top_paths_weak_first_move_sf32_n128_dbpsk``).
That finger's first chip comes 3,584 samples after the assignment of finger 0
at one sample per cycle with M = 1,024 and N = 256 (table above). Equal
cells, as when both saturate, leave the main path
where it is. Without a preamble run (a code period below M - 1 chips) a path
found by the search never becomes the main path before the unique word.

A path more than P/2 chips from the main finger, with P the code period, is
found at its delay folded into -P/2 to P/2 chips, so its finger despreads the
path on the right code phase with a symbol frame a whole period off. This
can happen only when P is at most 2 (W + 2) chips, with W the larger of
``PATH.WINDOW`` and ``REACQ_WINDOW``. With such a code the symbol unit leaves
every finger other than the main finger out of the sum until its products
agree with the main finger's (symbol unit guide, Deskew and combining), so a
path framed a period off adds no gain and the burst is received on the other
fingers (``top_random_s356``). When the main finger is the one a period off,
the burst is decided on it alone.

FLL pull-in
~~~~~~~~~~~

The hand-off can leave the carrier word half a Doppler bin off (2\ :sup:`20`,
1/2,048 cycle per chip, with the windows that Burst report names), and until
the unique word is found only the FLL removes this error, because the AFC
starts at the unique word. An error of δ bins turns every symbol by δ SF /
1,024 cycles, so the pull-in must grow with the spreading factor. The unique word is found reliably when the residual turn
at the end of the pull-in is at most a quarter of the distance to the nearest
decision boundary:

- 1/16 cycle per symbol for DBPSK;
- 1/32 cycle per symbol for DQPSK.

The residual is counted as the error that the loop leaves from a hand-off error
of half a bin, plus three standard deviations of its noise at the chip SNR of
the burst. Both come from the loop of the carrier unit guide (Loop filter),
with a phase noise variance of 1/(2Tρ) for a sum of T chips at a chip SNR ρ.
``dv/model/fll_pullin.py`` computes them for any setting and prints the table
below for a chip SNR of your choice (``--snr``). The noise falls as T to the
power 1.5, so it is the length of the last stage, set by ``FLL.STEPS``, that
serves a given spreading factor.

With ``DUMP.CHIPS`` 256, ``FLL.K1`` 2 and ``FLL.K2`` 0, every stage takes one
reference sum and 8 updates, so ``FLL.DUMPS`` is 3 (4\ :sup:`STEPS+1` - 1).
At a chip SNR of -15 dB these settings meet the limit up to the spreading
factors below. A higher chip SNR lets each row serve larger spreading factors.

.. list-table::
   :header-rows: 1

   * - ``FLL.STEPS``
     - ``FLL.DUMPS``
     - Pull-in
     - Largest SF, DBPSK
     - Largest SF, DQPSK
   * - 0
     - 9
     - 2,304 chips
     - 406
     - 203
   * - 1
     - 45
     - 11,520 chips
     - 3,281
     - 1,640
   * - 2
     - 189
     - 48,384 chips
     - 27,026
     - 13,513
   * - 3
     - 765
     - 195,840 chips
     - 65,536
     - 65,536

Use K2 = 0 for the pull-in. The integral path only serves a frequency ramp,
and its rate keeps turning the word after the error is gone, which at K2 = 6
doubles the residual at SF 65,536. Up to SF 128 for DBPSK and SF 64 for DQPSK
half a bin already meets the limit, and any pull-in whose noise stays within it
can be used. The preamble formula above counts the pull-in, so a preamble of at
least the formula's length ends the pull-in before the unique word when the
hand-off comes in time.

Long spreading factors
~~~~~~~~~~~~~~~~~~~~~~

At SF 65,536 the rule asks for ``FLL.STEPS`` 3 and a preamble of over 196,000
chips. The 65,536-chip preamble of ``make target-long-sf`` holds a pull-in of
``FLL.STEPS`` 2 at most, which at -15 dB leaves 0.15 cycle per symbol by the
count above, so the rule is not met there. The target was measured with
``DUMP.CHIPS`` 256, ``FLL.K1`` 2, ``FLL.K2`` 6, ``FLL.STEPS`` 2 and
``FLL.DUMPS`` 205 (52,480 chips of pull-in), which leave 0.30 cycle per symbol
by the same count. With the default search (M = 1,024, N = 256, K_1 = 1,
L = 1, P = 1,023) the preamble formula then asks for 54,784 chips, so the
hand-off must come within the first 13,056 chips of the preamble for the
pull-in to end before the unique word. After a later hand-off the last sums
see the unique word, and once the loop has settled an angle of 3/8 turn or more
gives no update (carrier unit guide, FLL). Each change of the main finger
(``discard``) drops the sum in progress and the reference, which costs up to
two 4,096-chip sums.

The table gives the points measured with the target's settings, DBPSK, a 65,536-chip
preamble, the carrier at a bin edge and a chip rate 100 ppm off, stepping the
chip SNR (in a chip bandwidth) down from where the carrier criterion holds.
A burst counts as received when its complete report is matched to it, every
data bit is right, and its time stamp and code phase meet Time stamp accuracy.
They must name the same chip and lie within the burst's own bound, where that
section gives one. The carrier column counts a burst whose report is complete
and whose frequency estimate is within 1/8 cycle per symbol of the channel,
which isolates the pull-in from the rest of the receiver. Each point is 5
bursts, and a point passes when all 5 count (``make target-long-sf
ARGS="--runs 5 --step 2"``, SNR steps of 2 dB).

.. list-table::
   :header-rows: 1

   * - SF
     - Unique word, data symbols
     - Chip SNR
     - Received
     - Carrier within 1/8 cycle per symbol
   * - 4,096
     - 16 (2 errors allowed), 8
     - -15 dB, -17 dB
     - 1 of 5 at each
     - 5 and 2 of 5
   * - 16,384
     - 4 (no error allowed), 4
     - -15 dB, -13 dB
     - 0 of 5 at each
     - 4 and 5 of 5
   * - 65,536
     - 2 (no error allowed), 3
     - -15 dB, -13 dB
     - 0 of 5 at each
     - 1 and 5 of 5

These points were measured on commit ``92c5e7f``, with the fine timing search,
and the received column by an earlier rule. Under that rule a report was
matched to a burst only when its time stamp lay within 2 samples of data
symbol 0, and its code phase had to be exact. The points have not been
measured by the rule above. Every burst that failed has its time stamp 3.6 to
24.6 samples off or the code phase of data symbol 0 one chip off, while no data
bit is wrong in the bursts that were matched, so the lowest chip SNR at which
bursts are received is not known for any of the three spreading factors. The
carrier criterion is met at SF 4,096 from -15 dB and at SF 16,384 and 65,536
from -13 dB (residuals of 0.006 to 0.097 cycle per symbol at SF 65,536). An
earlier build without the fine timing missed by 66 to 43,000 samples and met
the carrier criterion at SF 65,536 for only 1 of 5 bursts.

Output stream
-------------

Each burst leaves as its data words followed by its report. Data words carry
the soft decisions, eight per word. Soft value k of a word is in bits 8k+7:8k,
a 6-bit two's complement value from -31 to +31 sign-extended to 8 bits, and
the earliest value is in byte 0. A DBPSK symbol gives one value and a DQPSK
symbol two (first bit, then second bit). A bit is 1 when its value is
negative and 0 when it is positive. A value of 0 is an erasure, which the
block gives to symbols that fall in a reacquisition gap or a fade gap.

A fade gap covers a fade that ends before the channel leaves ``TRACK``, and
the symbols after a return from ``REACQ``. It begins when the main finger's
lock count, having reached ``LOCK_MAX``, has fallen in F lock tests since
its last pass whose statistic lay below the AGC target power, with
F = max(2, floor(``LOCK_MAX``/4)), or when the channel enters ``REACQ``. A
path that never fades leaves its finger's statistic above that power in
nearly every test, so it gets no fade gap.
It ends when a REACQ run ends with the main finger at ``LOCK_MAX``, or with
its own cell passing, and no cell within 1.75 chips of it more than twice as
strong, neither in the run's frame nor, for the main finger at ``LOCK_MAX``,
by the candidate's delay from the main finger. A passing own cell ends it at once only when the run starts at
least 2M - N/2 samples after the lock count first fell below ``LOCK_MAX``
(or after the entry to ``REACQ``), with N = ``WINDOW``, and otherwise when
the main finger then reaches ``LOCK_MAX`` before the next run's result with
no move planned. In such an earlier run a path stronger than the own cell
that gets a finger also takes the main role. It also ends when a REACQ run finds a path more than twice as strong as
that own cell within half a chip of the main finger outside ``REACQ``, or
when the main role moves, for example to a finger that such a run has given
to that path (Fade check, in the channel control guide). Outside ``REACQ`` it also
ends when the main finger's lock count is back at ``LOCK_MAX``, unless the
channel has been in ``REACQ`` since the fall. After a move of the main role the
gap starts again when the new main finger misses F lock tests in the same
way before its lock count reaches ``LOCK_MAX``. The symbols combined up to four symbol starts of
the main finger after the end are still erased. After such a fall, a path
that comes back up to 1.75 chips from the main finger therefore leaves its
symbols right or erased while it waits for a REACQ run, and is then decided
on its own finger.

.. list-table::
   :header-rows: 1
   :widths: 22 13 13 13 39

   * - Word
     - ``o_tuser``
     - ``o_tlast``
     - ``o_tkeep``
     - Notes
   * - data word
     - 0
     - 0
     - 0xFF
     -
   * - last data word of a burst
     - 0
     - 0
     - low bytes
     - bytes that hold values, unused bytes are 0
   * - report words 0 to 3
     - 1
     - 0
     - 0xFF
     -
   * - report word 4
     - 1
     - 1
     - 0xFF
     -

The sink may hold ``i_tready`` low for any time. ``o_tdata``, ``o_tkeep``,
``o_tlast`` and ``o_tuser`` are stable while ``o_tvalid`` is high and
``i_tready`` is low.

Burst report
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Word
     - Bits
     - Field
   * - 0
     - 31:0
     - sequence number
   * - 0
     - 39:32
     - status: 0 complete, 1 unique-word miss, 2 truncated, 3 lost-burst
       summary
   * - 0
     - 47:40
     - truncation code: 0 none, 1 FIFO overflow, 2 reacquisition timeout,
       3 aborted by ``CTRL.ENABLE``, 4 lost bursts
   * - 0
     - 51:48
     - fingers that contributed to the combiner during the burst, a finger
       whose product the combining weights or the agreement check left out
       of the sum included
   * - 1
     - 31:0
     - data symbols delivered into the FIFO
   * - 1
     - 63:32
     - erasures among them
   * - 2
     - 63:0
     - time stamp: the input sample count at the centre of the first chip of
       data symbol 0 on the main path, to the accuracy given below
   * - 3
     - 31:0
     - frequency estimate, the carrier word at the end of the unique word.
       The word equals the received carrier offset in cycles per sample
       times 2^32, because the block de-rotates by the word. When the
       preamble meets the formula of Preamble length, the word lies within
       half a Doppler bin (2^20) of the received offset. With N below 2P
       this includes the bound of the carrier check in Preamble length.
       A burst that arrives while the channel still holds an earlier
       hand-off, and is taken up in ``REACQ`` or by that hand-off's
       unique-word search, has no preamble counted from the end of a guard.
       Its word is the one that the earlier hand-off and its pull-in left,
       and no bound applies.
   * - 3
     - 55:32
     - code phase of the main path at data symbol 0
   * - 3
     - 61:56
     - fine timing of the main path at data symbol 0, signed, in 1/64 chip
       (-15 to 16)
   * - 4
     - 15:0
     - SNR estimate, signed, format in the burst section

Bits not listed are 0. The centre of the first chip of data symbol 0 lies at
the time stamp less the fine timing divided by 32, in input samples. The time
stamp, code phase and fine timing use the symbol frame as it is tracked at the
start of the last data symbol, or of the last one numbered below
2\ :sup:`23 - floor(log2 SF)` in a longer burst, so symbol timing corrections
made during the burst are included. A truncated burst uses the
latest frame measured before it ended. In a reacquisition gap, and in a
fade gap (see the data words above), the frame is
the latest one measured while the main finger held its path (lock count at
``LOCK_MAX``), so a burst whose path fades for good reports the frame from
before the fade, not a timing step taken on noise as its lock ran down.
Symbols whose magnitude has collapsed with the path do not move the symbol
timing (symbol unit guide, Symbol timing tracking), so the frame also stays
put in a fade that the lock tests have not seen yet. The
time stamp names data symbol 0 where it was received. It is measured on the
main finger's timing at the first chip of the symbol frame that is set after
the unique word (at the
start of data symbol 0 when that chip comes before it, and again on a new
main finger). Later chips only correct the frame by whole chips, so a path
that moves during a reacquisition gap does not move the stamp, and the code
phase names the same chip. When the main role moves to a finger on a path
that has come back after a fade, the stamp keeps that frame to the end of
the burst. The chip period that carries the stamp back
to data symbol 0 is measured on the main finger's chips from the hand-off to
the first reacquisition gap. A
unique-word miss has no data words, reports 0 symbols, and has words 2 to 4
equal to 0. A lost-burst summary has words 2 to 4, the erasure count and the
finger mask equal to 0. A truncated burst delivers fewer symbols than programmed and says why. A
burst truncated or aborted before its unique word was found has no data words,
and its words 2 to 4 are 0 as in a unique-word miss.

Time stamp accuracy
~~~~~~~~~~~~~~~~~~~

The symbol boundary is known only from the phase changes between symbols. The
block estimates it as the offset that maximizes the likelihood summed over the
phase changes between data symbols and over the fingers in lock. Summing the
curves of K changes of known value is one change at K times the chip SNR, so
the accuracy depends on the product Kρ alone:

- K counts the changes that the boundary bank sums, each weighted by
  \|Δs\|\ :sup:`2`/4 (1 for a half turn, 1/2 for a quarter turn, 0 for no
  change). These are the changes at boundaries 1 to F - 1, where boundary m
  lies between data symbols m - 1 and m and F is the data symbol of the
  frame point (Boundary bank in the symbol unit guide). With L the last data
  symbol the time stamp uses, F is L - 1 from SF 256 on and
  L - 2\ :sup:`8 - floor(log2 SF)` below. Boundary m is left out when its
  decision comes after the frame point, which is when
  (F - 1 - m) SF + floor(SF/4) chips, less the delay of the latest path
  behind the main path, last 31 cycles or less. Below SF 16 the bank also
  moves the frame by a chip at an early point in data symbol 32, and the
  boundaries whose decisions come while it decides there are left out too. K is 0 when F is below 2,
  because the bank then makes no move.
- ρ is the sum, over the fingers in lock, of each finger's chip SINR
  (Ec/N0 after the chip matched filter), in which the other paths of the
  channel count as interference. The bank weights each finger by its path
  amplitude relative to the main finger at ``uw_found``, up to about the
  main finger's own weight, so a finger without a path adds next to nothing.

A boundary one chip off is chosen with a probability of about
2 Q(sqrt(2Kρ)). The code phase of data symbol 0 is off by the same number of
chips as the boundary, and the time stamp by two samples per chip plus at
most 2 samples of chip timing. The table gives the ideal estimator's chip
error within which 99.9% of bursts land, and the bound that every burst must
meet. Where the 99.9% figure is 0, the code phase is exact and the time stamp
is within 2 samples.

.. list-table::
   :header-rows: 1

   * - Kρ
     - Bursts on the true chip (ideal)
     - 99.9% of bursts within (chips)
     - Every burst within (chips)
     - Every time stamp within (samples)
   * - 0.5
     - 64.1%
     - 8
     - 50
     - 102
   * - 1
     - 83.0%
     - 4
     - 24
     - 50
   * - 2
     - 95.3%
     - 2
     - 11
     - 24
   * - 3
     - 98.6%
     - 1
     - 7
     - 16
   * - 4
     - 99.49%
     - 1
     - 5
     - 12
   * - 5
     - 99.85%
     - 1
     - 4
     - 10
   * - 6
     - 99.95%
     - 0
     - 3
     - 8
   * - 8
     - 99.994%
     - 0
     - 2
     - 6
   * - 15
     - 100%
     - 0
     - 1
     - 4
   * - 25
     - 100%
     - 0
     - 0
     - 2

The 99.9% column is a statistical target, from 200,000 bursts per point of
the floating-point estimator in ``dv/model/stamp_accuracy.py``, which also
prints the rows not shown here. ``make target-stamp`` compares the RTL with
that estimator at four operating points over 1,000 bursts each. The bound applies to each burst. It is the smallest
e for which the union over offsets beyond e chips of the Chernoff form of the
pairwise error, exp(-\|d\| Kρ), falls below 10\ :sup:`-6`::

    x = K ρ_b 10^(-0.2)
    e = max(0, ceil(ln(2 / (10^-6 (1 - exp(-x)))) / x - 1))

with a margin of 2 dB for the implementation loss (the fixed-point sums and
the fingers' amplitude estimates), and ρ\ :sub:`b` computed as ρ but with each
other path at twice its power and each finger's SINR γ times
SF γ / (1 + SF γ). Interference in phase with a finger puts all its power in
the dimension the estimator weighs, and a finger's direction comes from one
symbol's integral. The bound holds for noise and for interference that is
independent from one phase change to the next. A code whose period divides
the spreading factor repeats the same interference at every change, and no
bound is given for it. Where e would reach SF/2 chips, or K is 0, the stamp
and code phase name a boundary that no phase change has confirmed, and only
their agreement (the same chip) is specified.

Note that K includes boundary 1 as if the bank arms before the last quarter
of data symbol 0, as it does at SF 1,000 (symbol unit guide). A bank that
arms later sums one change fewer than K, and the bound is then tighter than
the estimator supports.

Overflow and lost bursts
~~~~~~~~~~~~~~~~~~~~~~~~

The FIFO holds 1,024 words. The input never stalls, so data can be lost only
here. While a burst runs, the FIFO keeps room for that burst's report, which
is reserved when the burst starts. If a data word finds the FIFO full, that
word and the rest of the burst's data are dropped and counted, and the report
carries truncation code 1 with the number of symbols that were delivered.

If a burst starts while the FIFO cannot reserve report room, the burst is lost:
none of its data or report is written, and it is counted in ``LOST_BURSTS``.
Before any later reservation, the first report room that becomes free goes to
one summary report with status 3, truncation code 4, the first lost sequence
number in word 0 and the number of lost bursts in word 1, so every sequence
number is accounted for by data, a report or a summary. A lost burst is counted
only in ``LOST_BURSTS``. Its end adds nothing to ``BURSTS_DONE``,
``BURSTS_TRUNC`` or ``UW_MISSES`` and sets none of their interrupt bits.
