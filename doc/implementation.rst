Implementation
==============

Sunfish-DSSS is implemented with the stock OpenROAD flow scripts (ORFS) on
the ASAP7 platform, at 533 MHz on the single clock ``i_clk``. The flow setup
is in ``syn/`` and is driven from the root ``Makefile``. You can run it for
``snf_top`` or for any unit, and the same configuration and constraints serve
both.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - File
     - Contents
   * - ``syn/config.mk``
     - ORFS design configuration, selected by the ``DESIGN`` variable
   * - ``syn/constraints.sdc``
     - clock and port constraints
   * - ``syn/report.tcl``
     - OpenROAD script that writes the timing, size and routing report
   * - ``syn/summary.py``
     - checks the report and prints the summary

The flow needs ``FLOW_HOME`` to point at the ORFS ``flow`` folder, with Yosys
and OpenROAD installed where ORFS expects them. The Makefile gives it a
default that you can override from the environment.

Running synthesis
-----------------

``make synth`` synthesizes ``snf_top``. To synthesize one unit instead, name
its module:

.. code-block:: text

   make synth DESIGN=snf_code
   make synth-units

``make synth-units`` runs ``make synth`` for every unit listed in
``SYN_UNITS`` in the Makefile, carries on past a unit that fails and fails at
the end if any did.

Every run starts from a clean synthesis, so a change in any source file is
always picked up. The target runs the ORFS ``synth`` step, then
``syn/report.tcl`` in OpenROAD on the synthesized database, then
``syn/summary.py``, which prints setup WNS and TNS at the WC corner, the cell
count, the area and the five worst endpoints. The target fails when the flow
fails, when the report is missing a section or a value, or when a line of it
cannot be parsed. A negative slack does not fail the target. It is printed as
``VIOLATED``, and the path must then be fixed in the RTL.

The post-synthesis timing is measured with an ideal clock and without wire
parasitics, so it is optimistic. Use it to find paths with too much logic,
not as a sign-off figure.

Everything a run writes stays under ``build/syn/<design>/``.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - File
     - Contents
   * - ``synth_report.txt``
     - worst slack and TNS, five worst endpoints, cell count and area
   * - ``synth_paths.txt``
     - the five worst setup paths in full
   * - ``synth.log``, ``synth_report.log``
     - output of the flow and of the report step
   * - ``logs/``, ``reports/``, ``results/``, ``objects/``
     - the ORFS work folders (``results/asap7/<design>/base/1_2_yosys.v``
       is the netlist)

Sources
~~~~~~~

``snf_top`` is read from ``rtl/snf.f``. A unit is read from
``rtl/snf_pkg.sv``, the two RAM wrappers and ``rtl/<unit>.sv``, and slang
finds the submodules it instantiates in ``rtl/`` by file name (the ``-y``
option). A unit therefore synthesizes as soon as its own files compile, even
while other units do not. Before you synthesize a new unit, check that it
compiles with the same files:

.. code-block:: text

   slang --top snf_code -y rtl rtl/snf_pkg.sv rtl/snf_ram_sp.sv rtl/snf_ram_1r1w.sv rtl/snf_code.sv

Synthesis uses the slang frontend, which defines ``SYNTHESIS``, so the RAM
wrappers take their macro branches. The design is flattened.
``SYNTH_MEMORY_MAX_BITS`` is 16,384 bits, just above the 2,048 x 8 delay line
of the matched filter. That line and the 512 x 15 quarter-wave sine table are
built from flops and logic by design, and every RAM goes through a wrapper. An
array larger than the limit that is not behind a wrapper stops synthesis.

Two settings keep carry chains fast. ``ADDER_MAP_FILE`` is empty, so adders
are built from the carry-lookahead map and mapped by ABC. The platform's own
adder map places ``HAxp5`` and ``FAx1`` cells directly, bypassing the
``DONT_USE`` list. ``SYNTH_ARGS`` is ``-noabc``, which skips Yosys's generic
ABC pass and leaves all mapping to the Liberty-aware ABC run. The table shows
the effect on ``snf_finger_loop``, the DLL filter of a finger, which holds
32-bit adds. With the platform adder map and the generic pass together, the
add into ``freq_r`` became a ripple chain of half and full adders. The other
three combinations are within 100 ps of each other on this module.

.. list-table::
   :header-rows: 1
   :widths: 62 18 20

   * - Measured by
     - Worst slack (ps)
     - Adder cells in the netlist
   * - ``make synth DESIGN=snf_finger_loop``
     - +779.7
     - 0
   * - ``make synth DESIGN=snf_finger_loop SYNTH_ARGS=``
     - +809.0
     - 0
   * - ``make synth DESIGN=snf_finger_loop ADDER_MAP_FILE=$FLOW_HOME/platforms/asap7/yoSys/cells_adders_R.v``
     - +875.1
     - 66
   * - ``make synth DESIGN=snf_finger_loop SYNTH_ARGS= ADDER_MAP_FILE=$FLOW_HOME/platforms/asap7/yoSys/cells_adders_R.v``
     - +297.6
     - 143

The adder cells are the ``HAxp5`` and ``FAx1`` instances in the netlist that
each run wrote. Variables given on the ``make`` command line reach the flow,
which is how the rows above override the configuration.

Running place and route
-----------------------

``make pnr DESIGN=<unit>`` runs ``make synth`` and then the rest of the flow
(floorplan, placement, clock tree, routing, and the final report). It then
prints setup and hold WNS and TNS at both corners, the die size and
utilization, the number of routed nets against the nets that need a route,
and the router's DRC violation count. Utilization is the area of the cells
and macros over the core area, without fill, decap and tap cells. The
slack comes from OpenSTA on the parasitics that OpenRCX extracted from the
routed design, with the propagated clock. The DRC count is the detailed
router's (``reports/.../5_route_drc.rpt``), not a KLayout run on the GDS.
``make pnr`` fails when a section of the report is missing, when a net is left
unrouted, when the router reports a DRC violation, when setup or hold slack
is negative at either corner, or when a check times no path at a corner
(OpenSTA then reports an unbounded slack).

Run it unit by unit. Memory and run time grow quickly with size. The
10,000-cell ``snf_carrier`` peaked at 5.2 GB in detailed routing and took over
two hours on two cores of a shared machine. A unit above 40,000 cells is split,
and its submodules are laid out one at a time (see Layout). The whole top is
far too large for a layout, and ``make pnr`` is not part of CI.

The floorplan is sized from ``CORE_UTILIZATION`` (percent, macros included)
and the platform's placement density of 0.60. Macros are placed by the flow
with a 2 um halo. Utilization is 40 except for the units with thousands of
ports, because their pins go on the die edge.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Unit
     - Ports
     - Utilization
     - Reason
   * - ``snf_regs``
     - 2,157
     - 20
     - at 40 the ports took 72% of the 2,984 pin slots
   * - ``snf_dwell``
     - 3,021
     - 25
     - at 40 the ports took 72% of the 4,176 pin slots
   * - every other unit
     -
     - 40
     -

The pins are placed on M4 and M5, two tracks apart. Halving the utilization
lengthens the die edge, and so the number of pin slots, by 41%.

.. list-table::
   :header-rows: 1
   :widths: 42 58

   * - File
     - Contents
   * - ``pnr_report.txt``
     - slack per corner and check, cell count, area, die size,
       utilization, routed nets, DRC count
   * - ``pnr_paths.txt``
     - the five worst setup paths at WC in full
   * - ``pnr.log``, ``pnr_report.log``
     - output of the flow and of the report step

Testing the netlist
-------------------

``make netlist`` simulates the netlist that ``make synth`` wrote for
``snf_top`` (``build/syn/snf_top/results/asap7/snf_top/base/1_2_yosys.v``).
Give another netlist with ``NETLIST=<file>``. The target is not part of CI,
because it needs the whole-top synthesis first.

