Layout and sign-off
===================

The adapter is laid out for ASAP7 unit by unit. The whole design has about 1,000,000 cells, far above what one run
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
a change of the top level's pins or of its gates must be followed in that list. Every other port but ``clk``,
``rst_n`` included, takes the margin.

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
  It holds the top level's own logic, the reset synchronizer and the strap register.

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
derate, as in the unit's own sign-off, and so do paths from and to the pins of the adapter.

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

The figures below come from ``make pnr``, ``make equiv``, ``make gls`` and ``make xcheck`` on the RTL of this
release, on a shared machine. Six units (``qd_tagx``, ``qd_rxup``, ``qd_flt``, ``qd_crc``, ``qd_rply`` and
``qd_lsm``) were laid out two at a time on two threads each, and the others three at a time, with ``qd_txpk`` laid
out again alone on four threads after the last change to its fit. No RTL of a unit changed after its layout. Cells
are the standard cells after layout (buffers, ties and taps included, fill left out), and area is that of the cells
and macros. Slack is in ps. Hold and setup buffers are those that timing repair inserted after floorplan, the clock
tree and global routing.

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
     - 225,615
     - 42,358.1
     - 66
     - 203,031 of 203,031
     - 0
     - -259.0
     - 39.6
     - -69.8
     - 4.3
     - 2,079
     - 1,688
     - failed
   * - ``qd_tagc``
     - 391,603
     - 97,207.1
     - 220
     - 370,722 of 370,722
     - 0
     - 25.4
     - 48.4
     - 109.7
     - 6.1
     - 3,077
     - 203
     - clean
   * - ``qd_txpk``
     - 140,835
     - 17,334.8
     - 0
     - 143,511 of 143,511
     - 0
     - -48.1
     - 43.6
     - 75.7
     - 31.4
     - 0
     - 0
     - failed
   * - ``qd_axib``
     - 208,336
     - 37,158.3
     - 46
     - 197,992 of 197,992
     - 0
     - -275.9
     - 41.6
     - -79.7
     - 11.4
     - 2,720
     - 242
     - failed
   * - ``qd_tagx``
     - 168,583
     - 38,199.4
     - 72
     - 162,528 of 162,528
     - 0
     - 33.0
     - 14.5
     - 121.5
     - 4.6
     - 4,953
     - 0
     - clean
   * - ``qd_strm``
     - 52,617
     - 14,941.0
     - 36
     - 50,992 of 50,992
     - 0
     - -162.9
     - 52.5
     - -16.1
     - 0.4
     - 1,917
     - 334
     - failed
   * - ``qd_rxup``
     - 97,125
     - 11,506.9
     - 0
     - 92,445 of 92,445
     - 0
     - 46.4
     - 31.7
     - 128.0
     - 27.3
     - 3
     - 0
     - clean
   * - ``qd_flt``
     - 30,639
     - 4,267.8
     - 0
     - 29,773 of 29,773
     - 0
     - 30.2
     - 41.0
     - 120.1
     - 33.6
     - 1
     - 0
     - clean
   * - ``qd_lsm``
     - 11,142
     - 1,193.0
     - 0
     - 12,580 of 12,580
     - 0
     - 41.3
     - 31.5
     - 126.6
     - 23.7
     - 0
     - 0
     - clean
   * - ``qd_crc``
     - 25,522
     - 3,483.3
     - 0
     - 26,466 of 26,466
     - 0
     - 56.4
     - 42.0
     - 129.3
     - 36.9
     - 1
     - 0
     - clean
   * - ``qd_rply``
     - 30,840
     - 17,800.9
     - 5
     - 29,589 of 29,589
     - 0
     - 32.8
     - 51.3
     - 122.5
     - 13.6
     - 1,221
     - 0
     - clean
   * - ``qd_crd``
     - 3,552
     - 476.8
     - 0
     - 3,680 of 3,680
     - 0
     - 1.0
     - 36.0
     - 80.0
     - 40.1
     - 0
     - 0
     - clean


