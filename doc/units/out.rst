Output stream (snf_out)
=======================

The output unit packs the soft values of each burst into 64-bit words, keeps
them with the burst report in a 1,024-word FIFO and sends them on the AXI4-Stream
master. The FIFO is one ``snf_ram_1r1w`` of 1,024 x 64 bits. The side
information of the stream (``TKEEP``, ``TUSER``, ``TLAST``) is not stored in
the RAM. A small descriptor FIFO in flops holds, for each burst, its number of
data words and the fill of its last data word, and the read side rebuilds the
side information from it. The input never stalls. When the FIFO cannot take a
word, the word is dropped and counted as the interface specification requires.

The unit is built from five modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``snf_out``
     - FIFO RAM, wiring, checks across the write and read sides
   * - ``snf_out_write``
     - Report reservation, lost-burst record, packer, write stage, level
       counter, commit pointer, event and status registers
   * - ``snf_out_desc``
     - Descriptor FIFO, 205 entries of 14 bits with a registered head
   * - ``snf_out_read``
     - Frame sequencing, RAM read, summary expansion, word formatting
   * - ``snf_out_axis``
     - Two-entry output buffer driving the stream ports from flops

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
   * - ``i_open``
     - in
     - ``burst_open_t``
     - A burst starts and asks for report room, with its sequence number
   * - ``i_soft``
     - in
     - ``soft_symbol_t``
     - One data symbol, ``pair`` set for DQPSK, ``last`` on the final symbol
   * - ``i_report``
     - in
     - ``report_word_t``
     - One report word, ``last`` on word 4
   * - ``o_status``
     - out
     - ``out_status_t``
     - State of the current burst, registered
   * - ``o_event``
     - out
     - ``out_event_t``
     - One-cycle event pulses, registered
   * - ``o_tdata``, ``o_tkeep``, ``o_tlast``, ``o_tuser``, ``o_tvalid``
     - out
     - ``logic``
     - AXI4-Stream master, all from flops
   * - ``i_tready``
     - in
     - ``logic``
     - Stream sink ready

``i_tready`` reaches the RAM read enable and the level counter in the same
cycle. If the sink's ready arrives late in the cycle, register it before this
port.

Input rules
-----------

The unit expects the order that ``snf_burst`` produces. These rules are
checked by assertions in ``snf_out_write``.

.. list-table::
   :header-rows: 1

   * - Rule
     - Reason
   * - ``i_open`` comes alone, with no symbol or report word in its cycle
     - The reservation decision and the first data word use the same count
   * - A symbol and a report word never arrive in the same cycle
     - The FIFO has one write port
   * - A burst opens only after the last report word of the previous burst
     - Frames must not interleave in the FIFO
   * - All symbols of a burst have the same ``pair`` value
     - A DQPSK pair must not straddle two words
   * - A burst sends exactly 5 report words after its last symbol
     - The reserved room holds exactly the report

A symbol may arrive in every cycle and a report word may follow the last symbol
in the next cycle. Symbols and report words that belong to a lost burst are
discarded.

Packing
-------

The packer places each value in the next free byte of the open word. Byte k
holds value k of the word, sign-extended from 6 bits, and a DQPSK symbol fills
two bytes (first bit, then second bit). A word is opened by its first value and
closed when its eighth byte is filled, when the symbol with ``last`` arrives,
or when the first report word arrives while the word is still open (a
truncated burst). Unused bytes of a closed word are 0.

The open word is written to its RAM address after every symbol, so the last
data word is already in the RAM when the report starts. The write register
holds the open word between symbols. A word becomes readable in the cycle
after its final write, so the read side never reads and writes one address in
the same cycle and no bypass is needed.

Room accounting
---------------

The level counter counts the words that are held and the report room that is
reserved. A word is held from the cycle it is taken until the cycle the sink
accepts it, so words in the read stage and in the output buffer count too. A
lost-burst summary counts as 5 words. Every decision uses the level at the
start of its cycle. A word that the sink accepts in the same cycle frees room
from the next cycle.

.. list-table::
   :header-rows: 1

   * - Event
     - Condition
     - Level change
   * - Reservation at ``i_open``
     - level at most 1,019 and no lost-burst record pending
     - +5
   * - Burst lost at ``i_open``
     - any other case
     - 0
   * - Data word opened by its first value
     - level below 1,024
     - +1
   * - Data word dropped
     - level equal to 1,024, or an earlier word of the burst dropped
     - 0
   * - Report word written
     - burst reserved
     - 0 (uses the reserved room)
   * - Summary committed
     - record pending and level at most 1,019
     - +5
   * - Word accepted by the sink
     - ``o_tvalid`` and ``i_tready``
     - -1

With an empty FIFO and the sink stalled, a burst delivers 1,019 data words, or
8,152 DBPSK or 4,076 DQPSK symbols, and the rest of its data is dropped (test
``out_overflow``, ``make test K=out_overflow``).

