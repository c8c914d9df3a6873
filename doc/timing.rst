Timing
======

The adapter has one clock, ``clk``, at 480 MHz (2,083 ps), and it is synthesized whole for ASAP7 at the slow corner
(RVT cells, SS libraries). The constraints are in ``syn/qd_top.sdc``. Every input and output has a delay of a fifth
of the period (417 ps, minimum 42 ps), and the only exception is the false path from ``rst_n``, which only the reset
synchronizer reads. Synthesis keeps a RAM wrapper of up to 4,096 bits in flops and maps a larger one to macros: the
replay buffer to five ``fakeram7_256x256`` and every 1R1W array to ``fakeregfile_64x64``, stacked in rows where the
array is deeper than 64 words. The layout of each unit has constraints of its own, described in Layout and
sign-off.

Running synthesis
-----------------

You synthesize the whole design with::

   make synth

and one unit alone with ``make synth TOP=qd_tagc`` (any module of ``rtl/qd.f``), which puts the same port delays on
the unit's own ports. ``TOOL_THREADS`` sets the threads. The reports are written to ``build/synth``:

.. list-table::
   :header-rows: 1

   * - Report
     - Contents
   * - ``units.rpt``
     - The worst setup slack into each unit, with its endpoint
   * - ``unit_<instance>.rpt``
     - The worst path into that unit
   * - ``near.rpt``
     - Every register that ends within 100 ps of the clock (``SYNTH_NEAR_MARGIN``), with its worst slack and bit
       count
   * - ``timing.rpt``, ``endpoints.rpt``
     - The 20 worst paths, and the 200 worst endpoints
   * - ``results.rpt``, ``cells.rpt``
     - Cells, registers, area and cell usage

Note that the slacks of these reports take the clock as ideal and wires by fan-out alone, and a net that synthesis
leaves for layout to buffer is timed unbuffered. Synthesis also prints its own estimate of the layout, with wires,
clock tree and port buffers, and the two can differ by hundreds of ps. Synthesis gives spare time back as area, so
the slack of a path that is not the worst can move by 100 ps or more from one run to the next with no change to its
RTL. A path is therefore taken as safe only at +100 ps or more.

The estimate counts on the buffers and cell sizes that layout adds, so at the full period synthesis stops short of
what the reports need: on the RTL before this release the estimate met the clock with 5 ps to spare while the
reports missed it by 297.8 ps in the packer. ``make synth`` therefore has synthesis aim at 85% of the period by its
estimate (``SYNTH_AIM``, 0.85 by default). The clock, the constraints and the reports are the same, and the
synthesis of each unit for layout keeps the full period, because layout repairs its own timing (``tools/``). The
runs recorded below that name no aim were made at the full period.

Budgets between units
---------------------

Each unit is laid out alone, so the delays on its ports are budgets for the logic on the far side. A path between
two units fits the period only where the two budgets leave room for each other. Outputs that leave a flop, or a
select right after flops, therefore get short budgets, and so do the inputs that they drive. Every other port keeps
a fifth of the period, and so do the pins of the adapter, whose far side is unknown.
``pnr/qd_unit.sdc`` puts each port between units into one of these groups:

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Delay (maximum)
     - Time left to this unit
   * - ``reg_out``
     - Outputs driven straight from a flop
     - Output 1,883 ps
     - 200 ps
   * - ``reg_in``
     - Inputs driven by a ``reg_out`` port
     - Input 200 ps
     - 1,883 ps
   * - ``sel_out``
     - Outputs selected or gated after flops by a registered debit of the packer (``crd_pk_avail``,
       ``pk_crd_held``) or by the tag checker's registered pass flags (``cp_pk_valid`` at the home)
     - Output 1,733 ps
     - 350 ps
   * - ``sel_in``
     - Inputs driven by a ``sel_out`` port (the credit flags and the source valid bits at the packer, the held
       counts at the credit unit)
     - Input 350 ps
     - 1,733 ps
   * - ``far_in``
     - Inputs of the tag checker driven by a coherent port output that keeps the default budget
       (``cp_tx_req_valid``, ``cp_tx_req``, ``cp_tx_cmp_ready``, ``cp_tx_rdat_ready``)
     - Input 1,100 ps
     - 983 ps
   * - ``far_out``
     - Outputs of the tag checker that drive a coherent port input with the default budget (``tx_cp_cmp_valid``,
       ``tx_cp_cmp``, ``tx_cp_rdat_valid``, ``tx_cp_rdat``)
     - Output 1,100 ps
     - 983 ps
   * - Others
     - Every other port but ``clk``
     - Input and output 417 ps
     - 1,666 ps