Eight units are clean, and four miss setup, so ``make pnr`` fails. Every failing path of ``qd_cport``, ``qd_axib``
and ``qd_strm`` runs from the packer's registered pop (``reg_in``, 200 ps) through the select of the heads to the
``*_pk_msg`` and ``*_pk_valid`` outputs (``sel_out``, which leaves this side 150 ps). The pop reaches about 5,000
select inputs in ``qd_cport``, and its buffer tree, the three-way select and the port buffer take about 390 ps at WC
and over 200 ps at BC. The packer misses by 48.1 ps at WC from the heads (``sel_in``, 350 ps) through its fit and
take. These budgets cannot both be met: the loop from the packer's pop register through a source's select to the
packer's take does not fit one period, which is the same miss as in synthesis (Timing).

.. list-table:: Equivalence by unit (``make equiv``)
   :header-rows: 1

   * - Unit
     - Result
   * - ``qd_cport``
     - Equivalent (186 s)
   * - ``qd_tagc``
     - Equivalent (328 s)
   * - ``qd_txpk``
     - Equivalent (52 s, two threads)
   * - ``qd_axib``
     - Equivalent (186 s)
   * - ``qd_tagx``
     - Equivalent (106 s)
   * - ``qd_strm``
     - Equivalent (29 s)
   * - ``qd_rxup``
     - Equivalent (51 s)
   * - ``qd_flt``
     - Equivalent (9 s)
   * - ``qd_lsm``
     - Equivalent (2 s)
   * - ``qd_crc``
     - Equivalent (11 s)
   * - ``qd_rply``
     - Equivalent (19 s)
   * - ``qd_crd``
     - Equivalent (3 s)

No reference lists an unknown value other than a constant x of a multiplexer default, which the proof must hold for
every value of. The first reference of ``qd_txpk`` listed an unknown value from an index: the fit read the room of a
source's cost by an index that the source's few costs narrow, which ``make elab`` does not flag. The fit now selects
that room by compare, and the packer was laid out and checked again.

``make gls`` passed link_up, directed_coherent, axi_directed, stream_directed and tag_directed with both dies as
netlists of the whole design on the RTL of this release (999,048 cells). ``make xcheck`` passed on the same
netlist: every control output of both dies was known in each of the 2,000 cycles after reset.

Joined timing results
~~~~~~~~~~~~~~~~~~~~~

``make sta`` ran on the layouts in the table above. It joined 1,264,923 cells of the routed netlists (taps and fill
are not in them) by a top level of 203 cells, four of them registers. Every input of every unit was driven. The top
level reads 11 outputs of ``qd_cport`` and 11 of ``qd_axib`` nowhere, because the RTL of those units holds them at 0
and synthesis of the top level knows it.

