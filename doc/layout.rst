Layout and sign-off
===================

The adapter is laid out for ASAP7 unit by unit. The whole design has about 1,000,000 cells, far above what one run
of the flow should take, so each unit of ``rtl/qd.f`` is synthesized alone and then placed and routed alone, with
the RAM macros that synthesis maps its own wrappers to. Every unit is taken from the same flow configuration
(``pnr/config.mk``) and the same constraints (``pnr/qd_unit.sdc``), and the make variable ``PNR_UNIT`` picks the
unit. The top level holds only the units and the wires between them. Its reset synchronizer, strap register and
unit reset are in the unit ``qd_reset``, so the units' layouts hold all of its logic.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock ``clk``
     - 2,083 ps (480 MHz)
   * - Reference of the port delays
     - Arrival of ``clk`` at the clock pin of the unit's first flop by name (``-reference_pin``)
   * - Input delay of ``reg_in`` and ``sel_in`` ports, maximum
     - 200 ps and 350 ps
   * - Output delay of ``reg_out`` and ``sel_out`` ports, maximum
     - 1,883 ps and 1,733 ps
   * - Input and output delay of every other port but ``clk``, maximum
     - 417 ps
   * - Input and output delay of every port between units, minimum
     - -8 ps, that is 42 ps less the clock uncertainty between units (50 ps)
   * - Input and output delay of the pins of the adapter, minimum
     - 42 ps
   * - Timing exceptions
     - None

The port delays are budgets for the logic on the far side of each port. A port between two units whose far side
is a flop, or a select right after flops, has a short budget by its group, and every other port keeps a fifth of
the period, as in synthesis. The groups and their ports are listed in Timing, Budgets between units. The make
variable ``PNR_UNIT`` picks the unit's groups in ``pnr/qd_unit.sdc``, and a group port that the unit does not have,
or a port named in two groups, stops the run.

The joined timing run adds 50 ps of clock uncertainty between units to setup and hold (``unit_uncertainty`` in the
SDC, ``STA_UNCERTAINTY`` in the run). For hold, each unit's constraints take the same 50 ps off the minimum delay of
every port between units, so the hold check there is 50 ps tighter and each layout repairs hold on the paths that
start or end at its boundary. The margin is given as a minimum delay because ``set_clock_uncertainty`` applies to
clocks and cannot name ports. The maximum delays and the setup budgets are unchanged.

The pins of the adapter keep the minimum delay of 42 ps, because the joined run adds no uncertainty on paths from
and to them. ``adapter_pins`` in the SDC lists, for each unit, the ports wired straight to a pin of the adapter that
the top level reads nowhere else, and a name that matches no port of the unit stops the run. A pin that reaches a
unit through a gate of the top level, or an output that the top level also reads (the valid flags that its quiet
logic watches), counts as a port between units, since a path through it can start or end in another part. Note that
a change of the top level's pins or of its gates must be followed in that list. Every other port but ``clk``, the
unit reset ``rst_n`` included, takes the margin.

The flops on the far side sit on the same chip clock tree as the unit's own, so each port delay counts from the
arrival of ``clk`` at one flop of the unit rather than from the clock port. Until the tree is built that arrival is
the ideal clock edge. Afterwards it holds the tree's insertion delay at whichever corner is timed, so an input that
reaches a flop or a macro through little logic needs no hold buffers, and an output loses no setup time to the
tree. The SDC picks the flop by name when the flow first reads it, and the flow writes the pin into the SDC of every
later stage. Synthesis reads the reference pin as the clock itself, with a warning, so it times the ports exactly as
a plain input and output delay on ``clk`` would.

A virtual clock whose source latency stands for the tree is not used. One latency cannot follow the tree at both
corners, and the flow runs no hook between building the tree and repairing timing, where a measured figure could
be set. Note that a virtual clock's network latency is dropped once the tree is built.

A unit's ``rst_n`` comes from ``qd_reset``, so it is timed like any other input, and recovery and removal of the
asynchronous resets are checked. The adapter's ``rst_n`` reaches only the reset synchronizer in ``qd_reset``. There it
is a pin of the adapter with the default delays and no false path, so its recovery and removal at the synchronizer
are checked as well. Synthesis of the whole design (``make synth``) keeps its false path from the top-level
``rst_n``.