At the slow corner a flop, the inverter after its QN pin and the port buffer that layout adds take about 160 ps,
and the clock reaches the launching flop up to 20 ps after the reference flop, so a flop output is given 200 ps. A
select after it is given 150 ps more. For hold, every port between units has a minimum delay of -8 ps, which is
42 ps less the 50 ps of clock uncertainty that the joined timing run adds between units, so each unit's layout
repairs hold on the paths that start or end at its ports. The pins of the adapter keep 42 ps (Layout and sign-off,
Constraints). You time a unit alone with its groups by ``make synth TOP=qd_lsm SDC=pnr/qd_unit.sdc``, which aims at
85% of the period, and ``make pnr`` synthesizes it with the same constraints at the full period (``SYNTH_AIM=1``). The packer, its sources and the credit unit are grouped for the registered interface
of Design, Packer interfaces: the pops and debits leave packer registers, every source's valid bits, fit fields and
head payload leave its transmit queues' flops (``reg_out``), and the credit flags are selected after flops by the
registered debit. The coherent port's ``cp_pk_valid`` is in ``sel_out``, because the home's read data valid bits are gated by the
tag checker's registered pass flags (``mc_rdat_pass``, in ``reg_in`` with the status, tags and zero flags).

The outputs to other units below are not driven straight from a flop, so they and the inputs that they drive keep
the default budget, except at the tag checker. Between the coherent port and the tag checker, logic follows the flops
on both sides of the request pair, the readies and the checker's completions and read data. With the default budget
at both ends, each side could take 1,666 ps and the pair would not fit the period. The tag checker's ends of these
ports are therefore in ``far_in`` and ``far_out``, which leave 1,100 ps to the coherent port and 983 ps to the
checker. The coherent port keeps the default budget on its own ends, so only ``make sta`` shows that its layout fits
within 1,100 ps on them. It does for the layout of this release (Layout and sign-off, Joined timing results), and a
new layout of the coherent port must pass ``make sta`` again before the budgets are taken to hold.

.. list-table::
   :header-rows: 1

   * - Unit
     - Outputs
     - Reason
   * - ``qd_rply``
     - ``rp_cc_data_s3``
     - Selects the packer's half at s3. A register would add a cycle to the transmit latency.
   * - ``qd_rply``
     - ``rp_up_accept_r3``, ``rp_up_done_r3``
     - Gate the CRC checker's r3 flags. They end in registers of the unpacker, and a register here would add a
       cycle to the receive latency.
   * - ``qd_rxup``
     - ``up_rx_ent``
     - The entries of r3 and r4 are selected after flops by ``take_r4``, the registered accept of the flit's first
       cycle
   * - ``qd_tagx``
     - ``tx_cp_cmp_valid``, ``tx_cp_cmp``, ``tx_cp_rdat_valid``, ``tx_cp_rdat``
     - Select between ``mc_cmp`` or ``mc_rdat`` and the checker's own registered messages, with no lookup after
       the pins. A register would add a cycle to every completion and read at the home. The pass flag, status, tags
       and zero flag of each read line leave flops a cycle later.
   * - ``qd_txpk``
     - ``pk_crd_ret_taken``
     - The plan cycle's decision to send a flit, which the credit unit only uses to select between the returns
       prepared for both outcomes
   * - ``qd_cport``
     - ``mc_req_valid``, ``mc_req``
     - The home's request pair toward the tag checker, decoded from the heads of the request and line queues.
       The receive latency at the home is counted to ``mc_req`` behind the tag checker, and a register here would
       add a cycle to every request at the home, a checked read included.
   * - ``qd_cport``
     - ``mc_cmp_ready``, ``mc_rdat_ready``
     - The transmit queues' registered ready flags toward the tag checker, gated by the role
   * - ``qd_tagx``
     - ``mc_req_valid`` to ``qd_lsm``
     - The two request slots' valid flags joined by a gate. The link state machine counts them in its quiet flag
       through a 16-cycle run, so their timing does not matter there.
   * - ``qd_reset``
     - ``rst_n_unit``
     - The synchronized reset joined by a gate with the strap register's done flag, so that the units' reset asserts
       with the synchronized reset and needs no clock edge

``rp_pk_plan_s1`` and ``rp_cc_half1_s3`` leave the flit phase flop, which also selects the halves, and they reached
their ports 206 ps after its clock at WC, so they keep the default budget too. Synthesis merges a copy of the flop
with it. ``rp_pk_grant_s1`` is a registered grant gated by the link state machine's active and flush flags, and it
keeps the default budget as well.

The top level holds no logic, and every signal that it passes is a wire. The gates and flops that it held moved into
the units that read them, or into a unit of their own:

