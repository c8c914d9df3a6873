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
clock tree and port buffers, and the two can differ by hundreds of ps. Synthesis gives spare time back as area, so the slack of a path that is not the worst can move by 100 ps or more from one run to
the next with no change to its RTL. A path is therefore taken as safe only at +100 ps or more.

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
     - Outputs selected after flops by a ``reg_in`` port, which is a registered pop or debit of the packer
     - Output 1,733 ps
     - 350 ps
   * - ``sel_in``
     - Inputs driven by a ``sel_out`` port (the source heads and the credit flags at the packer)
     - Input 350 ps
     - 1,733 ps
   * - Others
     - Every other port but ``clk``
     - Input and output 417 ps
     - 1,666 ps

At the slow corner a flop, the inverter after its QN pin and the port buffer that layout adds take about 160 ps,
and the clock reaches the launching flop up to 20 ps after the reference flop, so a flop output is given 200 ps. A
select after it is given 150 ps more. Every port has a minimum delay of 42 ps. You time a unit alone with its
groups by ``make synth TOP=qd_lsm SDC=pnr/qd_unit.sdc``, which is how ``make pnr`` synthesizes it. The packer and
its sources are grouped for the registered interface of Design, Packer interfaces, with the credit flags
``crd_pk_avail``.

The outputs to other units below are not driven straight from a flop, so they and the inputs that they drive keep
the default budget.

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
     - Gate the CRC checker's r3 flags. A register would add a cycle to the receive latency.
   * - ``qd_rply``
     - ``rp_pk_grant_s1``
     - Compares the stored flits with the buffer size after the flops of the stored range. A registered grant
       must be prepared for every take, ack and replay start of the cycle before, which is not done yet.
   * - ``qd_rxup``
     - ``up_rx_valid``, ``up_rx_ent``, ``up_crd_ret_valid``, ``up_lsm_bad_encoding``
     - The commit of r3 gates these with the accept decision, and the entries of r3 and r4 are selected by
       ``take_r4``. A register would add a cycle to the receive latency.
   * - ``qd_tagx``
     - ``tx_cp_cmp_valid``, ``tx_cp_cmp``, ``tx_cp_rdat_valid``, ``tx_cp_rdat``
     - Merge the memory controller's completions and read data with the checker's own. A register would add a
       cycle to every completion and read at the home.
   * - ``qd_txpk``
     - ``pk_src_pop``, ``pk_crd_debit``, ``pk_crd_held``, ``pk_crd_ret_taken``
     - The take, being changed to registers
   * - ``qd_crd``
     - ``crd_pk_credit``, ``crd_pk_ret_pending``
     - A count with the debit applied, being changed to registered flags, and a reduction of the owed counts
   * - ``qd_cport``
     - ``cp_pk_valid``, ``cp_pk_msg``, ``cp_crd_free``, ``cp_crd_avail``, ``cp_lsm_idle``, ``cp_lsm_overflow``,
       ``mc_req_valid``, ``mc_req``, ``mc_cmp_ready``, ``mc_rdat_ready``
     - Queue heads after the pop logic, being changed to heads selected by a registered pop, and sums and gates
       of queue state
   * - ``qd_axib``
     - ``ax_pk_valid``, ``ax_pk_msg``, ``ax_crd_free``, ``ax_lsm_idle``, ``ax_lsm_overflow``
     - The same as in ``qd_cport``
   * - ``qd_strm``
     - ``st_pk_msg``, ``st_crd_free``
     - The same as in ``qd_cport``

``rp_pk_plan_s1`` and ``rp_cc_half1_s3`` leave the flit phase flop, which also selects the halves, and they reached
their ports 206 ps after its clock at WC, so they keep the default budget too. Synthesis merges a copy of the flop
with it.

The top level also joins unit outputs by gates of its own: the freed and free entries of the receive queues, the
overflow flags, the quiet flag of low power, and the range operation with the role. Their inputs keep the default
budget.

Results
-------

