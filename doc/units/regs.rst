Registers
=========

``snf_regs`` is the APB4 slave. It holds the shadow configuration that
software writes, the active configuration that the units use, the immediate
controls, the interrupt registers and the statistics counters. The register
map and its rules are in the interface specification. This section adds what
the unit does inside.

APB responses
-------------

A write completes with no wait state. The error check and the write both use
the address and data of the access phase, so ``o_pslverr`` of a write is
combinational from the APB inputs. A read waits one cycle. In the first access
cycle the read value (or the error of an unmapped address) is captured in
flops, and in the second ``o_pready`` rises with ``o_prdata`` and ``o_pslverr``
driven from those flops. ``o_prdata`` is 0 outside that cycle. Because no path
runs from ``i_paddr`` to ``o_prdata``, the read multiplexer has a whole cycle
after the input budget.

Configuration sets
------------------

The shadow and active sets are both of type ``cfg_t``. Reset loads both with
the reset values. An update request runs the legality check on the shadow set
combinationally in the cycle of the write. When the set is legal it becomes
pending, and at the next boundary it is copied whole into the active set.
``o_cfg_update`` is high for one cycle, the cycle after the copy, so a unit
that keeps state derived from the configuration (the code generators, for
example) can reload it. A boundary is a pulse of ``dwell_event.boundary`` or
any cycle in which ``CTRL.ENABLE`` is 0.

Controls
--------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Signal
     - Behaviour
   * - ``ctrl.enable``
     - ``CTRL.ENABLE``, from the cycle after the write
   * - ``ctrl.agc_freeze``
     - ``CTRL.AGC_FREEZE``, from the cycle after the write
   * - ``ctrl.stats_clear``
     - high in the cycle of the ``UPDATE.STATS_CLEAR`` write
   * - ``ctrl.nudge_valid``
     - high for one cycle after a ``NUDGE`` write, with its finger and step
   * - ``code_write``
     - one 64-bit word, one cycle after the odd word of a pair is written. Its
       byte strobes are those of the odd word and of the even writes since the
       last pair.

Events
------

Each unit reports events as one-cycle pulses. The same pulse sets its
interrupt status bit and increments its counter.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Event
     - Interrupt
     - Counter
   * - ``dwell_event.handoff``
     - ``HANDOFF``
     - ``HANDOFFS``
   * - ``dwell_event.false_alarm``
     -
     - ``FALSE_ALARMS``
   * - ``dwell_event.lock_loss`` or ``reacq``
     - ``LOCK_LOSS``
     - ``LOCK_LOSSES``
   * - ``dwell_event.reacq``
     -
     - ``REACQS``
   * - ``burst_event.complete``
     - ``BURST_DONE``
     - ``BURSTS_DONE``
   * - ``burst_event.uw_miss``
     - ``UW_MISS``
     - ``UW_MISSES``
   * - ``burst_event.truncated`` or ``aborted``
     - ``TRUNCATED``
     - ``BURSTS_TRUNC``
   * - ``out_event.symbol``
     -
     - ``SYMBOLS``
   * - ``out_event.overflow``
     - ``OVERFLOW``
     -
   * - ``out_event.dropped_word``
     -
     - ``DROPPED_WORDS``
   * - ``out_event.lost_burst``
     - ``LOST_BURST``
     - ``LOST_BURSTS``
   * - refused update request
     - ``CFG_ERROR``
     -