.. list-table::
   :header-rows: 1

   * - Gate
     - Now in
   * - Freed and free entries of the receive queues, joined by pool
     - Each pool is wired from the unit that holds its queue, and the port units register their sums
   * - Overflow flags of the port units
     - ``qd_lsm``, which joins the registered flags of the three port units
   * - Quiet flag of low power, with the idle outputs and the full receive pools
     - ``qd_lsm`` joins the registered idle flags of the port units, the replay unit's acknowledged flag, the
       credit unit's pending-return flag and the tag checker's request valid flags
   * - Request port closing with ``lsm_cp_closed``
     - ``qd_cport``, ``qd_axib`` and ``qd_strm``, which take the pins and the closed flag
   * - Requests waiting at closed ports
     - ``qd_lsm``, which takes the request pins and the role
   * - Range operation and tag-line port with the role
     - ``qd_tagc``, which takes the role
   * - Reset synchronizer, strap register and the units' reset
     - ``qd_reset``, whose registered role is in ``reg_out``

The port units register their freed and free entries in the same cycle, so the credit unit's CRD_INIT snapshot
sees both a cycle late and counts every entry once (Design, Credit pools).

Results
-------

The figures below come from one run of ``make synth`` on the RTL of this release, with the default settings. It has
1,020,426 cells and 186,328 register bits, an area of 260,529 µm² with 445 macros (440 ``fakeregfile_64x64`` and 5
``fakeram7_256x256``), a worst setup slack of +144.1 ps and no negative slack, so the whole design meets 480 MHz at
the slow corner. No register ends within 100 ps of the clock. Synthesis's own estimate of the layout meets the clock
with 344 ps to spare and names a path of the replay buffer's read as the latest. Every unit's layout but the tag
checker's meets the clock, and the tag checker's misses its own budget on one output pin by 2.5 ps (Layout and
sign-off, Results).