Flow settings
-------------

Every step is timed at two corners of the platform: WC (SS cells, 0.63 V, 100 °C) and BC (FF cells, 0.77 V,
25 °C). The cells are RVT. The macros' Liberty views have one corner, and the same view is read at both.

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
   * - Utilization
     - 45%, lower for units with many pins (see below)
   * - Placement density
     - 0.60
   * - Macro halo
     - 2 µm
   * - Pin layers
     - M4 and M6 on the left and right edges, M5 and M7 on the top and bottom, every second track
   * - Routing layers
     - M2 to M7

The pins of a unit are most of its signals, and several units have more pins than the edge of their cells can
hold. These get a lower utilization, chosen so that about 15% of the pin positions stay free:

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Utilization
   * - ``qd_cport``
     - 27,563
     - 13%
   * - ``qd_axib``
     - 20,361
     - 22%
   * - ``qd_rxup``
     - 15,493
     - 17%
   * - ``qd_txpk``
     - 12,802
     - 35%
   * - ``qd_lsm``
     - 4,434
     - 16%

Note that a change of a unit's ports changes what it needs. When the flow stops at pin placement with a message
that asks for a longer edge, lower the unit's utilization in ``pnr/config.mk``.

Running the layout
------------------

You lay out every unit with::

   make pnr

and one or a few units with ``make pnr PNR_UNITS="qd_crc qd_crd"``. ``PNR_JOBS`` units run at once (four by
default), each on ``PNR_THREADS`` threads (two by default), which fills eight cores. The default list starts the
units that took longest in the runs below, so that the short ones fill in behind them. Each unit's run is in
``build/pnr/<unit>``, and the flow's own results, logs and reports are in its ``flow`` folder. ``make pnr`` always
starts each unit anew from its RTL.

After the runs, ``pnr/report.py`` reads the flow's reports of each unit and prints one line a unit. It fails on a
missing report, a missing figure or a line that it cannot parse. A unit is clean when every signal net is routed
and has no open, the router's DRC report is empty and agrees with its log, and the worst setup and hold slack at
both corners is zero or more. ``make pnr`` fails unless every unit is clean. The routed nets and the slack of each
corner come from ``pnr/signoff.tcl``, which runs after the flow's final report on the extracted parasitics.

The line also gives the buffers that timing repair inserted for hold (after the clock tree and after global
routing) and for setup (after floorplan, the clock tree and global routing), read from the metrics of those stages.
A port constraint that does not match the clock tree shows as tens of thousands of hold buffers.

Equivalence
-----------

You check each routed netlist against its RTL with::

   make equiv

after ``make pnr``. The reference is written from the unit's RTL with the macros as black boxes, and the check
takes the inner stages of the unit's synthesis as hints. Registers are matched freely from a power-up state of the
RTL, and the macros are compared at their pins. A unit passes only on a proof. The netlist must agree with the
reference whatever value an unknown value of the reference holds, and a unit whose reference still holds an
unknown value of the RTL (an index past the end of an array, for example) fails before the check runs, with each
such value named in its ``eq.log``. A constant unknown value that the reference writes as the default of a mux
whose branches never meet is left to the proof. The check failed on a copy of the routed netlist of ``qd_crd``
with one AND gate changed to an OR.

The check also refuses a pulse on a clock or a clear that the RTL cannot make. In every unit but ``qd_reset`` the
clears come from the unit's ``rst_n`` pin. ``qd_reset`` clears its strap register from its own synchronizer, and
the checker cannot pair that synchronizer's last stage with the reference's, because registers are matched freely.
That unit is therefore checked without the pulse rule, and with a rule on the netlist's form instead: every clock
must come from ``clk`` and every clear from ``rst_n`` or from the last stage of the synchronizer, through buffers,
inverters and gates tied off. The check failed on a copy of the routed netlist of ``qd_reset`` in which the strap
register's clear was also gated by ``rst_n``. ``tools/README.rst`` gives the settings.

Netlist test and unknown start
------------------------------

``make gls`` synthesizes the whole design and runs the two-die testbench of ``dv/top`` with both dies as netlists,
built with the platform's cell models and the macro models of ``rtl/models``. It runs link_up, directed_coherent,
axi_directed, stream_directed and tag_directed (``GLS_TESTS``), and each must pass.

