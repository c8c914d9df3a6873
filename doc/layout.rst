Layout and sign-off
===================

The adapter is laid out for ASAP7 unit by unit. The whole design has about 850,000 cells, far above what one run
of the flow should take, so each unit of ``rtl/qd.f`` is synthesized alone and then placed and routed alone, with
the RAM macros that synthesis maps its own wrappers to. Every unit is taken from the same flow configuration
(``pnr/config.mk``) and the same constraints (``pnr/qd_unit.sdc``), and the make variable ``PNR_UNIT`` picks the
unit. The top level's own logic (the reset synchronizer, the strap register and the gates on the request ports) is
not laid out alone. It is in the netlist of the netlist test and the unknown-start check below, and it joins the
routed units in the joined timing run.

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
   * - Input and output delay of every port but ``clk``, minimum
     - 42 ps
   * - Timing exceptions
     - None

The port delays are budgets for the logic on the far side of each port. A port between two units whose far side
is a flop, or a select right after flops, has a short budget by its group, and every other port keeps a fifth of
the period, as in synthesis. The groups and their ports are listed in Timing, Budgets between units. The make
variable ``PNR_UNIT`` picks the unit's groups in ``pnr/qd_unit.sdc``, and a group port that the unit does not have,
or a port named in two groups, stops the run.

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

A unit's ``rst_n`` comes from flops of the top level, so it is timed like any other input, and recovery and removal
of the asynchronous resets are checked. Synthesis of the whole design (``make synth``) keeps its false path from the
top-level ``rst_n``, which only the reset synchronizer reads.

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
     - 20,297
     - 22%
   * - ``qd_rxup``
     - 15,493
     - 17%
   * - ``qd_txpk``
     - 12,852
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

It always takes all twelve units, whatever ``PNR_UNITS`` names, and fails when the layout of any of them is missing,
because synthesis of the top level keeps exactly those units as black boxes.

The run reads these:

- the routed netlist (``6_final.v``) and the extracted parasitics (``6_final.spef``) of each unit, from the
  results folder of its flow,
- a netlist of the top level, synthesized from ``rtl/qd.f`` and ``syn/qd_top.sdc`` with the units as black boxes.
  It holds the top level's own logic: the reset synchronizer, the strap register, the port gates and the quiet
  logic.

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
gets a clock of its own at its ``clk`` pin, named after the unit, and the top level's registers get one named
``qd_top`` at their clock pins. Every clock is propagated, so each unit's clock reaches its registers and macros
through the unit's routed tree and that tree's parasitics.

The chip's clock tree is not built, so the delay from the clock source to each unit's ``clk`` pin is set as that
tree would balance it, at each corner from that corner's delays:

1. With no delay ahead of any clock pin, the insertion delay of each unit, and of the top level's registers, is
   measured as the median arrival of the rising clock edge at its register and macro clock pins.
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
and capturing registers lie in different parts of the design: two units, or a unit and the top level. It stands
for the skew that the chip's tree would leave between units. Paths inside one unit get no uncertainty and no
derate, as in the unit's own sign-off, and so do paths from and to the ports, as in the unit constraints.

What the run does not model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The wires between units, and those of the top level's own logic, which is not placed. Each unit's parasitics end
  at its pins. A net between two units carries the wires and pin loads of both sides, joined at the pins with no
  wire between them, and the top level's cells see their pin loads only.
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
when no path between units is found, on a line of a summary that it cannot parse, and on any negative slack. Its
files are in ``build/sta``:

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