The bench ``dv/netlist/tb_netlist.sv`` runs in Icarus with the platform's RVT
cell models, ``empty.v`` and the project's RAM macro models
(``dv/unit/snf_asap7_macro_models.sv``). Icarus is four-state, so every flop
starts as X. The bench drives every input to a known value, holds ``i_rst_n``
low for 4 cycles and checks that ``o_pready``, ``o_pslverr``, ``o_tvalid``,
``o_tlast``, ``o_tuser`` and ``o_irq`` are 0 or 1 in reset and in each of the
32 idle cycles after it, with ``PREADY`` low in reset. It then reads ``ID``,
writes and reads back ``IRQ_ENABLE``, reads ``IRQ_STATUS`` and checks the
``PSLVERR`` answers to an unmapped address and to a write to ``ID``. It
prints ``TEST PASSED`` only when every check holds.

``make netlist`` passed on the ``snf_top`` netlists of commits ``a92abdc``
and ``92c5e7f``: 82 checks and 0 errors in Icarus each time, with every
control output known in reset and after it. Icarus takes about 3 minutes and
10 GB of memory to compile the netlist (154 s on ``92c5e7f``) and about 3
minutes to run it (159 s).

``python3 dv/netlist/run.py --top-test <test>`` also builds ``tb_top`` on the
netlist in Verilator and runs one test of ``dv/top/top.tests``. Add
``--top-only`` to leave out the Icarus step. Verilator cannot build the whole
top with one module instance per cell within the memory of a shared machine
(it passed 7.8 GB within 3 minutes and was stopped), so
``dv/netlist/flatten_cells.py`` first writes the netlist again with each cell
instance replaced by its logic. A combinational cell becomes one continuous
assignment built from the gate primitives of the platform's RVT model, and each
flop (``DFFHQx4`` and ``DFFHQNx1`` to ``DFFHQNx3``) becomes a clocked assignment
of D or its inverse. Nets, ports and the RAM macro instances are unchanged, and
the macros use the project's models. Verilator's random initial values stand
in for X. A cell type that the script does not know stays an instance and
stops the build.

``flatten_cells.py --check <top>`` proves the flat form equivalent to the
netlist with the cell models in Yosys (``equiv_make``, ``equiv_simple``,
``equiv_induct``). On the ``snf_regs`` netlist of ``make synth`` it proved all
2,667 equivalence points (2,659 flops and the outputs) in 4 minutes. The proof
was not run on the whole top, and the script has only been run on netlists
with a single module.

The top tests ran on the ``a92abdc`` netlist with the bench of this
revision. ``top_apb_errors`` passed with 201 checks, and
``top_dqpsk_sf16_ppm`` (two DQPSK bursts at SF 16, 100 ppm and 6 dB chip SNR,
168,055 cycles) passed with 1,307 checks and no bit error in 800 bits. The
steps took the following time and memory on two cores of the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Step
     - Time
     - Peak memory
   * - ``flatten_cells.py`` (866,525 cells, 119,468 flops)
     - 18 s
     - under 0.1 GB
   * - Verilator (C++ written, 541 files)
     - 15 minutes
     - 6.5 GB
   * - C++ compile at ``-O0``, two jobs
     - about 38 minutes (545 objects)
     - under 1 GB for each job
   * - ``top_apb_errors``
     - 10 s
     - under 0.1 GB
   * - ``top_dqpsk_sf16_ppm``
     - 36 minutes (18 minutes of CPU time)
     - under 0.1 GB

The runner compiles at ``-O0``, because at the default ``-Os`` each of the
271 files of the evaluation code took about 2 minutes, several hours in all.
The runner allows 8 hours for each build step and 4 hours for the run.

To check the flow on a small netlist, ``--unit <unit>`` puts the netlist of
one unit in place of its RTL and builds ``tb_top`` with the RTL of every other
unit. The ``snf_regs`` netlist of ``make synth``, which holds the registered
APB read data, was run this way:

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Command
     - Result
     - Build and run
   * - ``python3 dv/netlist/run.py --netlist <snf_regs netlist>
       --top-test top_dqpsk_sf16_ppm --top-only --unit snf_regs``
     - PASS, 1,307 checks, 0 failed
     - 26 s Verilator, 5.5 minutes compile, 8 s run, 0.74 GB peak
   * - the same build, ``top_apb_errors``
     - PASS, 201 checks, 0 failed
     - under 1 s run

This shows that the flat form of a real netlist builds and runs in
``tb_top``, and that the gate-level ``snf_regs``, with its read wait state,
works with the APB host of ``tb_top``. It is not a test of the whole-top
netlist.

The ``92c5e7f`` netlist, which holds the DC and APB read changes, has passed
only the Icarus bench. The top tests were not run on it. To run them, use::

    make netlist NETLIST=<netlist>
    python3 dv/netlist/run.py --netlist <netlist> --top-test top_dqpsk_sf16_ppm --top-only

one after the other, because the Icarus compile alone needs about 10 GB.

Constraints
-----------

``syn/constraints.sdc`` holds one clock and the port delays. There are no
timing exceptions.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Constraint
     - Value
     - Applies to
   * - Clock period
     - 1,876 ps
     - ``i_clk``
   * - Input delay, max
     - 375.2 ps
     - every input except ``i_clk``, including ``i_rst_n``
   * - Input delay, min
     - 30 ps
     - every input except ``i_clk``, including ``i_rst_n``
   * - Output delay, max
     - 375.2 ps
     - every output
   * - Output delay, min
     - -10 ps
     - every output

Every port delay is counted from the clock at the clock pin of one flop of
the block (the first that OpenSTA lists), not from the clock port. The logic
on the other side of a port is clocked from the same tree, so its flops see
the same insertion delay as the flops inside the block. Before clock tree
synthesis the clock is ideal and the reference is the clock edge itself.
After it, the flow propagates the clock and the reference carries the
insertion delay at each corner, so a hold check at a port compares two flops
of the same tree as a check inside the block does.

The maximum delays give the logic outside the block 20% of the period at each
end, so a path from an input straight to an output has 60% of the period. The
minimum input delay is the fastest clock-to-Q of a flop in the FF library
(32 ps for ``DFFHQNx1``, taken as 30 ps), which stands for a neighbour flop
with no logic after it. The minimum output delay of -10 ps asks every output
to hold for a neighbour flop's hold time at BC (9.8 ps on the ``DFFHQx4``
flops of ``snf_farrow``). The reset is synchronous, so it is timed as data
like any other input.

The first layouts used minimum delays of 0 counted from the ideal clock. At a
flop loaded from an input, the hold check then carried the whole insertion
delay of the tree (about 100 ps at BC in ``snf_farrow``), and ``snf_dwell`` ran out of hold
buffers in clock tree synthesis (see Layout). ASAP7 times are in
picoseconds, and so are all the values above.

Corners
-------

.. list-table::
   :header-rows: 1
   :widths: 15 35 50

   * - Corner
     - Libraries
     - Use
   * - WC
     - SS, 0.63 V, 100 C
     - mapping in synthesis, setup in every report, placement and routing
       optimization
   * - BC
     - FF, 0.77 V, 25 C
     - setup and hold in the ``make pnr`` report

Both corners use the RVT standard cells. The RAM macros have a single
characterization (0.7 V, 25 C), which is used at both corners, so paths into
and out of a macro are less accurate than paths between flops. OpenSTA also
warns (STA-1111) that some timing arcs of the FF ``HAxp5``, ``XOR2`` and
``XNOR2`` cells do not match their SS versions, so BC figures through those
cells are less reliable than the WC ones.

RAM macros
----------

The RAM wrappers ``snf_ram_sp`` and ``snf_ram_1r1w`` instantiate these ASAP7
macros under ``SYNTHESIS``. The flow reads their LEF and Liberty files from
``$(FLOW_HOME)/platforms/asap7`` for every design, whether or not it uses
them.