``make xcheck`` starts two netlist dies (host and home) from unknown values in four states, with the cell models'
timing left out. Their PHY data and sideband are joined to each other, and every other input is held idle. Reset is
held for 8 cycles, and the testbench ``dv/gls/qd_xcheck_tb.sv`` then checks in each of the 2,000 cycles after its
release that every control output of both dies is 0 or 1. These outputs count as control:

.. list-table::
   :header-rows: 1

   * - Interface
     - Control outputs
   * - PHY and sideband
     - ``phy_tx_valid``, ``phy_retrain_req``, ``sb_tx_valid``
   * - Requester port
     - ``rq_req_ready``, ``rq_snp_valid``, ``rq_cmp_valid``, ``rq_srsp_ready``, ``rq_rdat_valid``,
       ``rq_sdat_ready``
   * - Memory-controller port
     - ``mc_req_valid``, ``mc_snp_ready``, ``mc_cmp_ready``, ``mc_srsp_valid``, ``mc_rdat_ready``,
       ``mc_sdat_valid``
   * - Tag-line port
     - ``tl_req_valid``, ``tl_rdata_ready``, ``tl_wrsp_ready``
   * - AXI4
     - ``s_axi_awready``, ``s_axi_wready``, ``s_axi_bvalid``, ``s_axi_arready``, ``s_axi_rvalid``,
       ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``m_axi_arvalid``, ``m_axi_rready``
   * - Stream
     - ``st_in_ready``, ``st_out_valid``
   * - Registers
     - ``apb_pready``, ``apb_pslverr``, ``irq``

Data outputs and the flags that a valid qualifies (``tl_req_write``, ``s_axi_rlast``, ``m_axi_wlast``,
``st_out_last``) are not checked. The check was seen to fail when the testbench never asserts reset.

Joined timing
-------------

Each unit's layout times its ports against budgets, so a path from a flop of one unit to a flop of another is not
timed whole there. ``make sta`` times it whole. It joins the routed units by a netlist of the top level and times
them together with their extracted parasitics, at WC and at BC. You run it after ``make pnr`` with the same
``BUILD``::

   make sta

It always takes all thirteen units, whatever ``PNR_UNITS`` names, and fails when the layout of any of them is missing,
because synthesis of the top level keeps exactly those units as black boxes.

The run reads these:

- the routed netlist (``6_final.v``) and the extracted parasitics (``6_final.spef``) of each unit, from the
  results folder of its flow,
- a netlist of the top level, synthesized from ``rtl/qd.f`` and ``syn/qd_top.sdc`` with the units as black boxes.
  It holds the wires between the units and two tie cells for the unit inputs that the top level holds constant.

Before timing, ``pnr/sta_top.py`` checks that the top level holds one instance of each unit, and that the ports of
each instance match those of the routed netlist by name and width, bit for bit. A parameter that the top level
sets on a unit (``AXI_STR_EN`` of ``qd_rxup``) must equal the one that the unit was laid out with
(``PNR_PARAMS_qd_rxup``), and is then taken off the instance, because the timer reads no parameters. After
linking, ``pnr/sta.tcl`` checks that every instance is linked to its routed netlist and that something outside it
drives every one of its inputs. Outputs that nothing outside reads are only counted, because synthesis of the top
level leaves out the reads of an output that the unit's RTL holds constant.

Clocks
~~~~~~

The constraints are those of the whole design (``syn/qd_top.sdc``): the clock ``clk`` at the top-level port, a
fifth of the period on the far side of every port, and the false path from ``rst_n``. On top of these, each unit
gets a clock of its own at its ``clk`` pin, named after the unit. The top level has no registers of its own, so no
other clock is made. A register that it gained would get a clock named ``qd_top`` at its clock pin. Every clock is
propagated, so each unit's clock reaches its registers and macros through the unit's routed tree and that tree's
parasitics.

The chip's clock tree is not built, so the delay from the clock source to each unit's ``clk`` pin is set as that
tree would balance it, at each corner from that corner's delays:

1. With no delay ahead of any clock pin, the insertion delay of each unit is measured as the median arrival of the
   rising clock edge at its register and macro clock pins.
