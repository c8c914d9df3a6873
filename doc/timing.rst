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
groups by ``make synth TOP=qd_lsm SDC=pnr/qd_unit.sdc``, which is how ``make pnr`` synthesizes it. The packer, its
sources and the credit unit are grouped for the registered interface of Design, Packer interfaces: the pops and
debits leave packer registers, and the heads and credit flags are selected by them after flops.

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
     - Gate the CRC checker's r3 flags. They end in registers of the unpacker, and a register here would add a
       cycle to the receive latency.
   * - ``qd_rxup``
     - ``up_rx_ent``
     - The entries of r3 and r4 are selected after flops by ``take_r4``, the registered accept of the flit's first
       cycle
   * - ``qd_tagx``
     - ``tx_cp_cmp_valid``, ``tx_cp_cmp``, ``tx_cp_rdat_valid``, ``tx_cp_rdat``
     - Merge the memory controller's completions and read data with the checker's own. A register would add a
       cycle to every completion and read at the home.
   * - ``qd_txpk``
     - ``pk_crd_ret_taken``
     - The plan cycle's decision to send a flit, which the credit unit only uses to select between the returns
       prepared for both outcomes
   * - ``qd_crd``
     - ``crd_pk_ret_pending``
     - A reduction of the owed counts and the registered frees
   * - ``qd_cport``
     - ``cp_crd_free``, ``cp_crd_avail``, ``cp_lsm_idle``, ``cp_lsm_overflow``, ``mc_req_valid``, ``mc_req``,
       ``mc_cmp_ready``, ``mc_rdat_ready``
     - Sums and gates of queue state, the free counts after the unpacker's commit, and the home's request pair and
       readies toward the tag checker. A register would add a cycle to the home's request path
   * - ``qd_axib``
     - ``ax_crd_free``, ``ax_crd_avail``, ``ax_lsm_idle``, ``ax_lsm_overflow``
     - Sums and gates of queue state, and the free counts after the unpacker's commit
   * - ``qd_strm``
     - ``st_crd_free``, ``st_crd_avail``
     - The freed entries of the receive queue, and its free count after the unpacker's commit

``rp_pk_plan_s1`` and ``rp_cc_half1_s3`` leave the flit phase flop, which also selects the halves, and they reached
their ports 206 ps after its clock at WC, so they keep the default budget too. Synthesis merges a copy of the flop
with it. ``rp_pk_grant_s1`` is a registered grant gated by the link state machine's active and flush flags, and it
keeps the default budget as well.

The top level also joins unit outputs by gates of its own: the freed and free entries of the receive queues, the
overflow flags, the quiet flag of low power, and the range operation with the role. Their inputs keep the default
budget.

Results
-------

The figures below come from one run of ``make synth`` on the RTL of this release (the run that ``make gls``
makes). It has 999,048 cells and 183,834 register bits, an area of 258,091 µm² with 445 macros (440
``fakeregfile_64x64`` and 5 ``fakeram7_256x256``), a worst setup slack of -144.2 ps and a total negative slack of
-5,194 ps. Its own estimate of the layout meets the clock with 86 ps to spare. The clock is missed, and this is a
known issue. Every unit but the packer meets it, and the packer's failing paths all run through its take.