The figures below come from one run of ``make synth`` on the RTL of this release (the run that ``make gls``
makes). It has 845,827 cells and 138,693 register bits, an area of 233,249 µm² with 445 macros (440
``fakeregfile_64x64`` and 5 ``fakeram7_256x256``), a worst setup slack of -805.4 ps and a total negative slack of
-134,965 ps. Its own estimate of the layout meets the clock with 108 ps to spare. The clock is missed, and this is a
known issue. A run one change earlier, differing only in the packer's fit, gave -820.4 ps, with the packer at
-71.6 ps and the AXI bridge at -158.8 ps.

.. list-table:: Worst setup slack into each unit, whole design, ``make synth`` (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint and its start
   * - ``qd_tagc``
     - -805.4
     - ``plru_tree_t2`` of a bank, from a set bit of ``op_t3`` through one inverter that also drives 64 macro
       address pins
   * - ``qd_axib``
     - -184.5
     - ``count_q`` of the response transmit queue, from the coherent port's request head flags through the packer's
       take
   * - ``qd_txpk``
     - -134.2
     - ``buf_count_q``, from the same head flags through the take
   * - ``qd_cport``
     - -130.6
     - ``rd_q`` of the snoop transmit queue, from the same head flags through the take
   * - ``qd_crd``
     - -76.8
     - ``debit_q``, from the same head flags through the take
   * - ``qd_strm``
     - -48.4
     - ``valid_q`` of the transmit queue, from the same head flags through the take
   * - ``qd_tagx``
     - +123.0
     - ``look_out_q`` of the tracker, from the protected base
   * - ``qd_flt``
     - +151.6
     - ``cnt_q`` of the tag counters
   * - ``qd_crc``
     - +197.6
     - ``tx_part_s4``, the first transmit stage, from the replay unit's flit phase
   * - ``qd_rxup``
     - +219.7
     - ``new_pool_r3``, from the half decode
   * - ``qd_lsm``
     - +431.1
     - The idle timer of low power
   * - ``qd_rply``
     - +462.4
     - The replay buffer's read error flag, from the macro
   * - Outputs
     - +253.2
     - ``apb_prdata``

The tag cache's failing registers (``near.rpt`` lists 17 groups of them between -805 and -361 ps) all start at a
set or row address bit of a bank's t3, t4 or t5 registers. Each such bit reaches the address pins of the bank's 48
mask and data macros, which stand four rows deep since the 1R1W wrapper stopped using ``fakeregfile_128x64``, and
synthesis leaves the tree to those pins unbuffered while its inverter also drives the bank's forwarding compares.
A run of the tag cache's last changes before the wrapper change, with these RAMs two rows deep, gave the tag cache
+115.5 ps. A run of ``make synth SYNTH_PIN_TREES=16``, in which synthesis buffers every signal that reaches 16 or
more data pins of registers and macros, gave the tag cache -17.9 ps on the RTL before the last changes to the AXI
bridge and the queues (worst slack -354.8 ps, in the tag checker and the packer's take), and the laid-out tag cache
meets the clock at both corners (Layout and sign-off).

Since that run, every macro pin of the tag cache is driven by a register that only macros read, at most 16 macro
pins a register (design specification, Tag cache, Arrays). ``make synth TOP=qd_tagc`` gave a worst setup slack of
-945.8 ps before this change (-253,015 ps in total, the worst at the write-back buffer's line compare from a set bit
of t5 that synthesis had joined with the data RAMs' write address) and +74.6 ps after it, with no negative slack.
Below +100 ps, after it, are only 9 bits of the directory's write data (+88.6 ps, from the set of t2 through the
victim choice) and 9 bits of the waiting table's tags (+74.6 ps, a path that the change did not touch).

Both paths are now shorter. A bank reads the valid and dirty bits of t2 in t1, and the waiting table decodes the
park tickets in t5. Two later runs each put another path of the waiting table within 100 ps of the clock, and both
were shortened in turn: the pick of a lane flag by the binary ready index (+68.1 ps), now made through the one-hot
picks, and the compare of the fill with every entry (+79.4 ps), now made from the table's own registers. With all of
these changes, ``make synth TOP=qd_tagc`` gives a worst setup slack of +99.2 ps with no negative slack. The directory's
write data and the waiting table's tags are no longer among the paths that ``near.rpt`` lists, and the worst path
into the waiting table is +198.3 ps. The one path that it lists is a bit of a bank's data write register (+99.2 ps),
which runs from the data macros through the SECDED decode, the merge and the encode of t4. That path and the
damaged-word table's plan of t4 (``word_first_t5`` and ``word_held_t5``), which starts at the same decode, moved by
about 100 ps between runs on RTL that does not change them: 94 to 140 ps for the first, and 12 ps, 64 ps and over
100 ps for the second. Neither has been shortened yet. The whole design has not been synthesized again on this RTL.

A later whole-design run put a bank's ``op_t1`` and directory read address copies at +52.1 and +50.7 ps, from the
ticket of a waiting table pick, whose register synthesis shares with the row select of the park RAMs, through the
bank bits of the read data and the dispatcher. The dispatcher now takes the bank of each pick from flops (design
specification, Tag cache, Lookups). With that change ``make synth TOP=qd_tagc`` gives +73.2 ps, again at a bit of
the data write register, and the worst path into ``op_t1`` starts at the input FIFO with +204.3 ps. The unit run
did not show the old path before the change either, so only a whole-design run can confirm it.

``make synth TOP=qd_tagx`` gave -122.0 ps at the tracker's ``need_mem_q`` once the read data queue had copied pins.
The path ran from a result lane's bank bit through the select of the field RAMs' output, the compare, and the decode
of the entry number into the write flags of all 64 entries. With the changes listed below it gives +130.6 ps and no
path under +100 ps, the worst at a wait flag from the request port. ``make synth TOP=qd_rply`` gives +162.6 ps with
the replay buffer's copied pins, the worst at the address copies, from the acknowledged base through the restart
and the next send position.

The other failing paths run through the packer's take: from the open frame's size, the credit debit or a queue
head through the fit and the take, into the pops of the transmit queues, the credit unit's debit and the packer's own counts. The pops
reach the queues 1,890 to 2,020 ps after the clock edge, and each queue adds three to six gates. The fixes not yet
made are these: take the flag that the open frame is over a flit from the carry-out of the size's carry-save terms,
give the packer registered credit flags (at least one and at least two) in place of the count, and give each
transmit queue a pop that arrives registered with the next state of every take prepared.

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
       cycle. The read order FIFO takes each read's source a cycle after the request is chosen.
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
     - The take is fitted into the open frame and into a new frame, and the flit phase selects late. The open frame's
       size is kept in carry-save form, and the rooms come from its terms with one carry chain. Whether a head fits
       alone is looked up from compares made before the heads arrive. Lines go through a staging register, the
       balances are charged from the registered take, and the order of the sources comes from the registered
       balances.
   * - Credits
     - The debit is registered and applied a cycle after the take. The count is also stored less one and less two,
       so the registered debit only selects, and the owed counts and returns are prepared for both outcomes of the
       packer's return decision.
   * - Coherent port
     - Completions and read lines enter the transmit queues with a stale bit, so the lookup by identifier no longer
       stands before the queue flags. The host's and the home's pops clear the identifier tables a cycle later. The
       line, mask and stale flags of the transmit queue heads are kept in flops (``qd_cport_head``).
   * - AXI bridge
     - The lowest set bit is found by a prefix OR, a run's remaining beats are subtracted beside the compare, head,
       bad and busy flags are kept in flops, and a write's stop is decoded a cycle ahead of the issue. The page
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

What was not run
----------------

These figures are synthesis of the whole design at the slow corner only, with no wire timed from a layout.
Placement, routing, hold, the fast corner and the recovery and removal of the asynchronous resets are checked unit by
unit by ``make pnr``, as Layout and sign-off describes. Other threshold voltages were not tried, and the whole design
was not laid out.