.. list-table::
   :header-rows: 1
   :widths: 25 20 25 30

   * - Macro
     - Size (um)
     - Used by
     - Memory
   * - ``fakeram7_256x256``
     - 33.25 x 84.0
     - ``snf_acq``
     - acquisition accumulator
   * - ``fakeregfile_128x64``
     - 8.36 x 33.6
     - ``snf_out``, ``snf_symbol``
     - output FIFO in banks of 128 words, symbol unit buffers
   * - ``fakeregfile_64x64``
     - 8.36 x 28.0
     - ``snf_code``
     - stored code

These macros have no layout in the platform, so the flow is told to accept
empty GDS cells for them (``GDS_ALLOW_EMPTY = fake.*``).

Results
-------

Every figure below is post-synthesis setup timing at the WC corner, with the
ideal clock and no wire parasitics. Positive slack is shown with a sign, and
WNS is 0 when the worst slack is positive. Each row is one
``make synth DESIGN=<unit>`` run on the RTL of the commit named. The runs
behind the rows of commits ``0f14102`` and ``01d3f9a`` did not record their
own commit, so those rows name the commit that first recorded the figure, and
the RTL is that of the commit or an earlier one. A unit with two rows was
synthesized again after a change, and the later row is the current figure.

.. list-table::
   :header-rows: 1
   :widths: 24 7 8 10 10 7 10 10 14

   * - Unit
     - WNS (ps)
     - TNS (ps)
     - Worst slack (ps)
     - Cells
     - Macros
     - Cell area (um2)
     - Macro area (um2)
     - RTL
   * - ``snf_frontend``
     - 0
     - 0
     - +193.8
     - 78,005
     - 0
     - not recorded
     - 0
     - ``01d3f9a``
   * - ``snf_frontend``
     - 0
     - 0
     - +187.9
     - 76,670
     - 0
     - 10,059.3
     - 0
     - ``b9ed055``
   * - ``snf_frontend``
     - 0
     - 0
     - +227.4
     - 78,406
     - 0
     - 10,235.1
     - 0
     - ``af66b71``
   * - ``snf_frontend``
     - 0
     - 0
     - +286.6
     - 79,157
     - 0
     - 10,296.7
     - 0
     - ``ed88ce1``
   * - ``snf_frontend``
     - 0
     - 0
     - +394.2
     - 83,457
     - 0
     - 10,832.9
     - 0
     - ``9c22fe9``
   * - ``snf_interp``
     - 0
     - 0
     - +43.3
     - 122,635
     - 0
     - 16,910.9
     - 0
     - ``0f14102``
   * - ``snf_interp``
     - 0
     - 0
     - +96.6
     - 123,400
     - 0
     - 16,971.6
     - 0
     - ``5c7e1cd``
   * - ``snf_interp``
     - 0
     - 0
     - +176.0
     - 125,016
     - 0
     - 17,188.4
     - 0
     - ``c2a12fc``
   * - ``snf_interp``
     - 0
     - 0
     - +357.3
     - 125,767
     - 0
     - 17,303.6
     - 0
     - ``df96d93``
   * - ``snf_interp``
     - 0
     - 0
     - +431.3
     - 126,365
     - 0
     - 17,361.9
     - 0
     - ``215dff0``
   * - ``snf_code``
     - 0
     - 0
     - +272.9
     - 40,357
     - 1
     - 4,769.2
     - 234.1
     - ``0f14102``
   * - ``snf_code``
     - 0
     - 0
     - +289.8
     - 40,867
     - 1
     - 4,883.1
     - 234.1
     - ``ed88ce1``
   * - ``snf_code``
     - 0
     - 0
     - +359.7
     - 45,178
     - 1
     - 5,438.8
     - 234.1
     - ``5f75260``
   * - ``snf_acq``
     - 0
     - 0
     - +272.0
     - 323,094
     - 8
     - not recorded
     - not recorded
     - ``01d3f9a``
   * - ``snf_dwell``
     - 0
     - 0
     - +118.5
     - 18,731
     - 0
     - 2,510.5
     - 0
     - ``0f14102``
   * - ``snf_dwell``
     - 0
     - 0
     - +18.5
     - 31,687
     - 0
     - not recorded
     - 0
     - ``ddb7f87``
   * - ``snf_dwell``
     - 0
     - 0
     - +23.0
     - 41,680
     - 0
     - 5,533.8
     - 0
     - ``af66b71``
   * - ``snf_dwell``
     - 0
     - 0
     - +72.4
     - 48,193
     - 0
     - 6,411.3
     - 0
     - ``8bac9b2``
   * - ``snf_finger``
     - 0
     - 0
     - +163.3
     - 33,786
     - 0
     - 4,238.7
     - 0
     - ``0f14102``
   * - ``snf_finger``
     - 0
     - 0
     - +166.1
     - 42,550
     - 0
     - 5,360.2
     - 0
     - ``abfdc30``
   * - ``snf_finger``
     - 0
     - 0
     - +209.1
     - 47,410
     - 0
     - 6,048.9
     - 0
     - ``f2f217c``
   * - ``snf_finger``
     - 0
     - 0
     - +155.4
     - 47,510
     - 0
     - 6,084.2
     - 0
     - ``b3a5737``
   * - ``snf_carrier``
     - 0
     - 0
     - +381.4
     - 8,724
     - 0
     - 1,092.9
     - 0
     - ``0f14102``
   * - ``snf_symbol``
     - -28.2
     - -55.0
     - -28.2
     - 186,145
     - 2
     - 24,954.1
     - 561.8
     - ``0f14102``
   * - ``snf_symbol``
     - 0
     - 0
     - +129.0
     - not recorded
     - 2
     - not recorded
     - not recorded
     - ``78bc62a``
   * - ``snf_symbol``
     - -86.4
     - not recorded
     - -86.4
     - 341,746
     - 6
     - not recorded
     - not recorded
     - ``f230825``
   * - ``snf_symbol``
     - 0
     - 0
     - +60.8
     - 437,846
     - 12
     - 57,950.4
     - 3,370.8
     - ``af66b71``
   * - ``snf_symbol``
     - 0
     - 0
     - +39.9
     - 445,882
     - 12
     - 59,664.6
     - 3,370.8
     - ``6c47ae1``
   * - ``snf_symbol``
     - 0
     - 0
     - +35.7
     - 438,949
     - 12
     - 59,203.4
     - 3,370.8
     - ``215dff0``
   * - ``snf_symbol_hyp``
     - 0
     - 0
     - +162.3
     - 175,058
     - 8
     - 23,900.0
     - 2,247.2
     - ``57d63af``
   * - ``snf_symbol_hyp``
     - -104.7
     - -4,105.3
     - -104.7
     - 180,878
     - 8
     - 24,626.6
     - 2,247.2
     - ``402635f``
   * - ``snf_symbol_hyp``
     - 0
     - 0
     - +142.3
     - 180,616
     - 8
     - 24,593.1
     - 2,247.2
     - ``296ef4a``
   * - ``snf_symbol_hyp``
     - 0
     - 0
     - +164.2
     - 181,187
     - 8
     - 24,715.8
     - 2,247.2
     - ``d8bd3c2``
   * - ``snf_symbol_hyp``
     - 0
     - 0
     - +130.3
     - 186,745
     - 8
     - 25,452.2
     - 2,247.2
     - ``8ec6ab6``
   * - ``snf_symbol_weight``
     - 0
     - 0
     - +188.1
     - 22,710
     - 0
     - 2,774.2
     - 0
     - ``ff5021f``
   * - ``snf_symbol_weight``
     - 0
     - 0
     - +351.1
     - 23,809
     - 0
     - 2,894.5
     - 0
     - ``df96d93``
   * - ``snf_symbol_deskew``
     - 0
     - 0
     - +15.7
     - 100,217
     - 0
     - 13,509.1
     - 0
     - ``7b09573``
   * - ``snf_symbol_deskew``
     - 0
     - 0
     - +71.5
     - 108,668
     - 0
     - 15,196.2
     - 0
     - ``5e107e5``
   * - ``snf_burst``
     - 0
     - 0
     - +424.3
     - 93,527
     - 0
     - 13,101.7
     - 0
     - ``0f14102``
   * - ``snf_burst``
     - 0
     - 0
     - +397.1
     - 99,228
     - 0
     - 13,875.1
     - 0
     - ``af66b71``
   * - ``snf_burst``
     - 0
     - 0
     - +352.4
     - 101,361
     - 0
     - 13,845.1
     - 0
     - ``df96d93``
   * - ``snf_regs``
     - 0
     - 0
     - +492.2
     - 13,760
     - 0
     - 2,016.3
     - 0
     - ``0f14102``
   * - ``snf_regs``
     - 0
     - 0
     - +511.9
     - 13,628
     - 0
     - 2,010.2
     - 0
     - ``b9ed055``
   * - ``snf_out``
     - 0
     - 0
     - +974.9
     - 19,538
     - 8
     - 2,663.1
     - 2,247.2
     - ``0f14102``