2. The largest median is the target. Each unit's clock gets a source latency of the target less its own median, so
   the median sink of every unit sees the clock at the same time.
3. ``clk`` gets the target as its latency, so the port delays count from that same arrival, as they count from a
   flop of the unit in the unit constraints.

The median is taken rather than the mean because it is the arrival at the middle register, so that a few sinks far
from the rest of a tree, such as macro clock pins or a lone leaf buffer, cannot move it. In the run below the median
and the mean of every unit differ by 2.3 ps at most.

Each corner is timed in a run of its own, one after the other, because its clock delays come from its own
measurement.

A clock uncertainty of 50 ps (``STA_UNCERTAINTY``), for setup and for hold, is added on every path whose launching
and capturing registers lie in two different units. It stands for the skew that the chip's tree would leave between
units. Paths inside one unit get no uncertainty and no derate, as in the unit's own sign-off, and so do paths from
and to the pins of the adapter.

What the run does not model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The wires between units. Each unit's parasitics end at its pins. A net between two units carries the wires and
  pin loads of both sides, joined at the pins with no wire between them.
- The chip's clock tree, beyond the balanced delays and the uncertainty. The wire from a unit's ``clk`` pin to the
  root of its tree is timed as no delay, because the unit's clock starts at that pin. In the units' own sign-off
  it took 0.4 ps in ``qd_crd`` and 5.4 ps in ``qd_lsm``.
- Coupling between nets, which counts as capacitance to ground. One extraction serves both corners. Both are as in
  the units' own sign-off.

Reports
~~~~~~~

``make sta`` prints the clock delay of every unit, the worst setup and hold slack of the paths between units and of
all paths at each corner, and the failing endpoints counted by the parts that launch and capture their worst paths.
It fails when a unit's layout did not finish, when a routed netlist or a parasitics file is missing, when the
top-level netlist does not match a unit, when an input of a unit is left undriven, when a register sees no clock,
when no path between units is found, on a line of a summary that it cannot parse, and on any negative slack. A
register counts as clocked only when a clock reaches its clock pin, not data alone. Its files are in ``build/sta``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``top/``
     - The synthesis of the top level with the units as black boxes
   * - ``qd_top.v``
     - The top-level netlist that joins the units
   * - ``<corner>/summary.txt``
     - The units linked, the insertion delay and clock delay of each, the worst paths and the failing endpoints
   * - ``<corner>/setup_between.rpt``, ``<corner>/hold_between.rpt``
     - The 20 worst paths between units (``STA_PATHS``), with their clock paths
   * - ``<corner>/setup_groups.rpt``, ``<corner>/hold_groups.rpt``
     - The worst path of each clock's group and of the group of paths between units
   * - ``<corner>/sta.log``, ``<corner>/usage.txt``
     - The run's log, and its time and peak memory

Results
-------

The figures below come from ``make pnr``, ``make equiv``, ``make gls`` and ``make xcheck`` on the RTL of this
release, on a shared machine. Nine units were laid out in one run, three at a time on two threads each, and the
replay unit, the link state machine and the register unit, whose RTL changed with the count of sent NAKs, in a
second run of three beside it. Those three are new layouts from the same flow, not ECOs of the earlier ones, so no
ECO script exists for them. The nine others reproduced the figures of their earlier layouts, and no RTL of a unit
changed after its layout. Cells are the standard cells after layout (buffers, ties and taps included, fill left
out), and area is that of the cells and macros. Slack is in ps. Hold and setup buffers are those that timing repair
inserted after floorplan, the clock tree and global routing. Every port between units has a minimum delay of -8 ps
(Constraints).