.. list-table:: Worst setup slack into each unit, whole design, ``make synth`` (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint
   * - ``qd_txpk``
     - +144.1
     - ``count_take_q[10]``
   * - ``qd_cport``
     - +258.9
     - ``u_rxq_rsp.g_bank[1].u_ram.g_plain.u_ram.g_flop.mem_q[56][17]``
   * - ``qd_axib``
     - +250.0
     - ``u_txq_dat.entry_q[0][260]``
   * - ``qd_rply``
     - +273.7
     - ``grant_free_q``
   * - ``qd_tagc``
     - +335.9
     - ``u_mshr.state_q[15]``
   * - ``qd_tagx``
     - +365.8
     - ``u_rdat.status_q[5]``
   * - ``qd_flt``
     - +384.5
     - ``u_tag.cnt_q[96]``
   * - ``qd_rxup``
     - +389.1
     - ``pend_sel_r3[0]``
   * - ``qd_strm``
     - +482.2
     - ``u_rxq.wr_spec_next_q[7]``
   * - Outputs
     - +491.6
     - ``apb_prdata[12]``
   * - ``qd_crc``
     - +559.4
     - ``tx_part_s4[131]``
   * - ``qd_crd``
     - +672.3
     - ``owed_q[89]``
   * - ``qd_lsm``
     - +722.2
     - ``u_sb.u_tx_fifo.ring_q[0][29]``
   * - ``qd_reset``
     - +1604.2
     - ``role_q``

The runs of earlier RTL are below.

.. list-table:: Runs of ``make synth``, whole design (ps)
   :header-rows: 1

   * - RTL
     - Worst
     - Packer
     - Note
   * - Before the registered interfaces
     - -805.4
     - -134.2
     - Tag cache macro pins without copies, trees left to layout
   * - Registered interfaces and macro copies, trees left to layout
     - -129.9
     - -129.9
     - AXI bridge -47.2, tag cache +50.7
   * - The same, trees of 16 or more pins buffered
     - -76.4
     - -76.4
     - Tag cache +3.3, every other unit above +100
   * - The same, one run later
     - -261.3
     - -261.3
     - Trees of 16 or more pins buffered, every other unit +45.6 or more
   * - The fit's room of a cost selected by compare
     - -144.2
     - -144.2
     - Trees of 16 or more pins buffered, every other unit +58.4 or more
   * - Fit fields and payload from source flops, the home's read data behind registered pass flags,
       receive writes ahead of a registered accept
     - -281.2
     - -281.2
     - Tag cache -21.5, every other unit +40.7 or more; the estimate of the layout meets the clock by 9 ps
   * - A flush carried down the replay unit's receive pipeline, the transmitter held until a rise after
       reset, the register port opened after reset
     - -281.5
     - -281.5
     - Coherent port -181.8, tag checker -94.4, AXI bridge -94.2, tag cache +55.7; the estimate meets the clock by
       1 ps
   * - A sent NAK counted where its half 0 goes to the PHY
     - -284.6
     - -284.6
     - Every other unit +36.9 or more; the estimate meets the clock by 1 ps
   * - The pass flags on the last gate of the coherent port's valid bits, the reset unit
     - -297.8
     - -297.8
     - AXI bridge -100.6, coherent port -38.4, tag cache -21.7; the estimate meets the clock by 5 ps
   * - The same, synthesis aiming at 85% of the period
     - +112.8
     - +112.8
     - Every other unit +157.4 or more; the estimate meets the clock by 381 ps
   * - The wait flops of the transmit queues built only where a source checks late, at the full period
     - -265.9
     - -265.9
     - Tag cache +17.8, every other unit +119.5 or more; the estimate meets the clock by 12 ps
   * - This release: the same, a replay restart at the next sequence number only while a replay runs, synthesis
       aiming at 85% of the period
     - +144.1
     - +144.1
     - Every other unit +250.0 or more; the estimate meets the clock by 344 ps

Every ``make synth`` run now has synthesis buffer each signal that reaches 16 or more data pins of registers and
macros (``SYNTH_PIN_TREES``, whose default is 16), as layout does. Without that, a register that drives a wide
select or a queue's write enables was timed through one unbuffered inverter, and the tag cache, the coherent port
and the AXI bridge came within 100 ps of the clock or past it in the run before. The macro pins do not rely on it:
every array of more than four macros drives its address, enable and write-data pins from copy registers, each
driving at most 16 macro pins and no logic (design specification, RAMs), and the tag cache's worst path no longer
starts at a macro address.

You time the packer alone with::

   make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc TOOL_THREADS=2

.. list-table:: The packer alone, ``make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc``
   :header-rows: 1

   * - Result
     - Value
   * - Cells, registers, area
     - 106,136 cells, 13,472 of them registers, 14,199 µm²
   * - Worst setup slack, total negative slack
     - +24.8 ps, none
   * - Synthesis estimate of the layout
     - Meets the clock with 209 ps to spare
   * - Worst endpoint
     - ``held_pick_q`` (+24.8 ps), from the credit flags ``crd_pk_avail`` through the requests, the sums ahead and
       the take

.. list-table:: Registers of the packer alone below +100 ps (ps)
   :header-rows: 1

   * - Register
     - Slack
   * - ``held_pick_q``
     - +24.8
   * - ``debit_q``
     - +67.3
   * - ``count_take_q``
     - +74.0
   * - ``taken_q`` of the arbiter
     - +74.3
   * - ``size_take_q``
     - +83.4
   * - ``stage_line_q`` of the line store
     - +95.7

The packer alone meets the clock, but six of its registers end within the +100 ps that a path needs to be taken as
safe, and this is a known issue. Every one of them is loaded by the take itself, and the take is the end of one path
through the fit: a head's request for each place of the heads and each outcome of the credit flags, the carry-save
sum of the requests ahead with the open frame's size, and one carry chain. The starts are the registered copies of the
last take, which select the open frame's size terms and room flags, and the credit flags. The frame entries' write
enables are decoded in the payload cycle from a registered copy of the take, and the arbiter forms the cost of a take
from its own copy and the registered costs of one and two heads. The debit and the line stage still decode the take
before their registers. The runs below were made on the way to this RTL, each on the packer alone and at the full
period, where the same RTL ended at -137.4 ps.

.. list-table:: Runs of ``make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc`` in this round (ps)
   :header-rows: 1

   * - RTL
     - Worst
     - Worst endpoint
   * - Heads picked by the packer's pop, payload written a cycle after the take, size in four terms selected by the
       take
     - -129.6
     - ``size_term_q``
   * - The room of each frame as one value, the sums ahead in carry-save form
     - -135.8
     - ``open_busy_q``
   * - Requests worked out for every place of the heads, the room in the first level of the sums ahead
     - -290.2
     - ``size_term_q``
   * - The room back in the last level, the credit flags gating the requests last
     - -139.6
     - ``size_term_q``
   * - Size terms and counts selected in the cycle after the take
     - -123.0
     - ``ent_write_q``
   * - Room flags prepared for every take, the room reduced with the size before the sums ahead
     - -234.0
     - ``size_pick_q``
   * - The size terms in the sums ahead, the pairs' sums added as a tree
     - -276.4
     - ``took_any_q``
   * - A new frame fitted both empty and behind the open frame's leftover slots
     - -171.4
     - ``took_line_q``
   * - Two copies of the size terms, the open frame's flags from the copy of the take, a one-hot debit copy for
       ``pk_crd_held``
     - -144.3
     - ``ent_write_q``
   * - The hold and the fast path taken out of the requests' room, not kept
     - -280.1
     - ``debit_q``
   * - Whether the last take added anything registered again, not kept
     - -149.5
     - ``debit_q``
   * - Write enables of the frame entries and the arbiter's cost decoded a cycle after the take, the new frame
       fitted as if the open frame were busy (the RTL of this release)
     - -137.4
     - ``debit_q``
   * - The same, with the fit's final carry chain written as a prefix tree, not kept
     - -184.3
     - ``count_take_q``
   * - The same as the last, with the size terms selected by a registered one-hot take of each pair, not kept
     - -208.3
     - ``count_take_q``
   * - This release with the one-hot select and without the prefix tree, not kept
     - -146.0
     - ``size_hot_q``
   * - This release with the heads selected by the pop before the credit flags apply, and both compares with the
       frame's line flag prepared, not kept
     - -141.2
     - ``fast_any_q``
   * - The same, with the idle fast path's registers loaded from the lone requester instead of the take, not kept
     - -143.5
     - ``debit_q``
   * - The same, with the one-hot select of each pair, not kept
     - -136.5
     - ``size_hot_q``
   * - The same, with the one-hot select of each source, not kept
     - -141.1
     - ``held_pick_q``
   * - The same as the one-hot select of each pair, with the prefix tree, not kept
     - -167.1
     - ``size_hot_q``
   * - Two size terms of four sources each, prepared for all 81 takes, not kept
     - -174.7
     - ``size_hot_q``
   * - The one-hot select of each pair with exact counts, not kept
     - -173.0
     - ``size_hot_q``
   * - This release with only the idle fast path's registers loaded from the lone requester, not kept
     - -135.5
     - ``count_take_q``
   * - This release, synthesis aiming at 85% of the period
     - +24.8
     - ``held_pick_q``

The packer's sources were synthesized alone in the same way: on the RTL before their transmit queues showed their
views from flops and on the RTL of the release before this one, both at the full period, and on the RTL of this
release. Before the views came from flops, every worst path ran from the packer's pop port through the select of the
heads to the ``*_pk_msg`` outputs.

.. list-table:: The sources alone, ``make synth TOP=<unit> SDC=pnr/qd_unit.sdc`` (ps)
   :header-rows: 1

   * - Unit
     - Heads selected by the pop
     - Views from flops, full period
     - This release
     - Worst endpoints of this release
   * - ``qd_cport``
     - -453.3
     - +83.1
     - +83.1
     - The ``cp_pk_valid`` outputs behind the pass flags (+83.1), the ``cp_pk_fit`` and ``cp_pk_msg`` outputs
       (+83.8), the response queue's count (+221.8)
   * - ``qd_axib``
     - -470.9
     - -75.0
     - +81.6
     - The ``ax_pk_valid`` and ``ax_pk_fit`` outputs (+81.6), the A_REQ queue's head payload (+212.0), the W
       walker (+273.0)
   * - ``qd_strm``
     - -330.5
     - +87.1
     - +89.7
     - The ``st_pk_valid`` and ``st_pk_fit`` outputs (+89.7), the receive queue (+580.1)

A flop output of the ``reg_out`` group ends 60 to 100 ps inside its 200 ps budget in these runs, because the flop and
the inverter after its QN pin take 120 to 140 ps without a port buffer. The A_REQ queue of ``qd_axib`` takes a write's
line request from the W walker's merge about 1.8 ns after the clock. At the full period its head payload missed by
75.0 ps and the W walker's mask by 62.7 ps, on RTL that differed from the run before (+36.6 ps) only by tied inputs of
its transmit queues. With synthesis aiming at 85% of the period both end above +200 ps. The bridge's layout meets the
clock (Layout and sign-off, Results).

Tag cache alone
~~~~~~~~~~~~~~~

``make synth TOP=qd_tagc SDC=pnr/qd_unit.sdc`` times the tag cache with the unit constraints. On the RTL before the paths below were
restructured it put both paths of the decode further from the clock than the whole-design run did, the data write
registers at -166.9 ps and the damaged-word plan at -27.5 ps. The worst path into each register behind the decode
started at the one-hot row register of a bank's mask RAM (``read_hot_q`` in ``qd_ram_1r1w``), which reached its
176 select inputs about 380 ps after its own output.
The check bits are now encoded in t5, the late double-error flags only select in t4, and the damaged-word table
picks its new word in t5 (Restructured paths). Two runs of the changed RTL, with ``SYNTH_NEAR_MARGIN`` at 100 and
400, gave the same netlist, a worst slack of +21.5 ps and no negative slack.

.. list-table:: Registers of the tag cache within 100 ps of the clock, and the registers that replaced them (ps)
   :header-rows: 1

   * - Register
     - Before
     - After
   * - ``data_wdata_t5`` of a bank (data write, check bits)
     - -166.9
     - +312.9
   * - ``mask_wdata_t5`` of a bank (mask write, check bits)
     - +24.9
     - +364.0
   * - ``word_first_t5``, ``word_held_t5`` of the damaged-word table, now ``word_new_t5``
     - -27.5
     - +199.7
   * - ``end_q_t5`` of a bank (lookup outcomes)
     - +15.1
     - +250.6
   * - ``free_first_t5``, ``clear_match_t5``, ``clear_same_t4``, ``insert_same_t4`` of the damaged-word table
     - +70.3 to +89.0
     - above +400
   * - ``op_t1`` of a bank (dispatch)
     - +89.0
     - +36.2
   * - ``dir_wdata_q`` of a bank (directory write data)
     - above +100
     - +89.6
   * - ``answer_atag`` of the waiting table
     - above +100
     - +79.9
   * - ``tags_q`` of the waiting table
     - above +119.6
     - +21.5

The logic into the last four registers had not changed. Their worst paths started at the input FIFO's read
pointer, the directory's repair flag of t3, the waiting table's answer flags and the lane picks of t6, and on each
of them synthesis left one gate driving 25 to 128 loads, with a slew of 370 to 560 ps. The output
``tc_flt_rop_busy`` (+84.5 ps) left the walker's busy flop through an inverter that also fed the walker's start.
These paths were then shortened as the table below shows, with no change of latency or throughput, and the tag
cache's unit test printed the same cycle counts and rates as before. On that RTL no register of the tag cache ends within 100
ps of the clock. The worst register is the damaged-word table's ``word_new_t5`` of one bank at +106.8 ps, on logic
that did not change.

.. list-table:: Second round of the tag cache alone (ps)
   :header-rows: 1

   * - Register or output
     - Before
     - After
     - Change
   * - ``tags_q`` of the waiting table
     - +21.5
     - +391.9
     - The lanes of t6 are picked and registered in t5, and the table decides in t5 which parks the fill of
       their cycle answers and builds their tags, from each lookup's chunk of the fill in t4
   * - ``op_t1`` of a bank
     - +36.2
     - +211.1
     - Each input FIFO entry carries whether it names the tag line of the entry ahead of it, and ``op_t1`` loads
       in every cycle instead of by the dispatch's valid
   * - ``answer_atag`` of the waiting table
     - +79.9
     - +332.7
     - The answer registers read and free their entries through one-hot picks
   * - ``dir_wdata_q`` of a bank
     - +89.6
     - +268.6
     - A copy of ``repair_t3`` of its own (``repair_write_t3``) selects the directory write registers
   * - ``tc_flt_rop_busy``
     - +84.5
     - +112.4
     - The walker stores busy as its complement (``idle_q``), so the pin leaves the flop's inverted output

Runs made between these changes put the miss buffers' state at -12.9 ps and the new park registers at +19.9
ps, on paths through the search for a free miss buffer and the select of a lane's chunk after the lane picks.
The miss buffers therefore keep their first free entry in flops, loaded from the next valid bits, and update their
entries through one-hot picks, and every lookup of t5 takes its chunk of the fill before the lanes are picked.

The runs above were made at the full period. In the run of this release, with synthesis aiming at 85% of the
period, every register of the tag cache ends at +208.7 ps or more. The other outputs that leave flops for other
units pass a flop and an inverter, as ``tc_flt_rop_busy`` did, and stay within 100 ps of their 200 ps budget:
``tc_flt_evt`` (+85.8 ps), ``tc_tx_look_ready`` (+88.3 ps, from the input FIFO's ready flop), ``tc_tx_acc_valid``
and ``tc_tx_done_valid`` (+92.1 ps) and ``tc_tx_done`` (+97.1 ps). They are listed as known issues.

Restructured paths
------------------

Every change below keeps the latency and throughput that the tests measure, and each was made after a run of
``make synth`` placed the path within 100 ps of the clock or past it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Change, and the path it shortened
   * - Tag cache
     - Every directory, mask and data macro pin is driven by a register of its own, loaded from the next state
       of the pipeline register that it copies, and the data rows are split into three RAMs so that no register
       drives more than 16 macro pins. The way chosen in t2, the result lanes of t6, the miss buffers' read and
       the write-back buffer's head, write pointer and merge source are kept one-hot, so no encoded pointer fans out to a wide select. The write-back
       buffer keeps in flops whether each pair of entries holds the same tag line, and merges each entry in place.
       The replacement tree of a set is written in t4 from registers loaded in t3, and the tree that t2 uses is read
       a stage ahead with the younger updates applied, and so are the valid and dirty bits of t2. The directory
       check of t2 only reaches flops. The waiting table picks its lowest and highest entries with trees of pairs,
       and frees them and picks their lane flags through one-hot picks. It decodes the park tickets a cycle ahead
       in two one-hot halves and registers the fill that it compares with its entries. The
       range walker subtracts in two cycles. A bank decodes the word of a lookup in t3 and clears damaged tags in t5,
       and the damaged-word table takes one new word an update, plans it a cycle ahead and loads its plan in every
       cycle. The read order FIFO takes each read's source a cycle after the request is chosen. The check bits of
       a written mask and data row are encoded in t5 rather than t4, a fill's merge and each lookup's outcome are
       prepared for a kept and a lost word so that the late double-error flags only select, and the damaged-word
       table registers the new words of its plan and picks the lowest in t5, with its entry selects loaded
       without the update's enable. The lanes of t6 are picked and registered in t5, and the waiting table decides and
       builds the answers to parks a cycle ahead and reads its answers through one-hot picks. Each input FIFO
       entry carries whether it names the line of the entry ahead of it, and ``op_t1`` loads in every cycle. A
       copy of the repair flag selects the directory write, the miss buffers keep their first free entry in flops,
       and the walker stores busy as its complement for the pin.
   * - Tag checker
     - The lookup pick is registered before the tag-line number, whose offset from the protected base is summed by a
       log-deep tree of carry pairs. The ticket table is written a cycle after the pick, a successor stops waiting a
       cycle after its predecessor is freed, and each bank's free row is searched with and without the row that it
       offers, so the late take only selects. A new request's wait flag is written by bank through the one-hot tail
       match. The read data queue's reserved-line count and output select start from flops. Each result lane checks
       both banks' fields and the entry's bank picks the outcome, a write's entry is decoded one-hot a stage early,
       and the field RAMs take their write a cycle after the take. The pick for ``mc_req`` is registered for the
       payload RAM's copied pins and searched with and without the registered pick, so the slot's load only selects.
   * - Packer
     - The pops and debits leave registers. The sources show the fit fields of their four oldest entries and the
       payload of their two oldest from flops, and the packer picks each source's heads by its own copy of the pop
       (design specification, Packer interfaces). Every place the pop can give the heads has its request worked
       out for each outcome of the credit flags, so the pop and the flags only select. The payload is written a
       cycle after the take under registered copies of the take. The take is fitted into the open frame, into a
       new frame and into a new frame behind the data slots that the open one leaves over, and the flit phase and
       the open frame's size select late. The sum ahead of each source is reduced with the open frame's size in
       carry-save form, and one carry chain gives the fit. The size is kept as four terms, each selected in the
       cycle after the take from the sums prepared for every take of a pair of sources, and the open frame's
       counts, rooms and flags are kept as their values before the last take with a copy of that take. Whether a
       head fits alone is looked up from compares made before the heads arrive. The balances are charged from the
       registered take, and the order of the sources comes from the registered balances.
   * - Credits
     - The count is stored before the packer's registered debit, also less one and less two, with flags for one to
       six credits, so the debit only selects. The owed counts and returns are prepared for both outcomes of the
       packer's return decision. The entries freed at the ports are registered before they reach the owed counts.
   * - Receive commit
     - The receive queues write each decoded pair into free rows from the unpacker's flops ahead of the accept, and
       the unpacker's registered accept commits it in the next cycle (design specification, Unpacker), so the link
       state machine's flush, the replay unit's accept and the slot decode end in the unpacker's registers. Each
       queue plans its stage, counts and reads for both outcomes of the commit, which only selects. Half 1's new
       lines are selected by comparing its own counts with the line number less half 0's registered count.
   * - Coherent port, AXI bridge, streams
     - Every transmit queue (``qd_txq``) shows the valid bits and fit fields of its four oldest entries and the
       payload of its two oldest from flops of their own, as they stood before the packer's registered pop, and the
       pop only selects their next state through four leave bits. Stale completions and read lines are refused at
       their push and dropped at the head, so the lookup by identifier no longer stands before the queue flags. An
       AXI line request's slot image is built before it is queued.
   * - Replay unit, link state machine
     - The grant to the packer, the empty and acknowledged flags and the sent ack are registered from the next
       state, and so are the link state machine's active and closed flags.
   * - AXI bridge
     - The lowest set bit is found by a prefix OR, a run's remaining beats are subtracted beside the compare, head,
       bad and busy flags are kept in flops, and a write's stop is decoded a cycle ahead of the issue. The far manager
       steps its W address from a span and alignment registered at the issue. The page
       crossing of the bad-burst check is made for every size at once, a FIXED write byte is read from the bus in one
       step, and a write takes lane 0 when a read arrives in the same cycle.
   * - Primitives
     - The two-lane FIFO prepares its count, flags and read pointers for every pop count and push step, and the
       receive queue plans its output stage for every pop count, so the pops only select. The receive queue
       decides its RAM reads from the stage's room before the pop, which a stage of six entries allows at two pops
       a cycle, so its RAM enables, addresses, pointers and counts do not wait for the pop. It counts the stage and
       the reads in flight as thermometer codes, so no adder stands behind the pop. The 1R1W RAM keeps the
       answering row one-hot. The receive queues drive the pins of their RAMs from copy registers
       (``qd_ram_1r1w_copy``). The replay buffer does the same through ``qd_ram_1p_copy``, with each read
       announced from the replay unit's next state.
   * - Register block
     - The counters add an increment registered a cycle earlier, and the fault address add is split at bit 24.

Unit runs of the receive commit
-------------------------------

The unpacker and the credit unit were synthesized alone with ``pnr/qd_unit.sdc`` (``make synth TOP=qd_rxup
SDC=pnr/qd_unit.sdc``), once on the RTL before the receive queues took their writes ahead of the accept and once
after. In the run before, the unpacker's valid flags, entries and credit return valid were in the default group.
``near.rpt`` lists no register in any of the four runs.

.. list-table:: Unit synthesis of the receive commit (ps)
   :header-rows: 1

   * - Unit
     - RTL
     - Worst register and its start
     - Worst output
   * - ``qd_rxup``
     - Before
     - +107.3, ``line_fourth_r3`` from half 1's line flags
     - +90.0, ``up_crd_partial``
   * - ``qd_rxup``
     - After
     - +245.2, ``pend_sel_r3`` from half 1's line flags
     - +90.0, ``up_crd_partial``
   * - ``qd_crd``
     - Before
     - +428.8, ``enough_q``
     - +57.5, ``crd_pk_avail``
   * - ``qd_crd``
     - After
     - +435.9, ``less_one_q``
     - +49.4, ``crd_pk_avail``

Every flop output of the unpacker, the new write, commit and return flags included, leaves its 200 ps budget with
90 to 98 ps, which is the time of the flop and its inverter. Synthesis's own estimate of the layout adds a port
buffer and puts them 34 ps past the budget, which holds for a flop output of any unit. A first run of the new RTL
joined the credit return valid with ``take_r4``, which drives the entry selects, and that port missed its budget by
35.8 ps, so the flop now carries the ``keep`` attribute. The same run had ``lane_head_r3`` at +80.8 ps, through
half 1's line counts, the add of half 0's count and the compare. The credit unit's owed counts now start from the
register of the freed entries and do not appear among its 200 worst endpoints. Its worst output is the credit flags,
a select by the packer's registered debit with a 350 ps budget, which the change does not touch.

The coherent port was synthesized alone in the same way, before and after, to see the receive queues from the
other side. Its transmit outputs to the packer miss their budget in both runs (-453.3 and -571.1 ps at
``cp_pk_msg``), and those paths are not part of this change.

.. list-table:: Receive side of ``qd_cport``, unit synthesis (ps)
   :header-rows: 1

   * - Registers
     - Before
     - After
     - Start of the worst path after
   * - Snoop queue (``u_rxq_snp``)
     - -151.6
     - -6.2
     - ``lsm_cp_link_reset``, through the host's flush of the queue into its flop RAM
   * - Request queue (``u_rxq_req``)
     - -7.3
     - +89.7
     - The request queue's head, through the home's issue and pop
   * - Line queue (``u_rxq_line``)
     - +250.0
     - -17.3
     - The request queue's head, through the home's issue and the pop of its line
   * - Response queue (``u_rxq_rsp``)
     - +253.6
     - +31.0
     - ``up_rx_commit``, through the shown head, the port's pop and the stage's plan
   * - Home trackers (``u_home``)
     - +1.8
     - +183.9
     - The request queue's head, into ``req_old_q``

The commit now reaches the pops, because a committed entry shows in its commit cycle and the port pops it in the
same cycle. In the unit synthesis of this release's RTL the stage registers of the line, snoop and response queues
end at +365.4, +203.4 and +273.0 ps, so these figures too move between runs of nearly the same logic.

What was not run
----------------

These figures are synthesis of the whole design at the slow corner only, with no wire timed from a layout.
Placement, routing, hold, the fast corner and the recovery and removal of the asynchronous resets are checked unit by
unit by ``make pnr``, as Layout and sign-off describes. Other threshold voltages were not tried, and the whole design
was not laid out.