Commit ``b9ed055`` made the DC shift a one-hot select and registered the APB
read data. In ``snf_frontend`` the five worst endpoints are then in the RRC
adder tree (+187.9 ps to +227.2 ps), so the DC loop has at least +227.2 ps.
In ``snf_regs`` the read data flops are not among the five worst endpoints
(+511.9 ps to +840.2 ps). The ``snf_symbol`` run of commit ``78bc62a`` holds
the fine timing search, and its worst endpoints are on the winner's buffer
read path in ``snf_symbol_hyp``. The combining weights were synthesized on
their own (``make synth DESIGN=snf_symbol_weight``) after the finger drop was
added, and their worst endpoint is the drop register, after the largest SINR
of the four fingers and the subtraction. The ``snf_dwell`` run of commit ``ddb7f87``
has its worst slack on ``u_detect.product_r``, the path that misses setup in
its layout (see Layout). The acquisition and carrier units have changed
since their rows were measured and were not synthesized again.

The two later ``snf_interp`` rows use the current constraints, with a driving
cell on every input and a load on every output. On commit ``5c7e1cd`` the five
worst endpoints are ``hold_step_r`` of finger 2 (+96.6 ps to +124.2 ps),
reached from ``i_nco`` through the 33-bit merge add, the saturation compares
on its sum and the load multiplexer, about 1.4 ns of logic after the input
budget. Commit ``c2a12fc`` registers each step before it joins the hold and
decides the saturation from the operands (see the interpolator guide). No
register of the step queue is then among the five worst endpoints, which lie
in the Farrow multipliers and in the phase sum after ``slot_valid_r`` (+176.0
ps to +220.8 ps).

On commit ``f230825`` ``snf_symbol`` missed by 86.4 ps at ``pending_r`` of
the timing loop, from the configuration input, and the path was not traced.
The configuration reaches ``pending_r`` through ``stl_limit``, one gate before
the step decision, and through ``stl_shift``, which went through a 5-bit add,
a 32-bit barrel shift of each sum and a 32-bit compare with the noise before
the decision and the 8-bit update of the step queue. Commit ``af66b71`` gives each of the 16 values of ``stl_shift`` its own
compare on the registered sums, so the input only selects a result, and forms
the three possible queue values before the decision picks one. The behaviour
is unchanged, and an ``eqy`` run proved the module equivalent to the one
before. On that commit ``pending_r`` has +141.6 ps, the worst endpoint of the
loop is ``earlier_kept_r`` at +84.8 ps (from ``count_r`` through the shift
and a compare), and the five worst endpoints of the unit are in
``snf_symbol_hyp`` (+60.8 ps to +75.6 ps). The six product buffers add six
``fakeregfile_128x64`` macros, 12 in all.

``snf_frontend`` on commit ``af66b71`` has its worst endpoints in the RRC
adder tree (+227.4 ps). The DC loop's worst endpoint there is ``csa_a[27]``
at +390.2 ps, with the data arriving at 1,467 ps from ``dc_select_r``. The
same RTL synthesized on its own (``make synth DESIGN=snf_frontend_dc``, 2,088
cells) closes the loop in 787 ps. The loop holds the AND-OR select, one 3:2
compressor and one 28-bit add in both runs, and only the mapping differs.
Inside the unit ABC builds part of the add as a chain of majority cells,
which fits its area recovery letting a path grow toward the delay of the
design's longest path. A lower ABC delay target does not change this:
``make synth DESIGN=snf_frontend`` with ``ABC_CLOCK_PERIOD_IN_PS=1500`` gave
the same cell count and the same five worst endpoints. Keeping the DC module
as its own hierarchy does change it: with
``SYNTH_KEEP_MODULES='snf_frontend_dc$snf_frontend.u_dc'`` (the module name
that slang gives the instance) the loop closes in 835 ps inside the unit
(+1,033.1 ps), and the unit has +286.6 ps with 79,157 cells. The setting is
not in ``syn/config.mk``, and it was not tried on the whole top. The -78.4 ps
of the whole top on ``csa_a`` is therefore taken to come from the mapping in a
design whose longest path lies elsewhere, not from the depth of the loop, and
the DC RTL was not changed. Since commit ``e3f3b40`` the setting is in
``syn/config.mk`` for both ``snf_frontend`` and the whole top. The whole-top
run on that commit no longer has the DC loop among its worst endpoints (see
Whole top).

``snf_dwell`` on commit ``af66b71`` holds the growth rule. Its worst endpoint
is ``o_main_finger`` at +23.0 ps, from ``i_finger_status`` through about 40
cells, followed by ``room_r`` of ``snf_dwell_aim`` from the configuration
(+87.2 ps).

``snf_finger`` on commit ``abfdc30`` holds ``snf_finger_power``. Its worst
endpoints are still in the lock detector, ``thresh_r`` after the
``lock_dwell`` multiply (+166.1 ps) and ``thresh_product_r`` (+207.6 ps).

The runs of commits ``f2f217c``, ``df96d93`` and ``8bac9b2`` follow the
register stages on the phase sum of the timing NCOs, the lock thresholds, the
sub-dump limit and the weight search, the DLL weight before symbol lock, the
fade check of the path search and the faster word verdict. The worst
endpoint of ``snf_interp`` is now in the Farrow multipliers (+357.3 ps), and
no timing-NCO register is among its five worst. ``snf_finger`` has its worst endpoint at the lock
detector's ``full_unit_r`` from the configuration (+209.1 ps), and
``snf_symbol_weight`` at its running means (+351.1 ps). The deskew buffer
was synthesized on its own (``make synth DESIGN=snf_symbol_deskew``) before
and after the agreement check. Both runs have their worst endpoint on the
symbol index of a finger event from the input port to the write of a column,
and in the later run the check's worst endpoint is its rail product
(+295.8 ps) and the combiner's pair sums are at +362.2 ps or more. ``snf_dwell`` was at
-35.5 ps on ``df96d93``, on ``o_main_finger`` through the take of the new flank
move, and is at +72.4 ps on ``8bac9b2``, where the take no longer waits on the
hand-over's compare.