.. list-table:: Layout by unit (``make pnr``)
   :header-rows: 1

   * - Unit
     - Cells
     - Area (µm²)
     - Macros
     - Routed nets
     - DRC
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Hold buffers
     - Setup buffers
     - Result
   * - ``qd_cport``
     - 244,505
     - 44,600.0
     - 66
     - 222,504 of 222,504
     - 0
     - -167.3
     - 20.5
     - -33.9
     - 4.1
     - 9,670
     - 80
     - failed
   * - ``qd_tagc``
     - 395,879
     - 97,755.7
     - 220
     - 383,997 of 383,997
     - 0
     - 28.6
     - 26.2
     - 107.6
     - 2.4
     - 8,840
     - 0
     - clean
   * - ``qd_txpk``
     - 135,292
     - 15,956.5
     - 0
     - 138,521 of 138,521
     - 0
     - 40.0
     - 40.0
     - 116.8
     - 8.1
     - 1,972
     - 159
     - clean
   * - ``qd_axib``
     - 216,315
     - 38,021.3
     - 46
     - 204,495 of 204,495
     - 0
     - 17.9
     - 22.8
     - 113.1
     - -1.2
     - 6,843
     - 3
     - failed
   * - ``qd_tagx``
     - 177,772
     - 38,988.9
     - 72
     - 170,368 of 170,368
     - 0
     - 30.1
     - 26.3
     - 127.5
     - 9.3
     - 8,434
     - 0
     - clean
   * - ``qd_strm``
     - 52,642
     - 15,055.6
     - 36
     - 52,380 of 52,380
     - 0
     - 26.1
     - 20.2
     - 116.3
     - 3.0
     - 2,519
     - 0
     - clean
   * - ``qd_rxup``
     - 99,291
     - 11,673.4
     - 0
     - 94,632 of 94,632
     - 0
     - 40.3
     - 19.9
     - 126.3
     - 6.6
     - 1,142
     - 0
     - clean
   * - ``qd_crc``
     - 26,221
     - 3,534.3
     - 0
     - 27,165 of 27,165
     - 0
     - 53.8
     - 17.0
     - 129.3
     - 0.9
     - 697
     - 0
     - clean
   * - ``qd_flt``
     - 30,838
     - 4,289.8
     - 0
     - 29,972 of 29,972
     - 0
     - 35.8
     - 36.8
     - 124.3
     - 8.2
     - 53
     - 0
     - clean
   * - ``qd_rply``
     - 31,053
     - 17,813.5
     - 5
     - 29,793 of 29,793
     - 0
     - 31.4
     - 28.7
     - 118.9
     - 6.0
     - 1,492
     - 0
     - clean
   * - ``qd_crd``
     - 3,772
     - 504.2
     - 0
     - 3,895 of 3,895
     - 0
     - 5.5
     - 27.1
     - 79.5
     - 5.2
     - 101
     - 5
     - clean
   * - ``qd_lsm``
     - 11,232
     - 1,207.2
     - 0
     - 12,677 of 12,677
     - 0
     - 34.4
     - 30.2
     - 121.0
     - 11.4
     - 29
     - 0
     - clean

Ten units are clean and two are not, so ``make pnr`` fails. ``qd_cport`` misses setup by 167.3 ps at WC and 33.9
ps at BC on its paths from port to port, from the tag checker's registered pass flags (``mc_rdat_pass``, ``reg_in``)
through the late gate of the response and data queues' valid bits to ``cp_pk_valid`` (``sel_out``). The two budgets
leave 150 ps inside the unit, and the gate with its buffers took about 320 ps. ``qd_axib`` misses hold by 1.2 ps at
BC, from the unpacker's entries (``up_rx_ent``) into the write-data copy registers of a receive queue's RAM, after
timing repair inserted 6,843 hold buffers. In the first layout of this RTL the packer missed setup by 3.4 ps at WC on
its held counts (``pk_crd_held``), which leave a one-hot select after its registers and had been put in ``reg_out``.
They are now in ``sel_out`` at the packer and ``sel_in`` at the credit unit, and the packer's take, which misses by
137.4 ps in synthesis, meets the clock with 40.0 ps to spare after layout.

.. list-table:: Equivalence by unit (``make equiv``)
   :header-rows: 1

   * - Unit
     - Result
   * - ``qd_cport``
     - Equivalent (430 s)
   * - ``qd_tagc``
     - Equivalent (691 s)
   * - ``qd_txpk``
     - Equivalent (290 s)
   * - ``qd_axib``
     - Equivalent (436 s)
   * - ``qd_tagx``
     - Equivalent (393 s)
   * - ``qd_strm``
     - Equivalent (70 s)
   * - ``qd_rxup``
     - Equivalent (164 s)
   * - ``qd_crc``
     - Equivalent (30 s)
   * - ``qd_flt``
     - Equivalent (36 s)
   * - ``qd_rply``
     - Equivalent (45 s)
   * - ``qd_crd``
     - Equivalent (8 s)
   * - ``qd_lsm``
     - Equivalent (9 s)

