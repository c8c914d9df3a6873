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
   * - Macro fence
     - 40 µm inside every edge of the core for ``qd_cport``, none for the others
   * - Pin layers
     - M4 and M6 on the left and right edges, M5 and M7 on the top and bottom, every second track
   * - Pin groups
     - ``mc_rdat_pass`` with ``cp_pk_valid[15:12]`` in ``qd_cport``
   * - Flops moved beside their pins
     - The flop of ``cp_lsm_idle`` in ``qd_cport``
   * - Routing layers
     - M2 to M7
   * - Hold repair margin
     - 15 ps
   * - Setup repair margin
     - 20 ps for ``qd_cport``, 0 for the others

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

A path from an input to an output of a unit has only what the two port budgets leave inside the unit. In
``qd_cport`` the tag checker's pass flags gate the data queue's valid bits toward the packer, with 150 ps between
the two ports. ``pnr/pins.tcl`` runs before pin placement and keeps the pins of such a path side by side, so that
the gate sits between them. Left to itself, the pin placer can put the two ports on two edges of the die, and a wire
across ``qd_cport`` costs about 190 ps. A name in the hook's list that matches no port stops the run.

An output driven by a flop has 200 ps to its pin, which the flop and its port buffer use up to within about 40 ps,
so the flop must sit near the pin. A flop whose inputs come from all over a unit is pulled into its middle by
placement. ``pnr/flops.tcl`` runs after global placement and moves the flop of each output in its list, with the
inverter and buffers after it, 4 µm inside the core beside the pin, and detailed placement legalizes them. Its
list holds ``cp_lsm_idle`` of ``qd_cport``, whose flop ``idle_q`` reads the queue counts, the pool counts and the
output valid bits of the whole port, and which placement leaves about 160 µm from its pin, too far for the budget.
A port in the list that is missing, or that no flop drives through buffers and inverters, stops the run. The script
checks neither the core's size nor other loads of the moved cells, and it leaves overlaps to detailed placement,
whose check stops the flow on any that remain.

``pnr/macros.tcl`` runs before macro placement and gives the macros of ``qd_cport`` a fence 40 µm inside the core.
Placed against the die edge, its receive RAMs leave too few tracks for the pins behind them, and global routing
fails.

Timing repair takes hold to 15 ps rather than 0 after the clock tree and global routing, because detailed routing
took up to 12 ps off the hold slack of repaired paths next to RAM macros. The coherent port also repairs setup to
20 ps, because hold repair pads its flop outputs toward the packer, which have 200 ps to their pins, and detailed
routing then leaves them short of setup at WC without the margin. The margins make the repair stricter and change no
constraint.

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
corner come from ``pnr/signoff.tcl``, which runs after the flow's final report on the extracted parasitics. It
prints each slack to 0.001 ps, and a slack printed with a minus sign counts as negative even where it reads as zero.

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
and the mean of every unit differ by 1.1 ps at most.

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

The figures below come from ``make pnr``, ``make equiv``, ``make sta``, ``make gls`` and ``make xcheck`` on the RTL of
this release, from a checkout with no build folder and the default settings (four units at a time on two threads
each). Twelve units were laid out in one run of ``make pnr``, and ``qd_tagx`` in a run of its own
(``make pnr PNR_UNITS=qd_tagx``) with the constraints of this release, whose ``far_in`` and ``far_out`` groups apply
to it alone. Every unit was laid out whole from its RTL. The layout gives the same figures for the same netlist and
settings: ``qd_cport`` came out cell for cell and ps for ps as in an earlier run. Cells are the standard cells after
layout (buffers, ties and taps included, fill left out), and area is that of the cells and macros. Slack is in ps.
Hold and setup buffers are those that timing repair inserted after floorplan, the clock tree and global routing.
Every port between units has a minimum delay of -8 ps (Constraints).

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
     - 245,945
     - 44,745.9
     - 66
     - 226,167 of 226,167
     - 0
     - 34.2
     - 25.0
     - 92.9
     - 4.7
     - 10,202
     - 0
     - clean
   * - ``qd_tagc``
     - 396,799
     - 97,841.5
     - 220
     - 384,917 of 384,917
     - 0
     - 15.2
     - 27.1
     - 107.4
     - 8.1
     - 9,759
     - 1
     - clean
   * - ``qd_txpk``
     - 136,437
     - 16,062.7
     - 0
     - 139,666 of 139,666
     - 0
     - 44.0
     - 51.6
     - 117.3
     - 14.1
     - 3,176
     - 100
     - clean
   * - ``qd_axib``
     - 219,736
     - 38,300.6
     - 46
     - 207,916 of 207,916
     - 0
     - 15.1
     - 25.6
     - 111.8
     - 13.3
     - 10,264
     - 3
     - clean
   * - ``qd_tagx``
     - 180,916
     - 39,279.7
     - 72
     - 173,909 of 173,909
     - 0
     - -2.5
     - 22.8
     - 113.0
     - 8.2
     - 9,489
     - 183
     - failed
   * - ``qd_strm``
     - 54,202
     - 15,188.0
     - 36
     - 53,940 of 53,940
     - 0
     - 23.3
     - 31.1
     - 114.4
     - 9.5
     - 4,078
     - 1
     - clean
   * - ``qd_rxup``
     - 100,099
     - 11,743.8
     - 0
     - 95,440 of 95,440
     - 0
     - 41.6
     - 23.0
     - 127.9
     - 11.0
     - 1,950
     - 0
     - clean
   * - ``qd_crc``
     - 26,773
     - 3,592.0
     - 0
     - 27,717 of 27,717
     - 0
     - 55.3
     - 45.3
     - 129.0
     - 13.9
     - 1,249
     - 0
     - clean
   * - ``qd_flt``
     - 30,851
     - 4,290.2
     - 0
     - 29,985 of 29,985
     - 0
     - 35.9
     - 40.4
     - 124.4
     - 12.9
     - 66
     - 0
     - clean
   * - ``qd_rply``
     - 32,403
     - 17,899.1
     - 5
     - 31,143 of 31,143
     - 0
     - 46.3
     - 34.8
     - 129.6
     - 11.5
     - 2,363
     - 0
     - clean
   * - ``qd_crd``
     - 3,763
     - 504.7
     - 0
     - 3,886 of 3,886
     - 0
     - 0.9
     - 40.0
     - 79.2
     - 14.9
     - 112
     - 5
     - clean
   * - ``qd_lsm``
     - 11,235
     - 1,207.8
     - 0
     - 12,680 of 12,680
     - 0
     - 34.3
     - 30.2
     - 121.0
     - 16.9
     - 32
     - 0
     - clean
   * - ``qd_reset``
     - 32
     - 2.8
     - 0
     - 21 of 21
     - 0
     - 63.8
     - 25.8
     - 138.4
     - 25.9
     - 0
     - 0
     - clean