The runs of commits ``6c47ae1``, ``b3a5737`` and ``215dff0`` bracket the
repairs of the worst whole-top paths of ``a8c4bfb`` (see Whole top). In
``snf_finger`` and ``snf_symbol`` the worst endpoints are input paths that the
repairs did not change, which moved by mapping alone: ``full_unit_r`` from the
configuration (+209.1 ps before, +155.4 ps after) and ``handover_index_r``
from ``i_main_finger`` (+39.9 ps and +35.7 ps). The repaired paths were read
from the same databases with OpenSTA. In ``snf_interp`` the Farrow
multipliers stay the worst endpoints (+431.3 ps), the new event registers
``ev_wrap_r`` and ``ev_sum_fine_r`` are at +460.3 ps and +467.4 ps, and
``phase_r`` at +454.1 ps. The interpolator files of ``6c47ae1`` are those of
``df96d93``, so it was not synthesized again before the change. In ``snf_finger`` the
two halves of the threshold products are at +421.9 ps or more and
``sub_thresh_r`` at +1,021.1 ps. In ``snf_symbol`` the worst ``want_next_r``
of ``6c47ae1`` is at +184.3 ps and the worst ``want_r`` of ``215dff0`` at
+170.5 ps. Both start at a flop that the netlist names only by number, whose
D input is ``source_sel`` of the product buffer of finger 0. Yosys had
inferred the tag array ``last_r`` of ``snf_symbol_hyp_finger`` as a memory,
merged ``o_source_last`` into its read port and so registered the read
address, and the four fingers' equal address registers were merged into one
flop that drives the 16-way select of every finger through its buffer tree
(3 buffers on the path of ``6c47ae1``, 18 on that of ``215dff0``). Commit ``57d63af`` declares the array packed. In
``make synth DESIGN=snf_symbol_hyp`` on that commit ``o_source_last`` is a
data register again, and the worst ``want_r`` is at +351.8 ps, from
``want_r`` itself through the lag subtract. The worst endpoint of that run is
``o_request_valid`` from ``uw_mode_r`` (+162.3 ps), an output path.
``snf_symbol`` was not synthesized again after ``57d63af``.

Commit ``402635f`` carries the unique-word decisions across a move of the
main finger, and ``make synth DESIGN=snf_symbol_hyp`` on it misses by 104.7 ps
on the request outputs to the CORDIC (``o_request_hyp`` and
``o_request_index`` from ``h5_hyp_r``). That path holds the 16-way select of
the next index of the hypothesis, the 20-bit gap subtract, the take compares,
the buffer tree of the take and the queue select, ahead of the output budget.
Commit ``296ef4a`` forms the gap a stage earlier from h4 and registers its
zero and sign flags, and the gap past an old-finger decision taken in the same
cycle is formed beside it and picked late. The ``o_hyp`` latency is
unchanged. On that commit the worst endpoints of the unit are the stage 4
products (``h4_ii_r`` from ``h3_prev_im_r``, +142.3 ps). Read from the same
database with OpenSTA, the request outputs have +385.1 ps (``o_request_valid``
from ``uw_mode_r``) and the new flag registers +348.4 ps (``h5_level_r`` from
``h4_hyp_r``). ``snf_symbol`` was not synthesized on either commit.

A ``(* keep *)`` on a variable reaches only its wire, and Yosys still merges
equal flops of the fingers into one. A ``(* keep *)`` on the ``always_ff``
block reaches the flops and keeps them apart. A Yosys run of four
``snf_finger_lock`` instances on shared configuration inputs (coarse
``synth -flatten`` and ``opt -full``, outside the ORFS flow) kept four
``full_unit_r`` registers with it and merged them into one without it.

``snf_burst`` on commit ``af66b71`` holds the 64-bit time stamp and its wrap
count. Its worst endpoints are ``erasures_r`` from the configuration
(+397.1 ps) and the stamp's ``first_time_r`` and ``mark_time_r`` from
``i_main_finger`` (+404.5 ps).

The worst paths of the ``0f14102`` runs start at input ports in every unit,
so each of them includes the 375.2 ps input budget. The full paths are in
``synth_paths.txt``.

.. list-table::
   :header-rows: 1
   :widths: 16 30 14 40

   * - Unit
     - Worst endpoint
     - Slack (ps)
     - Logic on the path
   * - ``snf_symbol``
     - ``u_hyp.o_first_index[19]``
     - -28.2
     - from ``i_cfg.sf``, the hypothesis offset select and compare, then
       three subtractions in series
   * - ``snf_interp``
     - ``g_finger[0].hold_step_r[26]``
     - +43.3
     - from ``i_nco``, a 33-bit add and its saturation compares, then the
       step select
   * - ``snf_dwell``
     - ``u_detect.product_r[30]``
     - +118.5
     - from a ``i_cfg.level`` threshold, the operand select and a 16 x 16
       multiply
   * - ``snf_finger``
     - ``u_lock.thresh_r[37]``
     - +163.3
     - from ``i_cfg.lock_dwell``, a 32-bit by 8-bit multiply

Layout
~~~~~~

A unit of up to 40,000 cells is laid out whole. The units have no size
parameters, because their widths and counts are constants of ``snf_pkg``, so a
unit above 40,000 cells cannot be laid out at a reduced size without an RTL
change. Such a unit is split instead, and its submodules are laid out one at a
time through ``make pnr DESIGN=<submodule>`` (for example ``snf_farrow``, one
of the twelve interpolators in ``snf_interp``). ``make pnr DESIGN=snf_finger_loop``
was run first, to check the target end to end.

Each row is one ``make pnr`` run on the RTL of the commit named. A unit gets
two attempts, and a unit that misses after both is listed with its best
figure. Slack is the worst slack in ps, positive when met. Utilization is the
figure of the report, or the floorplan's where the run stopped before it. The
run time is wall-clock time on two cores of a heavily shared machine. The
runs up to the first attempts at ``snf_regs``, ``snf_farrow`` and
``snf_dwell`` used the earlier port constraints, with minimum delays of 0
counted from the ideal clock (see Constraints). ``snf_finger_loop`` and
``snf_carrier`` have not been laid out again with the current ones.

.. list-table::
   :header-rows: 1
   :widths: 17 6 13 9 12 12 8 7 9 7

   * - Measured by
     - Attempt
     - Die (um), utilization
     - Cells
     - Setup WC / BC
     - Hold WC / BC
     - Unrouted nets
     - DRC
     - Verdict
     - RTL
   * - ``make pnr DESIGN=snf_finger_loop``
     - 1
     - not recorded
     - 1,843
     - +662.3 / +1,130.1
     - +11.5 / +6.7
     - 0 of 1,907
     - 0
     - closed
     - not recorded
   * - ``make pnr DESIGN=snf_carrier``
     - 1
     - not recorded
     - 9,995
     - +316.1 / +968.3
     - +51.1 / +14.7
     - 0 of 10,361
     - 0
     - closed
     - ``a92abdc``
   * - ``make pnr DESIGN=snf_farrow``
     - 1
     - 55.2 x 55.2, 40%
     - 7,887 after synthesis
     - not routed
     - not routed
     - not routed
     - 1,443 after the first iteration
     - stopped in detailed routing
     - ``a829c9f``
   * - ``make pnr DESIGN=snf_farrow``
     - 2
     - 55.2 x 55.2, 41.0%
     - 7,775
     - +535.1 / +1,254.9
     - +14.6 / +20.5
     - 0 of 7,822
     - 0
     - closed
     - ``92c5e7f``
   * - ``make pnr DESIGN=snf_regs``
     - 1
     - 73.1 x 73.1, 40%
     - 13,986 after synthesis
     - not routed
     - not routed
     - not routed
     - 5,212 after the first iteration
     - stopped in detailed routing
     - ``a829c9f``
   * - ``make pnr DESIGN=snf_regs``
     - 2
     - 102.3 x 102.3, 20% (floorplan)
     - 13,661 after synthesis
     - not routed
     - not routed
     - not routed
     - 1,808 at 70% of the first iteration
     - stopped in detailed routing
     - ``92c5e7f``
   * - ``make pnr DESIGN=snf_dwell``
     - 1
     - 101.7 x 101.7, 40%
     - 29,267 after synthesis
     - no violation at clock tree synthesis
     - -114.7 (both corners, after hold repair)
     - not routed
     - not routed
     - stopped in clock tree synthesis
     - ``a829c9f``
   * - ``make pnr DESIGN=snf_dwell``
     - 2
     - 25% (floorplan)
     - 32,083 after placement
     - -114.7 after global routing
     - no violation at clock tree synthesis
     - not routed
     - not routed
     - in detailed routing at this revision
     - ``ddb7f87``
   * - ``make pnr DESIGN=snf_out``
     - 1
     - 41% (design area 5,039 um2)
     - not recorded
     - +490.4 at WC after global routing
     - no violation at clock tree synthesis and global routing
     - not routed
     - not routed
     - in detailed routing at this revision
     - ``ab971f0``