The figures below come from ``make pnr`` and ``make equiv`` on the RTL of this release, four units at a time on two
threads each, on a shared machine. ``qd_tagc`` and ``qd_txpk`` were run again alone on three threads: the first run
of ``qd_tagc`` stopped when the disk filled, and ``qd_txpk`` was laid out again after the last change to its fit.
Cells are the standard cells after layout (buffers, ties and taps included, fill left out), and area is that of the
cells and macros. Slack is in ps. Hold and setup buffers are those that timing repair inserted after floorplan, the
clock tree and global routing.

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
     - 163,891
     - 33,820.1
     - 66
     - 148,632 of 148,632
     - 0
     - 336.2
     - 15.6
     - 858.6
     - 21.2
     - 2,579
     - 0
     - clean
   * - ``qd_tagc``
     - 375,735
     - 95,129.4
     - 220
     - 361,632 of 361,632
     - 0
     - 336.9
     - 49.5
     - 934.7
     - 13.1
     - 570
     - 6
     - clean
   * - ``qd_txpk``
     - 140,262
     - 17,245.3
     - 0
     - 142,999 of 142,999
     - 0
     - 132.1
     - 40.2
     - 710.7
     - 31.0
     - 1
     - 0
     - clean
   * - ``qd_axib``
     - 152,320
     - 29,283.2
     - 46
     - 145,259 of 145,259
     - 0
     - 558.5
     - 19.3
     - 1,013.9
     - 8.7
     - 2,537
     - 0
     - clean
   * - ``qd_tagx``
     - 141,047
     - 34,097.2
     - 72
     - 136,190 of 136,190
     - 0
     - 278.8
     - 14.8
     - 754.9
     - 19.5
     - 2,574
     - 0
     - clean
   * - ``qd_strm``
     - 33,853
     - 12,194.5
     - 36
     - 32,605 of 32,605
     - 0
     - 842.6
     - 47.5
     - 1,110.5
     - 23.4
     - 326
     - 0
     - clean
   * - ``qd_rxup``
     - 97,778
     - 11,600.3
     - 0
     - 93,108 of 93,108
     - 0
     - 789.6
     - 50.2
     - 1,023.9
     - 27.9
     - 1
     - 0
     - clean
   * - ``qd_flt``
     - 30,688
     - 4,288.3
     - 0
     - 29,822 of 29,822
     - 0
     - 278.1
     - 27.2
     - 826.3
     - 29.9
     - 1
     - 0
     - clean
   * - ``qd_lsm``
     - 11,162
     - 1,193.0
     - 0
     - 12,600 of 12,600
     - 0
     - 813.9
     - 35.0
     - 1,151.4
     - 26.9
     - 0
     - 11
     - clean
   * - ``qd_crc``
     - 25,537
     - 3,472.2
     - 0
     - 26,485 of 26,485
     - 0
     - 798.0
     - 21.1
     - 1,247.9
     - 30.1
     - 0
     - 0
     - clean
   * - ``qd_rply``
     - 22,146
     - 16,185.8
     - 5
     - 19,099 of 19,099
     - 0
     - 518.5
     - 34.8
     - 945.8
     - 33.7
     - 2
     - 0
     - clean
   * - ``qd_crd``
     - 3,413
     - 445.0
     - 0
     - 3,486 of 3,486
     - 0
     - 671.9
     - 55.6
     - 1,172.7
     - 45.5
     - 0
     - 0
     - clean

All twelve units are clean. The units whose inputs reach macro pins through little logic (``qd_cport``,
``qd_axib``, ``qd_tagx``, ``qd_tagc`` and ``qd_strm``) take a few hundred to a few thousand hold buffers, and the
others almost none. With the earlier virtual port clock of
200 ps, ``qd_cport`` had needed 31,246 hold buffers and still missed hold, and ``qd_crd`` 132.

A timing report after the clock tree shows the reference at work. In ``qd_crd`` the clock reaches the reference flop
78 ps after the clock port at WC and 43 ps at BC, in ``qd_rply`` 355 ps at WC and 208 ps at BC, and in ``qd_cport``
591 ps at WC and 354 ps at BC (runs of the same constraints on the RTL before the last changes). The reported paths
from an input to a flop, and from a flop to an output, start their port delays from those arrivals.

.. list-table:: Equivalence by unit (``make equiv``)
   :header-rows: 1

   * - Unit
     - Result
   * - ``qd_cport``
     - Equivalent (120 s)
   * - ``qd_tagc``
     - Equivalent (298 s, two threads)
   * - ``qd_txpk``
     - Equivalent (102 s, two threads)
   * - ``qd_axib``
     - Equivalent (116 s)
   * - ``qd_tagx``
     - Equivalent (100 s)
   * - ``qd_strm``
     - Equivalent (14 s)
   * - ``qd_rxup``
     - Equivalent (61 s)
   * - ``qd_flt``
     - Equivalent (17 s)
   * - ``qd_lsm``
     - Equivalent (5 s)
   * - ``qd_crc``
     - Equivalent (14 s)
   * - ``qd_rply``
     - Equivalent (44 s)
   * - ``qd_crd``
     - Equivalent (2 s)