Because at most one word leaves per cycle, a pending summary always takes the
first free report room, in the cycle the level falls to 1,019. A burst that
opens while a record is pending therefore never finds room for itself and is
lost too. If it opens in the cycle the summary is committed, it starts a new
record.

Lost bursts and summaries
-------------------------

The record holds the first lost sequence number and a 32-bit count. A
summary is committed whenever a record is pending, 5 words of room are free
and no reserved burst is running. This can happen while a lost burst is still
sending symbols. The summary is written as one RAM word with the count in bits
63:32 and the sequence number in bits 31:0. The read side expands it to the 5
report words of the interface specification (status 3, truncation code 4).
Several summaries can wait in the FIFO at once when the sink is slow.

Descriptor FIFO
---------------

A descriptor is pushed when a frame's data words are complete (the symbol with
``last``, or the first report word) and for every summary. It is popped when
the read side fetches the frame's last word.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``summary``
     - 1
     - The frame is a lost-burst summary
   * - ``words``
     - 10
     - Data words of the frame, 0 to 1,019
   * - ``fill``
     - 3
     - Filled bytes of the last data word minus 1

Every frame in the FIFO except the one being read still holds at least its 5
report words, and the one being read holds at least one word. The FIFO
therefore never holds more than 1 + (1,024 - 1) / 5 = 205 descriptors (integer
division). The head entry is a register, so the FIFO has 204 entries in the
array plus the head, 2,870 flops of storage. Test ``out_desc_full`` fills the FIFO
with report-only frames and a summary and reaches all 205.

While the descriptor of the frame being read has not been pushed yet, every
readable word is a data word with ``TKEEP`` 0xFF, because the last data word
of a frame only becomes readable after its descriptor.

Read side and stream
--------------------

The read side fetches one word per cycle from the RAM into a read stage and
from there into the two-entry output buffer. It fetches while the buffer and
the read stage together hold at most one word, or while the sink takes a word
in the same cycle. This hides the one-cycle read latency, so the stream carries
one word per cycle while the sink is ready (test ``out_throughput``).

With an empty FIFO and a ready sink, a word is offered on the stream 4 cycles
after the cycle that presents its closing input (the symbol that fills or ends
the word, or the report word). Test ``out_latency`` measures this figure
(``make test K=out_latency``).

The stream outputs hold their values while ``o_tvalid`` is high and
``i_tready`` is low. Reset clears the output buffer, so ``o_tvalid``,
``o_tdata``, ``o_tkeep``, ``o_tlast`` and ``o_tuser`` are 0 from the first
clock edge in reset. The unit accepts ``i_open`` in the first cycle after
reset.

Status and events
-----------------

``o_status`` shows the inputs up to the previous cycle. ``snf_burst`` reads it
when it builds the report.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``reserved``
     - The current burst holds report room. High from the cycle after a
       successful reservation until its last report word has been taken.
   * - ``overflow``
     - A data word of the current burst was dropped. Held until the next
       ``i_open``.
   * - ``delivered``
     - Symbols of the current burst placed in FIFO words. Held until the next
       ``i_open``.

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses
   * - ``symbol``
     - once for every delivered symbol
   * - ``dropped_word``
     - once for every dropped data word, counted at the value that would have
       opened it
   * - ``overflow``
     - with the first dropped word of a burst
   * - ``lost_burst``
     - once for every burst that cannot reserve report room

Verification
------------

The testbench ``dv/unit/tb_out.sv`` keeps its own model of the room rules and
of the packing. It predicts every stream word, compares ``o_status`` and
``o_event`` in every cycle, and checks at the end that every sequence number
appears in a report or a summary. The tests are listed in
``dv/unit/out.tests``.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``out_dbpsk``, ``out_dqpsk``, ``out_mixed``
     - Random bursts with gaps, truncated and unique-word-miss bursts, random
       backpressure
   * - ``out_full_rate``
     - Symbols and report words in every cycle, next burst at once
   * - ``out_keep``
     - Every symbol count that leaves each ``TKEEP`` value, complete and
       truncated
   * - ``out_overflow``
     - Sink stalled until the FIFO fills, DBPSK and DQPSK, then released
   * - ``out_lost``
     - Six bursts lost behind a full FIFO, then released
   * - ``out_lost_edge``
     - Bursts opened at the exact level limits and in the cycle of a summary
   * - ``out_lost_slow``
     - A slow sink with many lost bursts and several summaries waiting
   * - ``out_desc_full``
     - Report-only frames filling the FIFO, all 205 descriptors in use
   * - ``out_reset``
     - Reset in the middle of a burst with a word offered, burst opened in
       the first cycle after reset
   * - ``out_throughput``
     - Full FIFO released to a ready sink, one word per cycle
   * - ``out_latency``
     - Symbol-to-stream and report-to-stream latency