.. list-table:: Worst setup slack into each unit, whole design, ``make synth`` (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint and its start
   * - ``qd_txpk``
     - -144.2
     - ``buf_count_q``, from a read pointer of the coherent port's response transmit queue through the head, the fit
       and the take
   * - ``qd_cport``
     - +58.4
     - The data transmit queue's write pointer, from the ``mc_rdat`` pins through the tag checker's read data and
       the home's read-data path
   * - ``qd_tagc``
     - +80.0
     - A bank's data write register of t5, from the data macros' read through the SECDED decode, the merge and the
       encode
   * - ``qd_crd``
     - +86.8
     - ``owed_q``, from the AXI bridge's response receive queue through its freed entries
   * - ``qd_axib``
     - +141.0
     - The read table's walk state, from the read-data receive queue's head
   * - ``qd_flt``
     - +147.1
     - The tag registers' counters
   * - ``qd_rply``
     - +178.1
     - The registered grant, from the stored range
   * - ``qd_rxup``
     - +183.8
     - ``new_pool_r3``, from the half decode
   * - ``qd_tagx``
     - +265.5
     - A tracker wait flag, from the coherent port's request receive queue
   * - ``qd_crc``
     - +528.8
     - ``tx_part_s4``, from the replay unit's sequence number
   * - ``qd_strm``
     - +614.7
     - The receive queue's write pointer, from the unpacker's commit
   * - ``qd_lsm``
     - +799.5
     - ``active_q``, from the drain state of low power
   * - Outputs
     - +262.6
     - ``apb_prdata``

Below +100 ps, ``near.rpt`` also lists the coherent port's data transmit queue entries (+91.9 ps), the damaged-word
table's plan of t4 in the tag cache (+95.2 ps), which starts at the same decode as the data write register, and the
credit unit's owed counts (+86.8 ps). These paths are not shortened, and they are listed as known issues. The tag
cache's two paths moved by about 100 ps between runs on RTL that did not change them.

The packer's take is the one path that misses. Its registers (``buf_count_q``, ``open_count_q``, ``open_busy_q``,
``open_line_q``, ``used_take_q``, the arbiter's ``cost_q`` and ``taken_q``, the line stage and ``debit_q``) end
between -144 and -31 ps. The path starts at a source's read pointer, reads the head through the queue's entry
select and the packer's registered pop, and then runs the fit against the rooms of the open frame and the take,
about 1.85 ns of logic after the head. The other start is the open frame's size, whose nine registered terms are
reduced before the rooms. The packer gave between -76.4 ps and -261.3 ps in the whole-design runs of this round, three
of them on the same packer RTL, so the result moves by about 200 ps from run to run. Synthesis rebuilds the fit's sums differently each time and gives
spare time back as area elsewhere, while its estimate of the layout meets the clock in every run. Rewriting each
room of the open frame as one sum of the nine terms, so that synthesis builds one carry network for each, gave
-223.3 ps and was not kept.

.. list-table:: Runs of ``make synth`` in this round, whole design (ps)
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
   * - This release, with the fit's room of a cost selected by compare
     - -144.2
     - -144.2
     - Trees of 16 or more pins buffered, every other unit +58.4 or more

Every ``make synth`` run now has synthesis buffer each signal that reaches 16 or more data pins of registers and
macros (``SYNTH_PIN_TREES``, whose default is 16), as layout does. Without that, a register that drives a wide
select or a queue's write enables was timed through one unbuffered inverter, and the tag cache, the coherent port
and the AXI bridge came within 100 ps of the clock or past it in the run before. The macro pins do not rely on it:
every array of more than four macros drives its address, enable and write-data pins from copy registers, each
driving at most 16 macro pins and no logic (design specification, RAMs), and the tag cache's worst path no longer
starts at a macro address.

The fix not yet made for the packer is to give the fit its head fields from flops of their own in each source,
selected by the registered pop, rather than through the read of the queue's entries, and to keep the open frame's
size as fewer terms.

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
     - The pops and debits leave registers, and the sources and the credit unit select their next heads and flags
       by them (design specification, Packer interfaces), so the take ends in the packer's own registers. The fit
       reads credit as flags. The take is fitted into the open frame and into a new frame, and the flit phase
       selects late. The open frame's size is kept in carry-save form, the room left after every cost is taken from
       its terms before the heads arrive, and the flag that the frame is over a flit is the sign of the flit's room.
       Whether a head fits alone is looked up from compares made before the heads arrive. Lines go through a
       staging register, the balances are charged from the registered take, and the order of the sources comes
       from the registered balances.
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
     - Every transmit queue (``qd_txq``) keeps its entries and pointers as they stood before the packer's registered
       pop and selects its heads by it. Completions and read lines enter the transmit queues with a stale bit, so
       the lookup by identifier no longer stands before the queue flags. An AXI line request's slot image is built
       before it is queued.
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
same cycle. The stage registers of the line, snoop and response queues remain within 100 ps of the clock or past it
in unit synthesis, and this is a known issue.

What was not run
----------------

These figures are synthesis of the whole design at the slow corner only, with no wire timed from a layout.
Placement, routing, hold, the fast corner and the recovery and removal of the asynchronous resets are checked unit by
unit by ``make pnr``, as Layout and sign-off describes. Other threshold voltages were not tried, and the whole design
was not laid out.