.. list-table:: Clock delays of the joined run (ps)
   :header-rows: 1

   * - Part
     - Clock sinks
     - Median insertion WC
     - Delay WC
     - Median insertion BC
     - Delay BC
   * - ``qd_cport``
     - 33,920
     - 507.7
     - 4.8
     - 305.7
     - 0.0
   * - ``qd_tagc``
     - 40,453
     - 397.9
     - 114.6
     - 242.9
     - 62.8
   * - ``qd_txpk``
     - 17,819
     - 270.6
     - 241.9
     - 161.2
     - 144.5
   * - ``qd_axib``
     - 33,680
     - 512.5
     - 0.0
     - 291.2
     - 14.5
   * - ``qd_tagx``
     - 27,580
     - 310.5
     - 202.0
     - 180.9
     - 124.8
   * - ``qd_strm``
     - 8,551
     - 212.0
     - 300.5
     - 121.8
     - 183.9
   * - ``qd_rxup``
     - 9,601
     - 233.6
     - 278.9
     - 137.9
     - 167.9
   * - ``qd_crc``
     - 3,049
     - 126.9
     - 385.6
     - 74.1
     - 231.6
   * - ``qd_flt``
     - 7,230
     - 141.3
     - 371.2
     - 81.1
     - 224.6
   * - ``qd_rply``
     - 4,682
     - 182.5
     - 330.0
     - 104.0
     - 201.7
   * - ``qd_crd``
     - 541
     - 90.0
     - 422.5
     - 48.9
     - 256.8
   * - ``qd_lsm``
     - 1,364
     - 100.4
     - 412.1
     - 58.5
     - 247.2
   * - Top level (``qd_top``)
     - 4
     - 0.0
     - 512.5
     - 0.0
     - 305.7
   * - Ports
     -
     -
     - 512.5
     -
     - 305.7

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
     - -378.5 (``qd_lsm`` to ``qd_cport``)
     - 9,097
     - -378.5
     - 11,014
   * - WC
     - Hold
     - 44.2 (``qd_tagc`` to ``qd_tagx``)
     - 0
     - 44.2
     - 0
   * - BC
     - Setup
     - 850.1 (``qd_lsm`` to ``qd_axib``)
     - 0
     - 781.3 (a port to ``qd_cport``)
     - 0
   * - BC
     - Hold
     - -6.7 (``qd_tagc`` to ``qd_tagx``)
     - 28
     - -6.7
     - 28

Setup at WC fails on 11,014 endpoints, hold at BC on 28, and ``make sta`` fails. The failing paths are these:

.. list-table:: Failing endpoints, by the parts that launch and capture their worst paths
   :header-rows: 1

   * - Check
     - From
     - To
     - Endpoints
     - Worst (ps)
     - Path
   * - Setup WC
     - ``qd_lsm``
     - ``qd_cport``, ``qd_axib``, ``qd_crd``
     - 7,593, 1,334, 49
     - -378.5, -335.5, -90.1
     - The receive commit: the link state machine's flush register through the replay unit's accept, the
       unpacker's valid flags and entries (``up_rx_valid``, ``up_rx_ent``) and the receive queues' writes and
       output stages, or the unpacker's credit returns into the credit unit
   * - Setup WC
     - Port
     - ``qd_cport``
     - 1,857
     - -208.1
     - The home's read data from ``mc_rdat`` through the tag checker's read data into the coherent port's data
       transmit queue
   * - Setup WC
     - ``qd_cport``
     - ``qd_txpk``, ``qd_crd``
     - 97, 11
     - -147.0, -131.7
     - A transmit queue's read pointer through its heads into the packer's fit and take, and on to the return
       decision into the credit unit
   * - Setup WC
     - ``qd_txpk``
     - ``qd_txpk``
     - 60
     - -116.0
     - The packer's registered pop and debit through a source's select and the credit flags back into the take
   * - Setup WC
     - ``qd_top``
     - ``qd_crd``, ``qd_tagx``
     - 3, 10
     - -68.5, -54.6
     - The top level's gates between units, unplaced and with pin loads only
   * - Hold BC
     - ``qd_tagc``
     - ``qd_tagx``
     - 28
     - -6.7
     - The tag cache's answer registers (``tc_tx_acc``, ``tc_tx_done``) straight into the tag checker's registers,
       with the 50 ps of uncertainty between units

The receive commit, the home's read-data path and the top level's gates are among the outputs that Timing, Budgets
between units, lists as not driven from a flop, and each unit's layout gave them a fifth of the period. The run on
the RTL before the registered interfaces, with every port at a fifth of the period, failed setup at WC by -313.7 ps
on 881 endpoints, with the replay unit's grant into the packer as the largest group (528 endpoints, -175.3 ps). The
registered grant and the registered pops and debits removed those paths, and the short budgets of the port groups
moved the misses to the paths above. The reports of the paths are in ``build/sta/WC`` and ``build/sta/BC``.