No reference lists an unknown value other than a constant x of a multiplexer default, which the proof must hold for
every value of.

``make gls`` passed link_up, directed_coherent, axi_directed, stream_directed and tag_directed with both dies as
netlists of the whole design on the RTL of this release (1,016,322 cells). ``make xcheck`` passed on the same
netlist: every control output of both dies was known in each of the 2,000 cycles after reset.

Joined timing results
~~~~~~~~~~~~~~~~~~~~~

``make sta`` ran on the layouts in the table above. It joined 1,311,632 cells of the routed netlists (taps and fill
are not in them) by a top level that still held the reset synchronizer and the strap register, before they moved
into ``qd_reset`` (the row ``qd_top`` below). Every input of every unit was driven. The top level reads 55 outputs
of ``qd_cport`` and 66 of ``qd_axib`` nowhere, because the RTL of those units holds them at a constant and synthesis
of the top level knows it.

.. list-table:: Clock delays of the joined run (ps)
   :header-rows: 1

   * - Part
     - Clock sinks
     - Median insertion WC
     - Delay WC
     - Median insertion BC
     - Delay BC
   * - ``qd_cport``
     - 36,968
     - 445.2
     - 57.0
     - 265.9
     - 32.4
   * - ``qd_tagc``
     - 39,664
     - 378.6
     - 123.6
     - 224.4
     - 73.9
   * - ``qd_txpk``
     - 13,360
     - 251.6
     - 250.6
     - 147.6
     - 150.8
   * - ``qd_axib``
     - 36,212
     - 502.2
     - 0.0
     - 298.3
     - 0.0
   * - ``qd_tagx``
     - 27,856
     - 294.5
     - 207.7
     - 165.6
     - 132.7
   * - ``qd_strm``
     - 9,637
     - 206.6
     - 295.6
     - 117.3
     - 181.0
   * - ``qd_rxup``
     - 9,628
     - 198.7
     - 303.5
     - 114.5
     - 183.9
   * - ``qd_crc``
     - 3,049
     - 126.7
     - 375.5
     - 74.0
     - 224.3
   * - ``qd_flt``
     - 7,231
     - 141.7
     - 360.5
     - 82.0
     - 216.4
   * - ``qd_rply``
     - 4,683
     - 178.8
     - 323.4
     - 102.7
     - 195.6
   * - ``qd_crd``
     - 562
     - 88.4
     - 413.8
     - 48.0
     - 250.3
   * - ``qd_lsm``
     - 1,382
     - 102.9
     - 399.3
     - 60.7
     - 237.7
   * - ``qd_top``
     - 4
     - 0.0
     - 502.2
     - 0.0
     - 298.3

.. list-table:: Worst slack of the joined run (ps), with the endpoints that fail
   :header-rows: 1

   * - Corner
     - Check
     - Between units
     - Failing
     - All paths
     - Failing
   * - WC
     - Setup
     - -59.8 (``qd_top`` to ``qd_tagx``)
     - 10
     - -59.8
     - 10
   * - WC
     - Hold
     - 87.9 (``qd_axib`` to ``qd_crd``)
     - 0
     - 25.1
     - 0
   * - BC
     - Setup
     - 980.3 (``qd_top`` to ``qd_tagx``)
     - 0
     - 790.5
     - 0
   * - BC
     - Hold
     - 7.6 (``qd_axib`` to ``qd_crd``)
     - 0
     - 2.4
     - 0

Setup at WC fails on 10 endpoints, and ``make sta`` fails. Hold is met at both corners with the margin at the ports
between units. The failing paths are these:

