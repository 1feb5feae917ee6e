Design description
==================

Sunfish-DSSS is one receive channel for burst-mode direct-sequence spread
spectrum with differential BPSK or QPSK. It keeps the architecture of the
receiver described in "A Reconfigurable 100 Mchip/s Spread Spectrum Receiver"
(sections 2 and 3): asynchronous feed-forward timing at two samples per chip,
a parallel correlator feeding a multi-dwell verification tree, early-late
tracking on accumulate-and-dump correlators, symbol timing for any number of
chips per symbol, CORDIC differential detection and an AFC that multiplies the
phase by four and averages it exponentially. Its sizes and arithmetic are new.
The correlator is 1,024 chips long with a 16-bin Doppler FFT, the interpolator
is a cubic Farrow at 1/64 chip, despreading is fully complex, and four rake
fingers are combined by differential maximal-ratio combining.

Block diagram
-------------

.. code-block:: text

   samples ──► snf_frontend ──┬──► snf_interp ──► snf_finger x4 ──► snf_symbol ──► snf_burst ──► snf_out ──► AXI4-Stream
   (12-bit I/Q) DC, AGC, NCO, │    history,        E/P/L corr,       despread,       UW, length,    FIFO
                33-tap RRC    │    Farrow x12,     DLL, lock         MRC, CORDIC,    report
                    ▲         │    timing NCO x4       ▲             symbol timing
                    │         └──► snf_acq ◄──── snf_code (5 generators)
                    │              MF, FFT, RAM,       ▲
                    │              peaks               │
              snf_carrier ◄──── snf_dwell (search, verify, hand-off, lock, path search)
              FLL + AFC

   APB4 ◄──► snf_regs (shadow configuration, interrupts, statistics) ──► every unit

Clock, reset and rates
----------------------

The block runs on one clock at 533 MHz in the ASAP7 reference flow and has one
synchronous active-low reset. There is no clock crossing inside it. Samples
arrive at most once per cycle, so 250 Mcps at two samples per chip uses 94% of
the cycles. No unit on the sample path can stall, so the output FIFO is the
only place where data can be lost. Every unit accepts a sample in every cycle
while ``SLIP.RATE`` is 0 or positive. A negative ``SLIP.RATE`` needs one cycle
without a sample in every ``ACQ.WINDOW`` samples, which any chip rate up to
250 Mcps leaves on this clock (interface specification, Sample input).

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Quantity
     - Value
   * - Clock
     - 533 MHz, 1.876 ns
   * - Samples
     - at most one per cycle, 12-bit I and Q
   * - Chips per finger
     - at most one per cycle, nominally one per two samples
   * - Symbols
     - at least 4 chips, so at least 8 cycles apart at the highest rate
   * - Fine timing
     - 1/64 chip, which is 1/32 sample
   * - Timing NCO
     - 32 bits, 2^32 is one chip, nominal increment 2^31 per sample
   * - Carrier NCO
     - 32 bits, cycles per sample times 2^32
   * - Doppler bin
     - chip rate / 1,024, which is 2^21 in the carrier word

No pipeline stage holds more than one 16x16 multiply or one 32-bit add. Every
recurrence that must close in one cycle (NCO accumulators, accumulate-and-dump
correlators, the DC and AGC loops, the peak-list insertion, FIFO pointers)
holds at most one carry-propagate add.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Unit
     - Function
     - Storage
   * - ``snf_frontend``
     - DC removal, AGC with power estimate, carrier de-rotation, 33-tap RRC
     - coefficient registers, sine table
   * - ``snf_interp``
     - 8-sample history, 12 cubic Farrow interpolators, 4 timing NCOs
     - flops
   * - ``snf_code``
     - Gold pair or stored code, 5 generators, copy, slew and jump
     - 64 x 64 code memory
   * - ``snf_acq``
     - matched filter, FFT, accumulation, peak list, noise sum
     - 8 x 256 x 256 RAM, delay line
   * - ``snf_dwell``
     - channel state machine, dwell tree, hand-off, lock, path search
     - candidate and finger tables
   * - ``snf_finger``
     - E/P/L correlators, discriminator, DLL, lock detector
     - flops
   * - ``snf_carrier``
     - FLL pull-in, fourth-power AFC
     - flops
   * - ``snf_symbol``
     - symbol timing, despreading, deskew, MRC, CORDIC, soft decisions
     - deskew buffer
   * - ``snf_burst``
     - unique word, burst length, time stamp, SNR, report
     - flops
   * - ``snf_regs``
     - APB4 registers, shadow and active configuration, interrupts, counters
     - flops
   * - ``snf_out``
     - word packing, FIFO with report reservation, AXI4-Stream master
     - 1,024 x 64 RAM

``snf_top`` instantiates these units and nothing else. Types that cross unit
boundaries are in ``snf_pkg``. RAMs sit behind ``snf_ram_sp`` and
``snf_ram_1r1w``, which map arrays to the ASAP7 macros in synthesis and hold a
behavioural array in simulation.

Time base
---------

The frontend numbers its output samples from 0 after reset. Because it neither
drops nor adds samples, output sample n is the filtered version of input
sample n, centred on input sample n - 16 (the RRC delay). Every unit that needs
time uses this index. The acquisition result names its dwell start by index,
the hand-off arms a finger at an index, and the report's time stamp is derived
from the index of the main finger's chips.

Channel flow
------------

The channel leaves ``IDLE`` when you enable it and enters ``SEARCH``. Search
runs of K_1 dwells accumulate the matched-filter energy of every half-chip
offset in a window of N offsets and 16 Doppler bins. At the end of a run the
engine reports its eight strongest cells and the sum of all cells, and a cell
passes level 1 when its energy times the number of cells is at least T_1 times
that sum. Levels 2 to L verify every surviving candidate in one run each.
Candidates that fail drop out, and when none are left the search moves on to
its next round. The strongest candidate that passes level L is handed to
finger 0. Its code generator is jumped to the candidate's code phase, its
timing NCO is armed at the candidate's sample index, and the carrier NCO is
set to the search centre plus the candidate's bin. The channel is then in
``TRACK`` and the burst has started.

While tracking, the FLL pulls in the residual carrier offset for a programmed
number of prompt dumps and then holds. The symbol unit searches 16 symbol
timing hypotheses, and the burst unit looks for the unique word in each of
them. Once it is found, the symbol phase of every generator is set, the AFC
takes over the carrier, exactly the programmed number of data symbols are
delivered, and the report is written. Every burst end returns the channel to
``SEARCH`` after a fixed guard time. When every finger loses lock during a
burst, the channel enters ``REACQ``, the fingers coast, and the symbols in the
gap leave as erasures. If no path is found within the timeout the burst is
truncated.

Unit sections
-------------

.. toctree::
   :maxdepth: 1

   units/frontend
   units/interp
   units/code
   units/acq
   units/dwell
   units/finger
   units/carrier
   units/symbol
   units/burst
   units/regs
   units/out