The first attempt at ``snf_out`` was started with this revision, whole, with
its 8 RAM macros. After global routing it had no setup or hold violation (WC
setup slack +490.4 ps, TNS 0). Its detailed router left 1,996 violations 70%
through the first iteration and 5,680 at 10% of the second, at 6.8 GB, and it
was still running when this revision was made, so it has no final figure.
The second attempt, on commit ``455c098`` with the same ``snf_out`` RTL, gave
the same +490.4 ps of setup slack after global routing, and its detailed router
was 80% through the first iteration with 3,138 violations at 5.1 GB after
about 70 minutes, when this revision was made. ``snf_out`` therefore has no
layout after two attempts.

The ``snf_farrow`` run closed in 1 hour 14 minutes. Clock tree synthesis
found no hold violation, where the first attempt had needed 967 hold buffers
for 101 endpoints, and the unit ended with 7,775 cells against 8,742 after
clock tree synthesis in the first attempt. The detailed router left 1,442
violations after its first iteration, as many as in the first attempt
(1,443), then 83, 21 and 0 after the next three. It took 43 minutes and
peaked at 2.9 GB. The first attempt was therefore stopped while it was still
converging. ``snf_farrow`` has 128 ports in 2,236 pin slots, so it kept the
utilization of 40.

The second attempt at ``snf_regs`` was started after ``snf_farrow`` closed
and was stopped in its first detailed-routing iteration to free the machine,
so ``snf_regs`` has no layout after two attempts. It was the first run at a
utilization of 20, where the 2,157 ports take 51% of the 4,200 pin slots.
Clock tree synthesis found no hold violation, where the first attempt had
inserted 549 hold buffers for 1,132 endpoints. Global routing left no
overflow. When it was stopped, the detailed router was 70% through its first
iteration with 1,808 violations and 5.6 GB, against 1,928 at the same point
of the first attempt, so the wider die had not shown a clear effect. The
second attempt at ``snf_dwell`` was started afterwards, on the RTL of commit
``ddb7f87``, and was still in detailed routing when this revision was made.
With the port delays counted from a flop's clock pin, clock tree synthesis
found no hold violation (the first attempt ended at -114.7 ps of hold). Setup
fails instead: after global routing, with no overflow, 8 endpoints fail by up
to -114.7 ps, all on ``u_detect.product_r``, the product of the detection
threshold with the noise sum, whose threshold comes straight from the
``i_cfg`` input port and its 375.2 ps budget. ``make synth DESIGN=snf_dwell``
gave +18.5 ps on the same path. The detection unit now takes the threshold and
N into its own flops (``u_detect.thresh_r`` and ``u_detect.window_r``), so the
multiplier starts from local flops. Neither synthesis nor layout has been run
again on that change.

In the first attempt at ``snf_dwell``, 2,284 endpoints failed hold after the
clock tree was built (worst -237.0 ps, total -240.6 ns). The hold repair then
reached the resizer's limit on inserted buffers (20% of the instances, 6,117
buffers) with -114.7 ps left, and the flow stopped with error RSZ-0060. The
stock flow has no variable that raises this limit. The worst endpoints were
flops loaded from input ports through few or no gates (``result_r`` from
``i_acq_result``, and ``u_runs.cmd_r`` and ``u_handoff.freq_r`` from
``i_cfg``), whose hold checks carried the whole insertion delay under the
earlier constraints. The first attempts at ``snf_regs`` and ``snf_farrow``
were stopped in the second iteration of the detailed router, after 2 hours
10 minutes and 1 hour.

The detailed router of the ``snf_carrier`` run needed 6 iterations to reach 0
violations from 1,483 after the first, and took 1 hour 15 minutes of the run.
It peaked at 5.2 GB.

These units were not laid out, because the time for this revision ran out.
Each needs several hours on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 20 18 62

   * - Unit
     - Cells after synthesis
     - How it is to be laid out
   * - ``snf_finger``
     - 33,786
     - whole (one of four, identical but for ``INDEX``)
   * - ``snf_code``
     - 40,357
     - split: ``snf_code_gen`` (one of five) and ``snf_code_jump``
   * - ``snf_frontend``
     - 76,670
     - split: ``snf_frontend_dc``, ``snf_frontend_agc``, ``snf_frontend_nco``,
       ``snf_frontend_mixer`` and ``snf_frontend_rrc``
   * - ``snf_burst``
     - 93,527
     - split: ``snf_burst_uw``, ``snf_burst_snr`` and ``snf_burst_stamp``
   * - ``snf_interp``
     - 125,016
     - split: ``snf_farrow`` (one of twelve). The history and tap select
       logic is not a module of its own.
   * - ``snf_symbol``
     - 186,145 and 2 RAM macros
     - split into its submodules
   * - ``snf_acq``
     - 323,094 and 8 RAM macros
     - split into its submodules

The cell counts are the latest of the Results table. A split leaves the logic
of the unit's own file and the paths between its submodules without a layout.
``snf_dwell`` has grown from 18,731 cells on commit ``0f14102`` to 31,687 on
commit ``ddb7f87``, and is still laid out whole.

Whole top
~~~~~~~~~

``make synth`` on ``snf_top`` was run four times: flat on commit
``a92abdc``, by hierarchy on the next fixes (stopped after three hours without
a figure), and flat on commit ``92c5e7f``. The last run holds the registered
winner index and operand select of ``snf_symbol_hyp``, the one-hot DC shift and
the registered APB read. The fourth, flat on commit ``ab971f0``, is described
below. Yosys took 3 hours 6 minutes (4,920 seconds of it in
ABC) and peaked at 7.6 GB on a machine shared with six builds.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Figure
     - Commit ``a92abdc``
     - Commit ``92c5e7f``
     - Measured by
   * - Standard cells
     - 985,993
     - 1,073,016
     - ``synth_report.txt``
   * - RAM macros
     - 19
     - 19
     - ``synth_report.txt``
   * - Area of cells and macros (um2)
     - 133,516.3 and 25,387.0
     - 144,171.5 and 25,387.0
     - ``synth_report.txt``
   * - Worst setup slack at WC
     - -86.6 ps (TNS -1,045.1 ps)
     - -136.4 ps (TNS -3,521.1 ps)
     - ``synth_report.txt``

The 19 macros are 8 ``fakeram7_256x256``, 10 ``fakeregfile_128x64`` and 1
``fakeregfile_64x64``. The timing target is missed in both flat runs, and the
best figure is -86.6 ps.

In the run on ``92c5e7f`` none of the four paths that failed on ``a92abdc``
is among the five worst. Each of those five starts at the sample-valid flop
that Yosys merged from its copies in ``snf_acq`` and ``snf_interp``
(``u_acq.in_valid_r`` in the netlist) and ends in the timing NCO of a finger
in ``snf_interp``: ``ev_fine_r`` and ``ev_take_r`` (-136.4 and -129.5 ps,
finger 3) and ``phase_r[31]`` (-117.2 ps finger 1, -107.4 ps finger 3). The
path runs through about 40 cells, the phase accumulation gated by the valid and
the event fraction taken from the new phase in the same cycle, so it holds
more than one 32-bit add. ``snf_interp`` alone had +43.3 ps. Only the five
worst endpoints were listed, and the TNS shows that more fail.