.. list-table:: Failing endpoints, by the parts that launch and capture their worst paths
   :header-rows: 1

   * - Check
     - From
     - To
     - Endpoints
     - Worst (ps)
     - Path
   * - Setup WC
     - ``qd_top``
     - ``qd_tagx``
     - 7
     - -59.8
     - The strap register (``role_q``) through the coherent port's role gate of its readies toward the tag checker
       (``mc_rdat_ready``) into the tag checker's read-data registers. The strap register drives every unit, and the
       units buffer it through about 500 ps before the gate.
   * - Setup WC
     - ``qd_tagx``
     - ``qd_txpk``
     - 2
     - -4.2
     - The tag checker's registered pass flags through the home's late gate of the data queue's valid bits into the
       packer's take
   * - Setup WC
     - ``qd_tagx``
     - ``qd_crd``
     - 1
     - -2.3
     - The same gate through the packer's plan into the credit unit's pending flag

The run of the previous release failed setup at WC by -378.5 ps on 11,014 endpoints (the receive commit, the home's
read data into the coherent port, the packer's loop and the top level's gates) and hold at BC by -6.7 ps on 28
endpoints (the tag cache's answer registers into the tag checker). The registered receive commit, the fit fields
and payload from source flops, the registered pass flags, the gates moved out of the top level and the hold margin
at the unit ports removed those paths. A run on the first layouts of this RTL, before the packer's held counts were
put in the select groups, failed by -114.0 ps on 55 endpoints, with the pass-flag paths at -63.1 ps (13 endpoints)
and -48.2 ps (1 endpoint). The run of the previous layouts of this release, before the replay unit's receive
pipeline carried the flush, failed by -114.5 ps on 46 endpoints, with no path from the replay unit, and the run after
it, before the count of sent NAKs moved to the link state machine, by -115.1 ps on 48 endpoints: 44 from the strap
register and one from the replay unit into the CRC stage (-1.3 ps). The new layouts of the replay unit, the link
state machine and the register unit have no failing endpoint. The strap paths run through the same layouts of the
coherent port and the tag checker as before, and the cause of their smaller miss in this run (the top level's netlist
or the clock delays) was not traced. The reports of the paths are in ``build/sta/WC`` and ``build/sta/BC``.

Run times
---------

The times come from the runs above, on a machine shared with other work, so expect shorter times on a quiet one.
The layout of ``qd_tagc`` took 5.7 GB of memory at its peak in an earlier run, each other unit 2.7 GB or less, and
the flow's results of ``qd_tagc`` take about 10 GB of disk.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - Synthesis of a unit for layout
     - 1 s (``qd_crd``) to 181 s (``qd_tagc``)
   * - Layout of a unit, three at a time on two threads each
     - 67 s (``qd_crd``), 135 s (``qd_lsm``), 144 s (``qd_crc``), 209 s (``qd_flt``), 224 s (``qd_rply``), 444 s
       (``qd_strm``), 705 s (``qd_rxup``), 714 s (``qd_txpk``), 982 s (``qd_tagx``), 1,156 s (``qd_axib``), 1,395 s
       (``qd_cport``), 2,034 s (``qd_tagc``), with the second run of three and test runs on the same machine
   * - Equivalence of a unit, three at a time
     - 8 s (``qd_crd``) to 691 s (``qd_tagc``)
   * - ``make gls``, with the synthesis of the whole design
     - 750 s: synthesis 309 s, the testbench's build 91 s and the five tests 350 s
   * - ``make xcheck`` after synthesis
     - 43 s
   * - ``make sta`` after ``make pnr``
     - About 320 s: synthesis of the top level 8 s, WC 161 s and BC 149 s, with a peak of 5.4 GB at each corner

Known issues
------------

- The figures in Results come from the RTL before the reset synchronizer and the strap register moved from the top
  level into ``qd_reset``. That unit has no row in them, and ``make sta`` has not been run with it.
- ``make pnr`` fails: ``qd_cport`` misses setup by 167.3 ps at WC and 33.9 ps at BC on the late gate of its valid
  bits toward the packer, and ``qd_axib`` misses hold by 1.2 ps at BC (Results).
- ``make sta`` fails setup at WC by up to 59.8 ps on 10 endpoints, from the strap register through the coherent
  port's role gate into the tag checker, and from the tag checker's pass flags through the late gate into the packer
  and the credit unit (Joined timing results). It leaves out the wires between units and the chip's clock tree, for
  which it sets balanced delays and 50 ps of uncertainty.
- The whole design misses the clock in synthesis (Timing).