The runs above used a minimum delay of 42 ps at every port. With the margin at the ports between units
(Constraints), ``qd_crd`` and ``qd_lsm`` were laid out again by ``make pnr PNR_UNITS="qd_crd qd_lsm"``, one at a
time on two threads, beside a run of the same RTL under the old constraints:

.. list-table:: Hold margin at the ports between units (ps)
   :header-rows: 1

   * - Unit
     - Minimum delay between units
     - Cells
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Hold buffers
   * - ``qd_crd``
     - 42 ps
     - 3,552
     - 1.0
     - 36.0
     - 80.0
     - 40.1
     - 0
   * - ``qd_crd``
     - -8 ps
     - 3,603
     - 1.4
     - 19.3
     - 80.1
     - 4.5
     - 47
   * - ``qd_lsm``
     - 42 ps
     - 11,142
     - 41.3
     - 31.5
     - 126.6
     - 23.7
     - 0
   * - ``qd_lsm``
     - -8 ps
     - 11,177
     - 40.9
     - 31.2
     - 126.6
     - 11.0
     - 35

Both units stay clean. An earlier run of ``qd_lsm`` that also lowered the minimum delay of the pins of the adapter
added 1,248 hold buffers (12,394 cells), and the worst hold path through 1,218 of them started at ``phy_rx_data``
or ``sb_rx_msg``, which is why those pins keep 42 ps. The other ten units were not laid out again, and the joined
timing run was not repeated, so the 28 failing hold paths from the tag cache into the tag checker are not yet shown
to be repaired.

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
     - 1 s (``qd_crd``) to 73 s (``qd_tagc``)
   * - Layout of a unit
     - 30 s (``qd_crd``), 51 s (``qd_lsm``), 86 s (``qd_rply``), 91 s (``qd_crc``), 111 s (``qd_strm``), 163 s
       (``qd_flt``), 277 s (``qd_rxup``), 345 s (``qd_txpk``, four threads), 386 s (``qd_axib``), 464 s
       (``qd_cport``), 532 s (``qd_tagx``), 809 s (``qd_tagc``)
   * - Equivalence of a unit
     - 2 s (``qd_lsm``) to 328 s (``qd_tagc``)
   * - Synthesis of the whole design for ``make gls`` and ``make xcheck``
     - 298 s, once for both
   * - ``make gls`` after synthesis
     - 62 s to build, and 135 s for the five tests (axi_directed 86 s, tag_directed 21 s, directed_coherent 20 s,
       link_up 6 s, stream_directed 2 s)
   * - ``make xcheck`` after synthesis
     - 20 s
   * - ``make sta`` after ``make pnr``
     - About 85 s on two threads: synthesis of the top level 2 s, WC 41 s and BC 38 s, with a peak of 5.5 GB
       at each corner

Known issues
------------

- The top level's own logic (the reset synchronizer and the strap register) is in no unit's layout,
  and the whole design was not laid out. It is in the netlist of ``make gls`` and ``make xcheck``, and ``make sta``
  times it without wires.
- ``make pnr`` fails: ``qd_cport``, ``qd_axib`` and ``qd_strm`` miss setup on their head outputs by up to 275.9 ps
  at WC and 79.7 ps at BC, and ``qd_txpk`` misses by 48.1 ps at WC (Results). The loop from the packer's pop
  register through a source's select of its heads into the packer's fit and take does not fit one period.
- ``make sta`` fails. Setup at WC misses by up to 378.5 ps on 11,014 endpoints, on the receive commit into the
  receive queues, the home's read data into the coherent port, the packer's loop and the top level's gates, and
  hold at BC misses by 6.7 ps on 28 paths from the tag cache's answer registers into the tag checker (Joined timing
  results). It leaves out the wires between units and the chip's clock tree, for which it sets balanced delays and
  50 ps of uncertainty. The unit constraints now give the ports between units 50 ps of hold margin, but only
  ``qd_crd`` and ``qd_lsm`` were laid out with them, and neither the tag cache nor the tag checker was.
- The whole design misses the clock in synthesis (Timing).