On commit ``ab971f0`` the phase sum of every timing NCO no longer waits for
the sample strobe. It is formed from the phase, the frequency and the queued
step alone, and the strobe only enables the update, so the strobe's fan-out
is off the add and the event fraction follows the sum through one mux. The
behaviour is unchanged, and the interpolator and S-curve tests pass on it. A
fourth flat run on that commit reached the ABC mapping after three hours and
was stopped with its machine, so it has no figure. A fifth flat run, on commit
``455c098``, was started on a machine shared with up to twelve builds and
test runs. It had reached the ABC mapping after 3 hours 27 minutes when it
was stopped with its machine, so it has no figure either. A sixth flat run, on
commit ``f68d32e``, finished in 2 hours 58 minutes (72 minutes of it in ABC,
peak memory 7.7 GB) on a machine shared with a regression and unit builds. It
gives a worst setup slack of -104.2 ps at the slow corner (TNS -6,571.8 ps),
1,186,645 cells and 20 macros. The worst endpoints lie in the step queue of
the timing NCOs in ``snf_interp``. ``hold_step_r`` of finger 0 feeds back to
itself through the merge of a new step (an add, the saturation compares and
the load multiplexer) at -104.2 ps, and the finger loop's ``o_phase_step``
reaches ``hold_step_r`` of finger 1 through the same merge at -86.8 ps.
Commit ``c2a12fc`` registers the step before the merge and takes the
saturation compares off the sum (see Results), but the whole top has not been
synthesized since, so its effect on these paths in the flat run is not
measured. The RTL changed after ``f68d32e`` (lock detector, SF 4
combining, boundary bank over every finger in lock, product buffer, burst
end), and those changes were not synthesized in the whole top.

A seventh flat run, on commit ``5c7e1cd``, is the first with a BUFx2 driving
every data input and 2 fF on every output. Its synthesis took 1 hour 58
minutes (peak memory 7.7 GB) on a machine shared with up to eight test builds,
and it gives a worst setup slack of -78.4 ps at the slow corner (TNS -940.1
ps), 1,232,297 cells and 23 macros. The worst endpoint is the carry-save
register ``csa_a`` of the DC removal in ``snf_frontend`` (``csa_a[4]`` to
``csa_a[27]``, -78.4 ps), and the next are ``hold_step_r`` of finger 2 in
``snf_interp`` at -68.5 ps, the merge that ``c2a12fc`` restructures after this
commit. Neither path is fixed in a measured whole-top run, and the RTL merged
after ``5c7e1cd`` was not synthesized in the whole top. The DC loop takes
787 ps when synthesized alone and 1,467 ps inside ``snf_frontend`` (see
Results), so its whole-top slack is taken to follow from the mapping rather
than from the loop's logic.

An eighth flat run, on commit ``abfdc30``, gives -130.2 ps at the slow corner
(TNS -11,586.4 ps), 1,360,052 cells and 29 macros. Its worst endpoints run
from the AGC's shift register ``agc_shift_r`` of ``snf_frontend`` to the
power output of ``u_agc``, and then from ``outstanding_r`` and ``want_r`` of
``snf_symbol_hyp``. A ninth, on commit ``e3f3b40`` with the DC loop kept as
its own hierarchy, gives -210.5 ps (TNS -14,025.2 ps), 1,382,246 cells and 29
macros. The DC loop is not among its worst endpoints, and the worst is the
read enable of the product-buffer RAMs in ``snf_symbol_hyp`` (``g_buffer``,
from ``rbank_q`` and ``ren_in``), which the RTL merged between the two commits
changed. A tenth, on commit ``8e04851``, gives -214.8 ps (TNS -57,592.6 ps),
1,391,501 cells and 29 macros. Its worst endpoints are the event flags
``ev_take_r`` of a timing NCO in ``snf_interp`` from ``slot_valid_r``
(-214.8 ps), the product-buffer RAM's ``rbank_q`` in ``snf_symbol_hyp``
(-211.6 ps), the lock thresholds ``sub_thresh_r`` and ``thresh_r`` of
``snf_finger_lock`` (-210.1 and -207.2 ps) and the product buffer's
``h2_im_r`` (-187.9 ps). Their path reports were read from the run logs and are not committed.

Commit ``b364434`` registers those paths: the phase sum of every timing NCO
adds a step register that is cleared when used, so ``slot_valid_r`` no longer
selects before the carry-save add, the lock detector multiplies registered
dump counts in the cycle after the test ends, the sub-dump limit compares
before it halves, the weight search compares in pairs, and the product
buffer reads its word every cycle with only the write-collision check on the
RAM enable. An eleventh flat run on that commit took 1 hour 41 minutes on a
machine shared with test runs and gives -73.5 ps (TNS -3,445.1 ps), 1,393,865
cells and 29 macros. Its worst endpoints are ``ev_fine_r`` and ``ev_take_r``
of finger 3's timing NCO from ``phase_r`` (-73.5 and -63.5 ps), through the
33-bit carry of the phase sum into the event fraction, and ``sub_thresh_r``
of a lock detector from ``test_dumps_r`` (-72.4 ps), the 32 x 8 product of two
registers.

A twelfth flat run, on commit ``a8c4bfb``, the RTL of this release, took 1
hour 26 minutes (peak memory 7.8 GB) and gives -223.4 ps (TNS -42,202.9 ps),
1,402,510 cells and 29 macros. Its worst endpoints lie in modules that did
not change after ``b364434``: ``thresh_r`` of the lock detectors (-223.4 ps
and -195.2 ps), where Yosys merged the equal ``full_unit_r`` registers of the
four fingers, so one register drives the multipliers of all of them;
``want_next_r`` of the product buffer in ``snf_symbol_hyp`` (-218.9 ps) from
a register that Yosys renamed (``_2467062_``), which was not traced; and ``ev_take_r`` of finger 3's timing NCO from
``phase_r`` (-202.2 ps). The RTL changed after ``b364434`` only in channel
control, the burst unit and the carrier check, so the 150 ps between the two
runs is taken to come from the mapping of the whole design and the register
merging rather than from the depth of these paths. The timing target is
missed in every whole-top run up to this one, and the best figure among them
is -73.5 ps on ``b364434``.

Commits ``afb2f3a`` to ``57d63af`` change the RTL of these paths without
changing a latency. The only change of behaviour is that the dump threshold
of a lock test now reads ``full_unit_r`` in the cycle the test ends, as the
sub-dump threshold already did, which differs only when the active
configuration changes in that cycle. The lock detector multiplies each threshold in
two 16 x 8 halves as the test ends and adds the halves in the next cycle, and
each finger keeps its own ``full_unit_r``. The timing NCO registers the carry
and fraction of the phase sum as they are and forms the chip event from them
a cycle later. The product buffer selects the main finger's flags after the
lag subtracts, reads from its own copies of the search flags and the main
finger, and holds its tags in a packed array (see Results). The whole top has
not been synthesized on these commits, so their effect on the flat run is not
measured.

A thirteenth flat run, on commit ``6c47ae1`` (before those repairs), took 1
hour 46 minutes (peak memory 7.8 GB) and gives -103.5 ps (TNS -11,450.3 ps),
1,403,354 cells and 29 macros. Its worst endpoints are the frequency
correction ``corr_r`` of finger 2's loop filter in ``snf_finger_loop``, whose
34-bit add of the correction and the step, both limit compares and the select
shared one cycle. Commit ``2fa09af`` registers the sum and limits it in the
next cycle, which moves ``o_nco.freq_valid`` from d + 13 to d + 14 (finger
guide). Dumps are at least 8 cycles apart, so the next sum always reads the
limited value (``a_sum_spacing``).