No reference lists an unknown value other than a constant x of a multiplexer default, which the proof must hold for
every value of.

``make gls`` passed link_up, directed_coherent, axi_directed, stream_directed and tag_directed with both dies as
netlists of the whole design on the RTL of this release (845,827 cells). ``make xcheck`` passed on the same
netlist: every control output of both dies was known in each of the 2,000 cycles after reset, and each die sent
1,995 halves and 2 sideband messages in that time.

Joined timing results
~~~~~~~~~~~~~~~~~~~~~

``make sta`` ran on the layouts of the RTL of this release, laid out again by ``make pnr`` two units at a time with
the figures above. It joined 1,093,644 instances of the routed netlists (taps and fill are not in them) by a top
level of 192 cells, four of them registers. Every input of every unit was driven. The top level reads 11 outputs
of ``qd_cport`` and 11 of ``qd_axib`` nowhere, because the RTL of those units holds them at 0 and synthesis of the
top level knows it. The clock delays were these (ps):

.. list-table:: Clock delays of the joined run
   :header-rows: 1

   * - Part
     - Clock sinks
     - Median insertion WC
     - Delay WC
     - Median insertion BC
     - Delay BC
   * - ``qd_cport``
     - 21,175
     - 578.5
     - 0.0
     - 330.6
     - 0.0
   * - ``qd_tagc``
     - 35,757
     - 392.8
     - 185.7
     - 233.1
     - 97.5
   * - ``qd_txpk``
     - 17,674
     - 263.0
     - 315.5
     - 152.9
     - 177.8
   * - ``qd_axib``
     - 22,453
     - 501.7
     - 76.8
     - 287.0
     - 43.6
   * - ``qd_tagx``
     - 19,131
     - 463.1
     - 115.4
     - 267.6
     - 63.0
   * - ``qd_strm``
     - 4,277
     - 262.8
     - 315.7
     - 147.8
     - 182.9
   * - ``qd_rxup``
     - 9,601
     - 198.4
     - 380.1
     - 115.9
     - 214.7
   * - ``qd_crc``
     - 3,049
     - 128.6
     - 449.9
     - 73.0
     - 257.6
   * - ``qd_flt``
     - 7,230
     - 143.9
     - 434.6
     - 82.2
     - 248.4
   * - ``qd_rply``
     - 1,194
     - 307.4
     - 271.1
     - 171.1
     - 159.5
   * - ``qd_crd``
     - 501
     - 85.3
     - 493.2
     - 46.6
     - 284.0
   * - ``qd_lsm``
     - 1,362
     - 103.3
     - 475.2
     - 64.6
     - 266.0
   * - Top level (``qd_top``)
     - 4
     - 0.0
     - 578.5
     - 0.0
     - 330.6
   * - Ports (``clk``)
     -
     -
     - 578.5
     -
     - 330.6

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
     - -313.7 (``qd_axib`` to ``qd_cport``)
     - 632
     - -313.7
     - 881
   * - WC
     - Hold
     - 83.3 (``qd_tagc`` to ``qd_flt``)
     - 0
     - 39.1 (inside ``qd_axib``)
     - 0
   * - BC
     - Setup
     - 886.6 (``qd_axib`` to ``qd_cport``)
     - 0
     - 817.4 (a port to ``qd_cport``)
     - 0
   * - BC
     - Hold
     - 6.9 (``qd_tagc`` to ``qd_flt``)
     - 0
     - 6.9
     - 0

Hold is met at both corners, and so is setup at BC. Setup at WC fails on 881 endpoints, and ``make sta`` fails. The
paths run through two to four units, each of which took a fifth of the period for its far side:

.. list-table:: Endpoints that fail setup at WC, by the parts that launch and capture their worst paths
   :header-rows: 1

   * - From
     - To
     - Endpoints
     - Worst (ps)
     - Path
   * - ``qd_rply``
     - ``qd_txpk``
     - 528
     - -175.3
     - The replay unit's grant ``rp_pk_grant_s1`` into the packer's entry heads. The grant leaves the replay unit
       836 ps after the clock reaches its flop, where the packer's layout counted on 417 ps.
   * - Port
     - ``qd_cport``
     - 247
     - -66.3
     - Read data from ``mc_rdat`` through the tag checker into the coherent port's data transmit queue
   * - ``qd_axib``
     - ``qd_crd``, ``qd_cport``, ``qd_strm``, ``qd_txpk``, ``qd_axib``
     - 30, 27, 6, 5, 2
     - -94.2, -313.7, -162.7, -60.6, -107.2
     - The AXI bridge's request queue read pointer through its head (``ax_pk_msg``) and the packer's take into the
       pops of the transmit queues (``pk_src_pop``), the credit unit and the packer's own state
   * - ``qd_lsm``
     - ``qd_cport``, ``qd_axib``
     - 12, 24
     - -126.1, -31.1
     - The link state machine's flush ``lsm_rp_flush`` through the replay unit's accept and the unpacker's valid
       flags (``up_rx_valid``) into the receive queues

The reports of these paths are in ``build/sta/WC``. A path that leaves a unit and comes back to it (``qd_axib`` to
``qd_axib``) is launched and captured by the same unit's clock, so it gets no uncertainty and counts among all
paths, not among those between units.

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
     - 1 s (``qd_crd``, ``qd_lsm``) to 64 s (``qd_tagc``)
   * - Layout of a unit
     - 53 s (``qd_crd``), 67 s (``qd_lsm``), 87 s (``qd_rply``), 101 s (``qd_crc``), 128 s (``qd_flt``), 193 s (``qd_strm``), 367 s (``qd_rxup``), 396 s (``qd_txpk``, three threads), 458 s (``qd_tagx``), 803 s (``qd_axib``), 841 s (``qd_tagc``, three threads), 870 s (``qd_cport``)
   * - Equivalence of a unit
     - 2 s (``qd_crd``) to 298 s (``qd_tagc``, two threads)
   * - Synthesis of the whole design for ``make gls`` and ``make xcheck``
     - 253 s, once for both
   * - ``make gls`` after synthesis
     - 154 s to build, and 384 s for the five tests (axi_directed 268 s, tag_directed 52 s, directed_coherent 41 s, link_up 19 s, stream_directed 3 s)
   * - ``make xcheck`` after synthesis
     - 26 s
   * - ``make sta`` after ``make pnr``
     - 107 s in all on two threads, of which synthesis of the top level took 3 s, WC 52 s and BC 51 s. Each
       corner's run took 4.7 GB of memory at its peak.

Known issues
------------

- The top level's own logic (the reset synchronizer, the strap register and the port gates) is in no unit's layout,
  and the whole design was not laid out. It is in the netlist of ``make gls`` and ``make xcheck``, and ``make sta``
  times it without wires.
- A unit's own layout times its ports against budgets counted from one of its flops, so a path between two units
  is timed whole only by ``make sta`` (Joined timing). That run leaves out the wires between units and the chip's
  clock tree, for which it sets balanced delays and 50 ps of uncertainty.
- ``make sta`` fails on this RTL. Setup at WC misses the clock by up to 313.7 ps on 881 endpoints, on paths through
  two to four units, which each unit's budgets hid (Joined timing results). Hold is met at both corners, with
  6.9 ps to spare between units at BC.
- The whole design misses the clock in synthesis (Timing), although every unit meets it after its own layout.
- The packer and the credit unit are grouped for the registered interface of Design, Packer interfaces. Until they
  have it, their runs stop at the missing port ``crd_pk_avail``. The source heads of ``qd_cport``, ``qd_axib`` and
  ``qd_strm`` are not yet selected by a registered pop, and ``qd_strm`` missed its ``sel_out`` budget in synthesis
  by 135.6 ps.
- The results above were made with a fifth of the period on every port, before the port groups. With the groups,
  ``qd_lsm``, ``qd_rply``, ``qd_crc`` and ``qd_flt`` were laid out again and are clean, with a setup slack of
  39.3 ps or more at WC and 125.8 ps or more at BC, and a hold slack of 23.7 ps or more.