Twelve units are clean. ``qd_tagx`` misses setup at WC by 2.5 ps, so ``make pnr`` fails, and this is a known issue.
Its failing path runs from the read-data tag flop ``u_rdat.atag_out_q[12]`` to its pin ``tx_cp_rdat_atag[12]``,
which has the 200 ps of ``reg_out``. The flop, its inverter and the port buffer take 174 ps, and the flop's clock
arrives 35 ps after that of the reference flop, against the 20 ps that the budget allows for. In the joined timing
the same path ends in the coherent port's data queue and passes, well clear of the worst paths. Every other unit meets both
checks at both corners. The thinnest margins of the clean units are the credit unit's setup at WC (0.9 ps, on its
path from the packer's debit to ``crd_pk_avail``, which has the 150 ps between a ``reg_in`` and a ``sel_out`` port)
and the coherent port's hold at BC (4.7 ps). Repairing the tag checker's setup to 20 ps, as the coherent port does,
left the same path 6.0 ps short, so that setting is not used.

.. list-table:: Equivalence by unit (``make equiv``)
   :header-rows: 1

   * - Unit
     - Result
   * - ``qd_cport``
     - Equivalent (236 s)
   * - ``qd_tagc``
     - Equivalent (341 s)
   * - ``qd_txpk``
     - Equivalent (159 s)
   * - ``qd_axib``
     - Equivalent (195 s)
   * - ``qd_tagx``
     - Equivalent (133 s)
   * - ``qd_strm``
     - Equivalent (32 s)
   * - ``qd_rxup``
     - Equivalent (96 s)
   * - ``qd_crc``
     - Equivalent (15 s)
   * - ``qd_flt``
     - Equivalent (20 s)
   * - ``qd_rply``
     - Equivalent (35 s)
   * - ``qd_crd``
     - Equivalent (5 s)
   * - ``qd_lsm``
     - Equivalent (5 s)
   * - ``qd_reset``
     - Equivalent (2 s)

No reference lists an unknown value other than a constant x of a multiplexer default, which the proof must hold for
every value of.

``make gls`` passed link_up, directed_coherent, axi_directed, stream_directed and tag_directed with both dies as
netlists of the whole design (1,020,426 cells, the netlist of ``make synth``). ``make xcheck`` passed on the same
netlist: every control output of both dies was known in each of the 2,000 cycles after reset.

Joined timing results
~~~~~~~~~~~~~~~~~~~~~

``make sta`` ran on the layouts in the table above. It joined 1,328,622 cells of the routed netlists (taps and fill
are not in them) by a top level that holds only wires and two tie cells. Every input of every unit was driven. The
top level reads 55 outputs of ``qd_cport`` and 66 of ``qd_axib`` nowhere, because the RTL of those units holds them
at a constant and synthesis of the top level knows it.