A fourteenth flat run, on commit ``402635f``, holds the repairs of
``afb2f3a`` to ``57d63af`` and ``2fa09af``. It took 1 hour 38 minutes (peak
memory 7.8 GB) on a machine shared with test runs and meets the target at the
slow corner: worst slack +0.6 ps, TNS 0, 1,408,553 cells and 29 macros. Its
worst endpoints are ``sym_index_r`` of the code generators from ``slew_r``
(+0.6 to +3.0 ps). The request path of ``snf_symbol_hyp`` (``296ef4a``) and
the fade check of ``snf_dwell_path`` changed after this commit.

A fifteenth run, on ``92ac1ae``, gave -124.0 ps (TNS -9,116.2 ps, 1,417,774
cells). Its five worst endpoints were the ``chip_in_sym_r`` registers of every
code generator, reached from ``request_left_r`` of the acquisition reference
through the request OR and the acquisition generator's step, which every
generator can copy. The request is now a flop loaded from the next count
(``a_request_flag`` checks it against the count in every cycle). A sixteenth
run, on ``d74d85c`` with that change, gave -86.1 ps (TNS -6,480.6 ps,
1,408,491 cells and 29 macros). Its worst endpoints are ``product_r`` of the
dwell detector from ``step_r`` (-86.1 ps), the carrier unit's ``o_freq``
accumulator (-73.8 ps) and an RRC operand from ``rrc_coef_r`` (-64.0 ps), in
modules whose RTL is unchanged since the run on ``402635f`` that met the
target, so the spread of about 90 ps between the two runs comes from the
mapping. The read of a finger ahead from the product buffers in
``snf_symbol_hyp`` (``0b0e5cc``) came after this run. That module alone has
+182.0 ps on ``0b0e5cc`` and +164.2 ps on ``d8bd3c2`` (``make synth
DESIGN=snf_symbol_hyp``). The written bits of the product buffers
(``8ec6ab6``, 256 flops a finger) bring it to +130.3 ps and add 5,558 cells.
Its worst endpoint is then ``h1_valid_r`` of finger 0, reached from
``i_finger_chip_in_sym`` through a carry chain, RTL that the change
does not modify. The netlist path was not traced to its nets, so whether the
added load of the write enable lies on it is not known. On ``d8bd3c2`` the
five worst endpoints are the multipliers of stage 4 (+164.2 ps to +183.8 ps).

A seventeenth run, on ``a879992``, gave -89.6 ps (TNS -2,495.8 ps,
1,413,948 cells). Its worst endpoints are the timing NCO's fine phase sum in
``snf_interp`` (-89.6 ps) and the AGC's power from ``agc_shift_r`` in the
frontend (-78.2 ps), modules whose RTL did not change after ``402635f``. An
eighteenth run, on ``1aaa195`` with the faint lock misses of the fade check
and the averaged carrier check, gave -15.4 ps (TNS -94.3 ps, 1,432,159 cells
and 29 macros). Its five worst endpoints (-15.4 to -7.6 ps) are
``chip_in_sym_r`` of code generators 1 and 4, reached from ``slew_r`` of
generator 3 through the next-state export that a copy loads in the same
cycle, the path that met the target by +0.6 ps on ``402635f``. The
unique-word, product-buffer, carrier-shift and later fade-check merges came
after this run and were synthesized unit by unit: ``snf_dwell`` +112.4 ps
(59,803 cells) on ``4ea1925``, ``snf_burst`` +401.2 ps and ``snf_finger``
+148.4 ps on ``692f766``.

A nineteenth run, on ``ed88ce1``, gave -36.0 ps (TNS -354.1 ps, 1,426,400
cells and 29 macros). Its four worst endpoints are ``sym_index_r`` of code
generators 0, 1, 2 and 4, reached from ``slew_r`` of generator 3 through the
copy (-36.0 ps). The fifth is a product register of the RRC filter, reached
from ``pre_r`` through the 14 x 16 multiply (-31.1 ps), whose final add ABC
built partly as a chain of majority cells.

The copy still loads in the cycle of the command, because a copy that is
visible in the next cycle needs the source's step in the same cycle,
whatever is registered. Commits ``a607d44`` and ``5f75260`` shorten the
step instead. Each generator keeps registered flags for a pending slew of 0
and of 1, so the step count needs no reduction of the 26-bit slew. It forms
the chip-in-symbol sums and the word crossing for a step of one and of two
chips from its old state and picks one by the count at the end, and it
matches the code write and the read data against every word its buffers can
hold next before the next state is chosen. ``make synth DESIGN=snf_code``
gives +359.7 ps with 45,178 cells on ``5f75260`` against +289.8 ps with
40,867 cells on ``ed88ce1``, both reached from input ports. Commit
``9c22fe9`` splits the RRC multiply over the pre-add stage and the stage
after it (frontend guide, RRC filter). ``make synth DESIGN=snf_frontend``
gives +394.2 ps with 83,457 cells on that commit against +286.6 ps with
79,157 cells on ``ed88ce1``, where the worst endpoints were these products.
No whole-top run has been made on these commits.

A twentieth run, on ``7a19482``, which holds those commits, gave -8.0 ps
(TNS -15.1 ps, 1,437,986 cells and 29 macros). Two endpoints fail: the fine
event sum of finger 1's timing NCO in ``snf_interp``, reached from its phase
register (-8.0 ps), and a product register of the path span in ``snf_dwell``,
reached from its slot output (-7.2 ps). The code generators' worst path now
has +1.4 ps. The hand-off change and the agreement check of the symbol unit
came after this run and were synthesized unit by unit: ``snf_dwell`` +47.7 ps
(65,185 cells) on ``09071bd`` and ``snf_symbol_deskew`` +71.5 ps on the
branch of the check.

After the hand-off change ``snf_carrier`` gave +229.0 ps on ``b9ee805`` and
``snf_dwell`` +35.7 ps (64,082 cells) on ``e725c0f`` (``make synth
DESIGN=snf_dwell``, its worst endpoint the jump guard length from the
configuration).

In the run on ``a92abdc`` the five worst endpoints were these, and each has
been changed in the RTL since.

.. list-table::
   :header-rows: 1
   :widths: 30 30 12 28

   * - Start point
     - End point
     - Slack (ps)
     - Logic on the path
   * - a flop with a large fan-out, unnamed in the netlist
     - ``u_symbol.u_hyp.want_r[19]``
     - -86.6
     - a chain of 18 buffers (840 ps) from the synthesis buffering of its
       fan-out, then an add and compare chain
   * - ``u_symbol.u_hyp.h3_hyp_r[1]``
     - ``u_symbol.u_hyp.h4_rr_r[31]``
     - -56.1
     - operand select and a 32-bit arithmetic chain, about 40 cells
   * - ``u_frontend.dc_shift_r[0]``
     - ``u_frontend.u_dc.g_rail[1].csa_a[26]``
     - -51.3
     - variable shift into the carry-save add of the DC filter
   * - ``i_paddr[8]``
     - ``o_prdata[6]``
     - -41.8
     - APB read decode and multiplexer, with the 375.2 ps budget at both
       ports

Not run
-------

These were not run, so this guide gives no figures for them:

* The Verilator top tests on the ``92c5e7f`` netlist.
* ``make pnr`` of ``snf_out``, ``snf_finger`` and every unit above 40,000
  cells or any of their submodules but ``snf_farrow`` (see Layout).
* The end of the second ``make pnr`` attempt at ``snf_dwell``, and
  ``make pnr`` of ``snf_finger_loop`` and ``snf_carrier`` with the current
  port constraints.
* ``make synth-units`` as one command. Each unit was run with its own
  ``make synth``.
* KLayout DRC and LVS on the final GDS, the TC corner, power analysis, and
  post-synthesis hold.