.. list-table:: Clock delays of the joined run (ps)
   :header-rows: 1

   * - Part
     - Clock sinks
     - Median insertion WC
     - Delay WC
     - Median insertion BC
     - Delay BC
   * - ``qd_cport``
     - 36,980
     - 421.1
     - 81.2
     - 251.2
     - 47.0
   * - ``qd_tagc``
     - 39,664
     - 378.8
     - 123.5
     - 224.7
     - 73.5
   * - ``qd_txpk``
     - 13,360
     - 251.6
     - 250.7
     - 147.3
     - 150.9
   * - ``qd_axib``
     - 36,212
     - 502.3
     - 0.0
     - 298.2
     - 0.0
   * - ``qd_tagx``
     - 27,856
     - 323.4
     - 178.9
     - 191.6
     - 106.6
   * - ``qd_strm``
     - 9,637
     - 206.8
     - 295.5
     - 117.4
     - 180.8
   * - ``qd_rxup``
     - 9,628
     - 201.4
     - 301.0
     - 116.9
     - 181.3
   * - ``qd_crc``
     - 3,049
     - 126.9
     - 375.4
     - 74.3
     - 224.0
   * - ``qd_flt``
     - 7,231
     - 141.8
     - 360.5
     - 82.1
     - 216.1
   * - ``qd_rply``
     - 4,683
     - 180.1
     - 322.2
     - 102.3
     - 195.9
   * - ``qd_crd``
     - 562
     - 88.3
     - 414.1
     - 48.0
     - 250.3
   * - ``qd_lsm``
     - 1,382
     - 102.9
     - 399.4
     - 60.6
     - 237.6
   * - ``qd_reset``
     - 4
     - 24.5
     - 477.8
     - 12.7
     - 285.6

.. list-table:: Worst slack of the joined run (ps)
   :header-rows: 1

   * - Corner
     - Check
     - Between units
     - Failing
     - All paths
     - Failing
   * - WC
     - Setup
     - 179.3 (``qd_txpk`` to ``qd_crd``)
     - 0
     - 127.8 (inside ``qd_tagc``)
     - 0
   * - WC
     - Hold
     - 99.1 (``qd_axib`` to ``qd_crd``)
     - 0
     - 33.2 (inside ``qd_axib``)
     - 0
   * - BC
     - Setup
     - 1,141.2 (``qd_txpk`` to ``qd_crd``)
     - 0
     - 791.2 (pin to pin)
     - 0
   * - BC
     - Hold
     - 15.5 (``qd_cport`` to ``qd_crd``)
     - 0
     - 8.2 (inside ``qd_tagx``)
     - 0

No endpoint fails at either corner, so ``make sta`` passes. The 20 worst paths between units at WC, down to
+235.3 ps, all run into the packer or between the packer and the credit unit, so no path between the coherent port
and the tag checker is among them. The reports of the paths are in ``build/sta/WC`` and ``build/sta/BC``.

Run times
---------

The times come from the runs above. The whole ``make pnr`` of twelve units took 26 minutes, and the layout of
``qd_tagx`` alone 12 minutes. The layout of ``qd_tagc`` took 5.7 GB of memory at its peak in an earlier run, each
other unit 2.7 GB or less, and the flow's results of ``qd_tagc`` take about 10 GB of disk. The thirteen units take
about 40 GB together, so make sure that much is free before you run ``make pnr``.

.. list-table::
   :header-rows: 1

   * - Step
     - Time
   * - Synthesis of a unit for layout
     - Under 1 s (``qd_reset``, ``qd_crd``) to 103 s (``qd_tagc``)
   * - Layout of a unit, four at a time on two threads each
     - 36 s (``qd_reset``), 48 s (``qd_crd``), 58 s (``qd_lsm``), 73 s (``qd_crc``), 90 s (``qd_flt``), 102 s
       (``qd_rply``), 179 s (``qd_strm``), 306 s (``qd_rxup``), 419 s (``qd_txpk``), 723 s (``qd_axib``), 849 s
       (``qd_cport``), 1,263 s (``qd_tagc``)
   * - Layout of ``qd_tagx`` alone, beside a synthesis and a netlist test run
     - 659 s
   * - Equivalence of a unit, four at a time
     - 2 s (``qd_reset``) to 341 s (``qd_tagc``)
   * - ``make gls``, with the synthesis of the whole design
     - 504 s: synthesis 174 s, the testbench's build 55 s and the five tests 275 s
   * - ``make xcheck`` after synthesis
     - 31 s
   * - ``make sta`` after ``make pnr``
     - About 145 s: synthesis of the top level 1 s, WC 73 s and BC 69 s, with a peak of 5.5 GB at each corner

Known issues
------------

- ``qd_tagx`` misses setup at WC by 2.5 ps against its flop budget on ``tx_cp_rdat_atag[12]`` (Results), so
  ``make pnr`` fails. The path passes in ``make sta``. Two settings were tried (the far budgets alone, and
  with a setup repair margin of 20 ps, which left 6.0 ps short). Moving the read-data flops beside their pins with
  ``pnr/flops.tcl`` was not tried.
- ``make sta`` leaves out the wires between units and the chip's clock tree, for which it sets balanced delays and
  50 ps of uncertainty.
- The budgets of the ports between the coherent port and the tag checker hold only for the coherent port's layout
  of this release, because its own ends keep the default budget (Timing, Budgets between units).
- The credit unit's setup at WC (0.9 ps) and the coherent port's hold at BC (4.7 ps) are the thinnest margins of
  the clean layouts. The layout gives the same figures again for the same netlist and settings, but a change of
  either unit's RTL or of the flow can take them below zero.
