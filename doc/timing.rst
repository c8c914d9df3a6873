Timing
======

The adapter is synthesized whole for ASAP7 at the slow corner (RVT cells, SS libraries) against its one clock of
480 MHz (2,083 ps). The constraints are in ``syn/qd_top.sdc``. Every input and output has a delay of a fifth of the
period, and the only exception is the false path from ``rst_n``, which the reset synchronizer takes at any time.
Synthesis keeps a RAM wrapper of up to 4,096 bits in flops and maps a larger one to the platform's ``fakeram7`` and
``fakeregfile`` macros.

Running synthesis
-----------------

You run synthesis of the whole design with::

   make synth

The reports are written to ``build/synth``, and the log ends with the worst setup slack and the worst endpoint of
each unit. ``tools/README.rst`` lists the report files. The slacks are taken from the netlist with an ideal clock
and with wire loads estimated from fan-out. Synthesis also prints its own estimate of the layout, with wires, clock
tree and port buffers, and that estimate can differ in either direction.

Note that synthesis gives spare time back as area. The slack of a path that is not the worst one can therefore
move by 100 ps or more after a change elsewhere in the design. The unpacker header selection moved from +204 ps to
-70 ps in this way before it was pipelined, with no change to its RTL.

Results
-------

The figures below come from one run of ``make synth`` on ``rtl/qd.f``.

.. list-table:: Totals
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 232,910
   * - Register bits
     - 41,724
   * - Area, macros included
     - 57,945 µm²
   * - Macros
     - 47 (24 ``fakeregfile_128x64``, 18 ``fakeregfile_64x64``, 5 ``fakeram7_256x256``)
   * - Worst setup slack
     - -21.7 ps
   * - Total negative slack
     - -33.6 ps over 3 endpoints
   * - Margin by the layout estimate of synthesis
     - +29 ps

Each unit has two figures. The first is the worst path that ends in the unit and starts elsewhere (another unit or
an input port), and the second the worst path that starts and ends in it. The primitives are the FIFOs, receive
queues and RAM wrappers of ``rtl/prim`` wherever they are instantiated. Every worst endpoint is the data pin of a
flop. The worst macro input pin (``wdata_in`` of a request queue macro) has 229.1 ps and the worst output port
(``apb_prdata``) 486.6 ps.

.. list-table:: Worst setup slack by unit (ps)
   :header-rows: 1

   * - Unit
     - Into
     - Inside
     - What limits it
   * - ``qd_cport``
     - 206.0
     - 360.3
     - Request queue head through the home's issue decision into the counters of old entries
   * - ``qd_txpk``
     - 342.5
     - 327.7
     - Slot placement of the queue heads, arbitration and the write enables of the frame buffers
   * - ``qd_rply``
     - 314.9
     - 406.9
     - SECDED check of the replay buffer read data, from the macro clock
   * - ``qd_crc``
     - 558.0
     - 1,178.7
     - Half selection in the replay unit followed by the first CRC stage
   * - ``qd_rxup``
     - 427.3
     - 257.3
     - Data slot numbering of half 0, and the header selection by prefix counts
   * - ``qd_crd``
     - -21.7
     - 249.9
     - Debit from the packer's take followed by the credit adder
   * - ``qd_lsm``
     - 663.3
     - 471.3
     - State decode into the credit initialization index
   * - ``qd_flt``
     - 591.3
     - 577.0
     - Error counter increment, and the APB address decode
   * - Primitives
     - 25.1
     - 36.3
     - Memory-controller read data through the home's stale filter into the transmit data queue, and the
       request queue head through the issue decision into the line queue's pop

RAM mapping
-----------

Each receive queue has two banks, one for even entries and one for odd ones. The replay buffer holds 128 halves of
16 SECDED words of 72 bits.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words a bank
     - Bits a bank
     - Mapping
   * - Replay buffer (``qd_rply``)
     - 128
     - 147,456
     - 5 ``fakeram7_256x256``
   * - Request queue (``u_rxq_req``)
     - 128
     - above 4,096
     - 3 ``fakeregfile_128x64`` a bank
   * - Line A queue (``u_rxq_line``)
     - 128
     - above 4,096
     - 9 ``fakeregfile_128x64`` a bank
   * - Line B queue (``u_rxq_hdat``)
     - 32
     - above 4,096
     - 9 ``fakeregfile_64x64`` a bank
   * - Response queue (``u_rxq_rsp``)
     - 128
     - 2,432
     - Flops
   * - Snoop queue (``u_rxq_snp``)
     - 32
     - 1,856
     - Flops

Every wrapper above 4,096 bits became macros. The largest flop arrays left are the packer's two frames and its line
staging register (about 15,000 bits in all), which are read in parallel by the flit image or written whole every
cycle, and the transmit queues of the coherent port.

Known issues
------------

The figures above come from the first full run. The credit unit was then changed to select its count by the late
debit among sums prepared in advance, which was the fix proposed for its paths, and ``make synth`` was run again on
the changed design. That second run is worse, and the clock is still missed. The table lists its failing units, with
the best figure of the two runs in the last column.

.. list-table:: Second run of ``make synth``
   :header-rows: 1

   * - Unit
     - Worst endpoint
     - Slack (ps)
     - Best of both runs (ps)
   * - ``qd_crd``
     - ``credit_q[39]``, from the replay unit's flit phase through the packer's take and debit
     - -121.9
     - -21.7
   * - ``qd_cport``
     - ``u_txq_dat.entry_q[3]``, from ``mc_rdat`` through the home's stale-identifier filter into the transmit
       data queue
     - -90.2
     - 25.1
   * - ``qd_txpk``
     - ``buf_msg_q``, from the flit phase through placement into the frame buffer write enables
     - -73.6
     - 327.7

The second run has 229,768 cells and 41,724 register bits, a worst slack of -121.9 ps and a total negative slack of
-42,287 ps, most of it on the transmit data queue of the coherent port. Its own estimate of the layout meets the
clock with 8 ps to spare. The fixes not yet made are these: register the memory-controller completion inputs ahead of
the stale-identifier lookup, or let the lookup qualify only the queue's push count; and apply the packer's debit one
cycle later in the credit unit and let the packer subtract its own debit of the previous cycle. The packer has been
rebuilt since that run, and its paths are described below.

The packer alone
----------------

The packer takes from every source in one cycle, so its take is a sum over the arbitration order followed by a
compare, and its plan is a set of sums over the frame's counts. These choices shorten both:

- The take is fitted twice, into the open frame and into a new frame, and the flit phase selects the result, so
  ``rp_pk_plan_s1`` only drives the last multiplexer.
- The open frame's size is kept as a base and each source's cost of the last take, summed at the start of the next
  cycle. Nothing is added after the take except the per-source count.
- Whether a head fits alone is judged against the room left before the last take, which is kept in flops, so the
  exact size only meets the adder tree at the final compare.
- Lines go through a staging register before they are written into the frame, so the line write enables come from
  registers. The balances of the arbiter are charged from the registered take for the same reason.
- Both frames are laid out every cycle and the planned one is chosen late. The plan registers where each run of
  messages starts, and the slots are decoded from that in the cycle that multiplexes them.

You synthesize the packer alone with ``make synth TOP=qd_txpk``. Its inputs and outputs then carry the delays of the
full design's constraints (a fifth of the period each), which leaves 1,249 ps from a queue head or a credit count to
the pops and debits. Inside the adapter the queue heads come from flops, and the credit count from the credit
unit's subtraction of its registered debit, which the input delay of the packer's own run stands for.

.. list-table:: The packer and the credit unit alone, slow corner, 480 MHz, last run
   :header-rows: 1

   * - Figure
     - ``qd_txpk``
     - ``qd_crd``
   * - Cells
     - 113,768
     - 2,023
   * - Register bits
     - 17,653
     - 342
   * - Area
     - 15,527 µm²
     - 293 µm²
   * - Worst setup slack, to an output
     - +59.7 ps (``pk_crd_debit``, from the line flag of a queue head through the take)
     - +1,124.6 ps (``crd_pk_credit``)
   * - Worst setup slack, to a flop
     - +163.8 ps (``plan_base_q``)
     - +379.1 ps (``pending_q``, from ``lsm_crd_snap``), +546.5 ps into ``credit_q``
   * - Margin by the layout estimate of synthesis
     - +71 ps
     - +437 ps

You synthesize the credit unit alone with ``make synth TOP=qd_crd``. The path from a queue head through the take to
the pops and debits moves by about 50 ps from run to run. Earlier runs of the packer alone, before the debit was
registered, gave -19.6 ps, +34.1 ps and, at high effort, -74.0 ps on the same path.

The take used to feed the debit into the credit unit's adder in the same cycle, and in two runs of ``make synth`` on
the whole design the credit unit's ``credit_q`` missed the clock by 70 to 185 ps on that path. The credit unit now
registers the debit and applies it a cycle later, and it shows the packer the stored count less the registered
debit, so the take ends at a register in both units. The packer adds each debit to its frame's held count a cycle
later for the same reason. The largest flop arrays of the packer are the head entries of the two frames (eight
sources with four entries each), the line staging register and the eight line entries.

Full design with the tag path, AXI and stream
---------------------------------------------

After the tag checker, the tag cache, the AXI bridge, the stream unit, low power and the new packer were added,
``make synth`` was run twice on the whole design. The first run had a worst slack of -1,067.1 ps, in the tag cache's
replacement state. The units then pipelined their worst paths, and the second run, whose figures the table gives,
has 678,747 cells, 123,488 register bits, an area of 172,418 µm² with the macros, a worst setup slack of -885.5 ps
and a total negative slack of -131,747 ps. Its own estimate of the layout meets the clock with 85 ps to spare, so
most of the gap is the wire-load estimate of the netlist report. The clock is missed, and this is listed as a known
issue with the best figure of the two runs, -885.5 ps.

.. list-table:: Worst setup slack into each unit, second run with every unit (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint
   * - ``qd_tagc``
     - -885.5
     - ``way_t3`` of a bank, the victim or hit way chosen in t2
   * - ``qd_crd``
     - -142.0
     - ``credit_q``, the packer's take and debit into the credit adder
   * - ``qd_txpk``
     - -91.2
     - ``held_q``, the held-debit counts of the frames
   * - ``qd_axib``
     - -87.4
     - ``ent_walk_q`` of the read side's burst table
   * - ``qd_tagx``
     - -70.1
     - ``look_out_q``, the lookup register loaded from the tracker's pick
   * - ``qd_cport``
     - -61.2
     - ``valid_q`` of the response transmit queue
   * - ``qd_flt``
     - -42.4
     - ``cnt_q`` of the tag counters
   * - ``qd_strm``
     - 0.6
     - ``valid_q`` of the transmit queue
   * - ``qd_rxup``
     - 233.9
     - A header register of a pool
   * - ``qd_rply``
     - 430.4
     - The replay buffer's corrected flag
   * - ``qd_lsm``
     - 469.3
     - The low-power idle timer
   * - ``qd_crc``
     - 491.6
     - A part register of the second transmit stage

Synthesized alone, the tag cache reached -110.6 ps (``make synth TOP=qd_tagc``), the tag checker +14.2 ps
(``make synth TOP=qd_tagx``), the AXI bridge -50.3 ps (``make synth TOP=qd_axib``) and the packer -19.6 ps, so the
full design's paths through these units are longer than their own runs show. The tag units, the AXI bridge, the
packer, the credit unit, the coherent port and the register block were changed since, as the next sections
describe.

The tag units alone
-------------------

You synthesize the tag cache and the tag checker alone with::

   make synth TOP=qd_tagc
   make synth TOP=qd_tagx

Their inputs and outputs then carry the delays of the full design's constraints. Each unit should meet the clock
alone with at least 50 ps to spare, because the whole design adds wire load. These changes were made for timing:

- The tag cache registers the way chosen in t2 also as a one-hot vector. The forwarding into t2, the victim's tag,
  the new directory row and the valid bits use it, so the way flops drive no decoder and few loads. A run in
  which the way flops drove the forwarding decoders directly missed by 780 ps at ``walk_line_t3``, almost all of
  it in unbuffered fan-out.
- The fill's tag line and way are copied into flops beside the fill register, so the dispatcher no longer indexes
  the miss buffers.
- The waiting table picks its lowest and highest entries with trees of pairs, keeps answered lookups in flops of
  their own, and reloads a pick register a cycle after the dispatcher takes it.
- The range walker subtracts the low and high halves of the range in two cycles.
- The tag checker registers its lookup pick (line address and tag fields) before the tag-line number is computed,
  subtracts the protected base in two halves with the high half computed for both borrows, registers the
  protected base, and carries the known flag of its read data in the skid register.
- The row forwarding of t4 selects word by word, and the select of t6 also holds the row's write enable. Copies of
  the select flops for each word were tried, but synthesis joins equal flops, and the run with a single pair was
  better.
- The encode of t4 selects only the check bits of a damaged word. The decoder flips no bit of a word with a double
  error, and nothing is merged into such a word, so its data bits are already the raw ones.
- The dirty bits are written through a one-hot set and way registered in t4, instead of the binary way of t5,
  which drove every dirty bit of the bank through one unbuffered inverter.
- The result lanes of t6 are picked a cycle ahead from the valid bits of t5, as one-hot flops, so the outcomes of
  the banks reach the waiting table through an AND-OR instead of a priority chain.
- The fill register of the write-back buffer loads every cycle and chooses its line by the port's read valid
  alone. A copy from an entry waits in any cycle with read data.
- The read order FIFO takes each read's source a cycle after the request is chosen.
- The write-back buffer compares every entry's line with every miss buffer first, and then walks the matches from
  the head to find the youngest entry, with no age subtraction behind the compare.

.. list-table:: The tag units alone, slow corner, 480 MHz, last runs
   :header-rows: 1

   * - Unit
     - Effort
     - Worst setup slack (ps)
     - Worst endpoint
     - Cells
   * - ``qd_tagx``
     - medium
     - +64.3
     - ``need_mem_q`` of the tracker, from the registered lookup result
     - 84,908
   * - ``qd_tagc``
     - medium
     - -0.8
     - ``way_hot_t3`` of a bank, through the forwarding into t2
     - 270,892

The tag checker meets the clock with the 50 ps margin. The tag cache's last figure is the last run of the section
on the directory and mask codes below. Before those codes and the damaged-word table, its figure came from
``make synth TOP=qd_tagc TOOL_THREADS=2`` on the RTL with the 128-entry waiting table, the answers taken from the
raw fill into each waiting entry and the bounded waits, which ended at +51.1 ps with 233,239 cells, at ``data_q`` of
the write-back buffer. Its layout estimate (note FLOW-040) met the clock with 41 ps to spare. The next endpoints are the waiting table's entry states at +110.7 ps and a bank's row at +116.0 ps.
The answers taken into the entries, a 32-to-1 choice of 16 bits from the raw fill for each of the 128 entries, are
about a fifth of the unit's gates. An earlier run at +77.0 ps, before this change, had 167,971 cells. A run at high effort
(``make synth TOP=qd_tagc SYNTH_EFFORT=high``) on the same RTL ended at +35.2 ps, at ``data_q`` of the write-back
buffer, from its head pointer through the choice of the source entry for a merge. It misses the margin, so the
figure holds for the medium effort of the flow only.

Each change above was synthesized in turn, and the worst path moved every time:

.. list-table:: Tag cache runs in order, medium effort (ps)
   :header-rows: 1

   * - After
     - Worst setup slack
     - Worst endpoint
   * - The previous RTL
     - +2.1
     - ``end_q_t5`` of a bank, behind the row forwarding select
   * - Forwarding selects copied for each word
     - -107.1
     - ``state_q`` of the waiting table, from the banks' outcomes
   * - Lane picks and the fill register
     - +45.9
     - ``row_raw_t5`` of a bank, behind the damaged flag of a word
   * - Check-bit select
     - -52.3
     - ``dirty_q`` of a bank, from the binary way of t5
   * - One-hot dirty write
     - +17.2
     - The read order FIFO's count, from the request choice
   * - Order FIFO a cycle later
     - -31.7
     - ``fill_tline``, from the port's read valid through the fill register's select
   * - Fill line by the read valid
     - +46.9
     - ``pick_entry_q`` of the write-back buffer and the miss buffers' state, from the line compares
   * - Youngest entry from the head
     - +58.0
     - ``end_q_t5`` of a bank, behind the row write enable of t5
   * - One pair of forwarding selects
     - +77.0
     - ``row_raw_t5`` of a bank, from the row read through the decode and merge of t4

SECDED on the directory and masks, and the damaged-word table
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The directory and mask codes and the damaged-word table were then added to the tag cache, on the RTL with the
128-entry waiting table. These changes were made for timing:

- The directory check of t2 only reaches flops. An error never changes the choice of t2, and the repair decision
  and the allocation forwarded into t2 are registered, so the forwarding starts from flops.
- The damaged-word table takes one new word an update, into its lowest free entry, with no ranking adders. Its count
  follows a cycle late.
- The table plans each update in t4 and compares the tag line of t3, against the entries as the update of t5 leaves
  them, so neither t4 nor t5 compares a tag line.
- A lookup selects its chunk from the decoded mask first, and the double-error flag of its word joins the outcome
  last, as the damaged flag of a word did before.
- The dirty bits that a directory repair needs are taken from t2 and carried, instead of read through the set of t3.

.. list-table:: Tag cache runs with SECDED on the directory and masks, in order, medium effort (ps)
   :header-rows: 1

   * - After
     - Worst setup slack
     - Worst endpoint
     - Worst bank
   * - Codes and table as first written
     - -443.4
     - The table's count, through the adders that ranked new words and free entries
     - -443.4
   * - One new word an update, count a cycle late
     - -78.1
     - ``data_q`` of the write-back buffer
     - +4.4, ``end_q_t5`` behind the double-error flag
   * - The table's compares of t4 made in t3, merged with the other tag cache work
     - -138.0
     - ``data_q`` of the write-back buffer
     - +44.0, ``end_q_t5`` behind the double-error flag
   * - Chunk selected before the flag
     - -340.4
     - ``data_q`` of the write-back buffer
     - +10.4, ``end_q_t5`` from the table's update flag
   * - Update lines compared a cycle ahead
     - -136.7
     - ``data_q`` of the write-back buffer
     - +19.5, ``end_q_t5`` from the table's update flag
   * - Update planned a cycle ahead
     - -75.7
     - ``data_q`` of the write-back buffer
     - -60.4, ``way_t3`` from the directory errors through the forwarding into t2
   * - Repair decision registered in t2
     - -183.6
     - ``data_q`` of the write-back buffer, from its head pointer
     - +21.5, ``way_hot_t3`` through the forwarding into t2
   * - Same-line pairs of the write-back buffer kept in flops
     - -12.4
     - ``way_hot_t3`` of a bank, through the forwarding into t2
     - -12.4
   * - Allocation of t3 forwarded into t2 from one flop a way
     - -8.9
     - ``valid_q`` of a bank, from the set of t3
     - -8.9
   * - Valid bits written through a one-hot set of t3
     - -0.8
     - ``way_hot_t3`` of a bank, through the forwarding into t2
     - -0.8

Each run is one ``make synth TOP=qd_tagc TOOL_THREADS=2``. In the last run the four banks ended at +85.7, +82.8,
+71.1 and +21.5 ps, the waiting table at +135.8 ps and the report queue at +606.5 ps, with 272,589 cells. The banks
differ only in placement, and the path of the worst one is the forwarding into t2 that existed before. The unit
misses the clock in the write-back buffer alone, whose path from the head pointer to the merged data was at +51.1 ps
before these changes and moves between runs by more than 200 ps. Its layout estimate (note FLOW-040) misses by
109 ps. The tag cache alone therefore did not meet the 50 ps margin.

The last three runs shortened the paths that followed. The write-back buffer now keeps, for every pair of entries,
whether they hold the same tag line, written as a line enters, so the choice of a merge source compares no tag
lines, and its worst path went from -183.6 ps to +155.5 ps. In a bank, the allocation of t3 that t2 sees is
registered as one flop a way, and the valid bits are written through a set decoded in t2, because the way and set
flops of t3 each drove dozens of loads through one unbuffered gate. In the last run the write-back buffer ended at
+117.9 ps, the waiting table at +20.6 ps and the banks at -0.8 ps, with 270,892 cells, and the layout estimate
(note FLOW-040) meets the clock with 20 ps to spare. The tag cache alone still misses the clock by 0.8 ps and the
50 ps margin by 50.8 ps, in the forwarding of t3 into the way choice of t2.

The coherent port and the register block alone
-----------------------------------------------

Two paths of the coherent port and one of the register block were moved out of the cycle. The host's completion
and read-data pops and the home's snoop-answer pops now clear the identifier tables a cycle later, from registers,
so a pop drives only its receive queue and the credit count. The tag counters and ``FAULT_OVERFLOW`` add an
increment registered a cycle earlier, and a clear drops the registered increment with the current one, so a
counter still holds exactly the events after the write.

.. list-table:: Units alone, slow corner, 480 MHz
   :header-rows: 1

   * - Unit
     - Worst slack before (ps)
     - Worst slack after (ps)
     - Margin by the layout estimate (ps)
     - Worst endpoint after
   * - ``qd_cport`` (``make synth TOP=qd_cport``)
     - -37.3
     - +43.8
     - +15
     - ``ram_count_q`` of the line receive queue, from the request queue head through the home's issue decision
   * - ``qd_flt`` (``make synth TOP=qd_flt``)
     - -57.0
     - +58.6
     - +65
     - Read data register of a fault-ring bank, from ``apb_paddr`` through the pop

The worst path of the coherent port before the change ran from the completion queue's valid flag through the pop
into the queue's stage registers (``stage_q`` of the response receive queue). The response transmit queue's
``valid_q``, which missed by 61.2 ps in the full design, is not limited inside the port. Alone, the queue's worst
endpoint has 187.5 ps. In the full design its input is the tag checker's completion output, which reaches the port
late and then passes the stale-identifier lookup before the push. That path is not changed, because registering the
completion inputs would add a cycle to the transmit latency of completions, and the worst measured transmit
latency already equals the target of 6 cycles.

The AXI bridge alone
--------------------

You synthesize the bridge alone with ``make synth TOP=qd_axib``. Its worst paths ran through the 64 entries of a
burst table: the pick of the lowest head was a ripple through the table, each entry's next run subtracted behind a
compare, the selected next state was fanned out to every entry, and the pop of a receive queue waited for the ID
compare. These changes removed them:

- The lowest set bit is found by a prefix OR in six steps.
- A run's remaining beats are subtracted beside the compare, and a selected read entry steps to its own next run.
- The head flags, a flag per ID whose head is a supported burst, and the bad flags are kept in flops. A response is
  taken or left by the flag of its ID, and the compare only selects the entry.
- A new entry's head flag comes from per-ID flags for no and for one open burst, not from its wait count.
- A write entry that waits for its last response is marked before the selection, and the open count steps by
  values prepared before the free.
- A free entry is searched in a busy vector that is set at the address handshake and cleared by the free. The
  search starts from flops alone, and the entry is filled in the next cycle from a registered one-hot vector.

.. list-table:: The AXI bridge alone, slow corner, 480 MHz, last run
   :header-rows: 1

   * - Figure
     - Value
   * - Cells
     - 117,703
   * - Register bits
     - 22,416
   * - Area
     - 27,162.6 µm²
   * - Worst setup slack
     - +100.4 ps (``ram_count_q`` of the A_RSP receive queue)
   * - Worst setup slack into the manager side
     - +187.5 ps (the decode stage ``dec_q``)
   * - Worst setup slack into the read side
     - +190.2 ps (``ent_walk_q`` of the read table)
   * - Margin by the layout estimate of synthesis
     - +23 ps (from the W beat generator to ``m_axi_wstrb``)

The run above is of the bridge with the AXI attributes and the exact transactions at the manager port. Three
changes brought it from -15.5 ps to the figure above:

- The length of each read entry's next run is copied into a register every cycle, so the choice of a read-data
  message and the free of the entry start from flops. Before, the walk arithmetic of all 64 entries sat in front of
  the free and missed the clock into ``id_head_q``.
- The manager finds a write's stop from the end marker of its mask in a decode stage a cycle ahead of the issue.
  The 64-bit search and the length behind it missed the clock together by 119.8 ps.
- The W walker keeps the burst's size mask and lane offset in registers, and the end marker is set where the line
  request leaves the transmit queue, not on the W beat's path.

Before the busy vector, the whole design missed by 140.1 ps into ``alloc_idx_q`` of the read table. The pending
flag masked the entry reserved in the cycle before, so it fanned out to every entry ahead of a ripple search. In
the whole design (``make synth``) the worst endpoint inside the bridge is now ``ent_head_q`` of the read table at
-6.3 ps, and the worst into the bridge is ``ready_q`` of the response transmit queue at -27.2 ps, which starts in
the packer. Both bridge paths start at a read entry's walk state, pick the run of the selected entry and reach
every entry and ID flag through the free strobe. Gating each entry with its own last flag, or applying the ID flag
clear last, gave less margin in the bridge alone (-11.0 ps and +37.0 ps), because synthesis moved other paths by
more than it gained.

Whole design after the credit change
------------------------------------

The packer's debit was then registered in the credit unit and in the packer's held counts (see The packer alone),
and two more runs of ``make synth`` on the whole design followed. They are given in the table below and not in the
one above, because the other units' paths move from run to run. The second run also has the packer's open frame
kept open through plan cycles without a grant.

.. list-table:: Whole-design runs after the debit was registered
   :header-rows: 1

   * - Figure
     - First run
     - Second run
   * - Cells
     - 676,632
     - 673,483
   * - Worst setup slack
     - -392.1 ps (tag cache ``way_t3``)
     - -242.4 ps (tag cache ``way_t3``)
   * - Into ``qd_crd``
     - +69.7 ps (``ret_q``)
     - +89.4 ps (``pending_q``)
   * - Into ``qd_txpk``
     - +44.8 ps (``buf_count_q``)
     - -4.2 ps (``plan_base_q``)

The packer's path in the second run starts at the line staging register (``stage_line_q``) and ends at the plan
register, through the frame layout, with one net on it buffered to a fan-out of 230. It met the clock by more than
44.8 ps in the first run, so it moves with the run like the other paths of the packer. It is not fixed. Counting
each frame's lines in a register of its own, written with the staged line, would take it apart.

The coherent port and the tag checker in the whole design
---------------------------------------------------------

A later run of ``make synth`` on the whole design left two paths outside the AXI bridge below the clock. The
coherent port missed by 37.2 ps at ``valid_q`` of its data transmit queue, on a path from the request queue head
through the packer's take into the queue's pops. The tag checker missed by 3.4 ps at ``look_out_q``, where the
protected base was subtracted from the high half and then decremented for the borrow, two ripples in a row.

These changes were made, with no cycle added to any path:

- The tag checker adds the inverted base to the high half when the low half borrows, which is the same value as the
  subtraction less one and takes a single adder.
- The two-lane FIFO (``qd_fifo_2w``) prepares its next count, its ready and valid flags and both read pointers for
  no pop, one pop and two pops from its own flops and the pushes. The pops only select among them.

.. list-table:: Runs after the change, slow corner, 480 MHz
   :header-rows: 1

   * - Run
     - Worst setup slack (ps)
     - Worst endpoint
     - Cells
   * - ``make synth TOP=qd_tagx``
     - +65.8
     - ``tx_cp_rdat``, from ``mc_rdat``, and +167.1 into the tracker
     - 85,089
   * - ``make synth TOP=qd_cport``, count and flags selected
     - +48.0
     - ``stage_q`` of the request receive queue, from its head through the home's issue decision
     - 108,688
   * - ``make synth TOP=qd_cport``, read pointers also selected
     - +11.8
     - The same path as in the run above
     - 106,952
   * - ``make synth``, count and flags selected
     - -230.4 (into the port -188.9, into the tag checker +103.6)
     - ``rd_next_q`` of the response transmit queue, from the AXI bridge's queue head through the packer's take
     - 685,891
   * - ``make synth``, read pointers also selected
     - -300.7 (into the port -57.2, into the tag checker +117.7)
     - ``rd_q`` of the request transmit queue, from ``line_take_q`` of the packer
     - 682,743

The tag checker meets its target of 50 ps alone and in the whole design. The coherent port does not. In the whole
design its worst path is now almost all inside the packer, and the queue adds only the last multiplexer behind the
pop. Alone, its worst path is in the request receive queue (``qd_rqueue``), which these changes did not touch, and it
moved from +48.0 ps to +11.8 ps between two runs. The fixes not yet made are these: select the output stage of the
receive queue by pop signals prepared for each pop count, duplicate the pop that drives the stage's 400 bits, and
shorten the packer's take to its pops.

Whole design with every change
------------------------------

After the changes of the sections above were joined, ``make synth`` was run on the whole design once more. It has
679,525 cells and 125,930 register bits, a worst setup slack of -124.7 ps and a total negative slack of -1,375.2 ps,
against -885.5 ps and -131,747 ps in the first runs with every unit. Its own estimate of the layout meets the clock
with 82 ps to spare. The clock is still missed, and the best figure, -124.7 ps, is listed as a known issue.

.. list-table:: Worst setup slack into each unit, last whole-design run (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint
   * - ``qd_cport``
     - -124.7
     - ``ready_q`` of the response transmit queue
   * - ``qd_tagx``
     - -73.7
     - ``free_row_q`` of the tracker
   * - ``qd_txpk``
     - -33.9
     - ``open_busy_q``
   * - ``qd_strm``
     - -28.0
     - ``rd_q`` of the transmit queue
   * - ``qd_tagc``
     - -14.4
     - ``free_event_q``
   * - ``qd_axib``
     - -8.6
     - ``count_q`` of the response transmit queue
   * - ``qd_crd``
     - +29.3
     - ``pending_q``
   * - ``qd_flt``
     - +55.4
     - ``cnt_q`` of the tag counters
   * - ``qd_rxup``
     - +123.9
     - ``new_pool_r3``
   * - ``qd_lsm``, ``qd_rply``, ``qd_crc``
     - +449.6 or more
     - 

The coherent port's worst path starts at the ``mc_cmp_valid`` input, passes the tag checker's completion output and
the stale-identifier lookup, and ends at the ready flag of the response transmit queue. The stream unit's starts in
the packer's take, and the AXI bridge's at the head of the coherent port's request queue, which the packer reads
before it takes, so both end in a transmit queue's pop. Registering the completion inputs (which costs a cycle of
latency that the target does not allow), and preparing each transmit queue's next state for every take count as
the two-lane FIFO now does, are the fixes not yet made.

The tag checker with tickets and the 256-line read data queue
--------------------------------------------------------------

The tag checker was changed so that a checked read frees its tracker entry once its lookup is accepted. It now keeps
a ticket pool, a ticket table, four RAMs of fields by identifier and a read data queue of 256 lines with a four-line
head register. You synthesize it alone with::

   make synth TOP=qd_tagx TOOL_THREADS=2

Its first runs missed the clock in three places, and these changes were made, with no cycle added to a read's path
from ``mc_rdat`` to ``qd_cport``:

- The ticket table is written from the pick register a cycle after the pick, and a taken ticket leaves the free
  vector a cycle later. The table's enables had hung on the tag cache's ready through a fan-out of 128 rows.
- A successor stops waiting a cycle after its predecessor is freed, so the 64-way predecessor select is no longer
  behind the paths that free an entry. That path had missed by 2.8 ps.
- The reserved-line count of the read data queue takes its loads from the slot registers and its departures a cycle
  late, which took a miss of 434.9 ps off the room flag.
- The output select of the read data is taken from flops, the results of the three sources are looked up side by
  side, and the queue's oldest lines wait in the head register with their known flags, so neither a table lookup nor
  the port's ready reaches the queue's pops.

.. list-table:: The tag checker alone, slow corner, 480 MHz, last run
   :header-rows: 1

   * - Run
     - Worst setup slack (ps)
     - Worst endpoint
     - Cells
   * - ``make synth TOP=qd_tagx TOOL_THREADS=2``
     - +95.5
     - ``wait_q`` of the tracker, from the completion pick. Into the read data +139.6, at the outputs +189.8
     - 102,890

The tag checker meets its 50 ps margin alone. Synthesis's own estimate of the layout meets the clock with 2 ps to
spare. The netlist holds 26 ``fakeregfile_128x64`` macros (18 for the read data queue and 8 for the fields by
identifier) and the 20 ``fakeregfile_64x64`` macros of the tracker's payload. The whole design was not synthesized
again after this change.

Completions, read data and the packer after the share change
------------------------------------------------------------

The arbiter was then changed to share half-slots (see the design specification, Packer), and the coherent port's
input paths were moved off the queue flags. These changes were made for timing:

- The coherent port pushes every completion and read line taken from the memory-controller side into its transmit
  queue with a stale bit, and drops a stale entry at the queue head. The stale lookup by identifier no longer
  stands between ``mc_cmp_valid`` or ``mc_rdat`` and the queues' ready and valid flags.
- The packer registers each source's take cost and sums the costs per protocol in the next cycle, on the way into
  the balances only. Summing them behind the take missed by 90.7 ps at ``cost_q`` in the packer alone.
- The fit adds the complement of each option's room into the adder tree of the earlier demands, so the sign of the
  sum decides the fit and no compare follows the tree.
- The order of the sources, and the hold of a spent protocol, come from the registered balances. Taking the order
  from the balances less the registered charge put a subtraction and a fan-out of several hundred loads in front of
  the fit's tree, and the whole design missed by 191.9 ps at ``buf_count_q`` of the packer.

.. list-table:: Runs in order, slow corner, 480 MHz
   :header-rows: 1

   * - Run
     - After
     - Worst setup slack (ps)
     - Worst endpoint
     - Layout estimate (ps)
   * - ``make synth TOP=qd_txpk TOOL_THREADS=3``
     - Half-slot balances, protocol cost summed behind the take, reserve inside the tree
     - -90.7 (outputs -22.3)
     - ``u_arb.cost_q``, from a queue head through the take
     - +67
   * - ``make synth TOP=qd_txpk TOOL_THREADS=3``
     - Hold from registered flags, cost registered per source
     - +21.8 (flops +169.8)
     - ``pk_crd_debit``, from a queue head through the take
     - +66
   * - ``make synth TOP=qd_txpk TOOL_THREADS=3``
     - Room folded into the fit sums
     - +28.7 (flops +147.1)
     - ``pk_crd_debit``, from a credit count through the take
     - +33
   * - ``make synth TOOL_THREADS=3``
     - Stale completions dropped at the head, order from the charged balances
     - -191.9 (total -15,759.2)
     - ``buf_count_q`` of the packer, from the registered take through the order
     - +95
   * - ``make synth TOP=qd_cport TOOL_THREADS=2``
     - Stale completions dropped at the head
     - -33.3 (``u_txq_rsp`` +343.6)
     - ``ram_count_q`` of the line receive queue, from the request queue head through the home's issue decision
     - +35
   * - ``make synth TOOL_THREADS=3``
     - Order from the registered balances
     - -141.5 (total -36,637.3)
     - ``ready_q`` of the coherent data transmit queue, from ``mc_rdat`` through the stale lookup
     - +92
   * - ``make synth TOP=qd_strm TOOL_THREADS=2``
     - No change to the stream unit
     - +172.0 (``u_txq`` +1,137.0)
     - ``ram_count_q`` of the receive queue, from ``up_st_valid``
     - +66
   * - ``make synth TOP=qd_txpk TOOL_THREADS=2``
     - Order from the registered balances, room still folded into the tree
     - +16.0 (flops +185.8)
     - ``pk_crd_debit``, from a queue head through the take
     - +45
   * - ``make synth TOOL_THREADS=2``
     - Stale read lines dropped at the head
     - -155.9 (total -16,207.5)
     - ``valid_q`` of the coherent data transmit queue, from ``used_take_q`` of the packer through the take
     - +99
   * - ``make synth TOOL_THREADS=2``
     - Room compared after the fit's tree again
     - -104.1 (total -39,377.3)
     - ``vmask_q`` of the tag cache's write-back buffer
     - +84
   * - ``make synth TOP=qd_txpk TOOL_THREADS=3``
     - Room compared after the fit's tree again
     - +48.5 (flops +123.8)
     - ``pk_crd_debit``, from a credit count through the take
     - +67
   * - ``make synth TOP=qd_cport TOOL_THREADS=3``
     - Stale read lines dropped at the head
     - +125.9 (``u_txq_dat`` +430.9, ``u_txq_rsp`` +388.5)
     - A flop of the snoop receive queue, and ``ram_count_q`` of the request and line receive queues at +152.4 and
       +170.0
     - +18

Folding the room into the fit's tree helped the packer alone, whose inputs arrive late, but in the whole design the
room comes from the open frame's size, which is summed from registers in the same cycle, and the fold put that sum
in front of the whole tree. The compare after the tree was therefore restored before the last run.

The last whole-design run has 677,508 cells and 125,987 register bits, and its own estimate of the layout meets the
clock with 84 ps to spare. Into each unit it gives: ``qd_tagc`` -104.1, ``qd_cport`` -75.1, ``qd_strm`` -75.1,
``qd_txpk`` -61.3 and ``qd_axib`` -59.9 ps, and ``qd_flt`` +4.2, ``qd_crd`` +14.6, ``qd_tagx`` +16.8 and ``qd_rxup``
+110.3 ps. Neither the completion input nor the read data input of the coherent port is on a failing path any more.
The failing paths of the coherent port, the stream unit and the packer all start in the packer (``used_take_q``,
``open_busy_q`` and the line staging register) and run through its take into a transmit queue's pop or the plan
register. The open frame's size is summed from its base and the eight take costs at the start of the cycle, and that
sum takes about 600 ps before the room meets the demands. The stream unit's own logic on its path is the last
multiplexer of its queue, so that path cannot be mended inside the stream unit.

The clock is missed by 104.1 ps in the last run, in the tag cache, and by 75.1 ps in the units of this section. This
is listed as a known issue. Alone, the coherent port meets the clock with 125.9 ps to spare and the stream unit with
172.0 ps, and the packer with 48.5 ps, just short of the 50 ps that a unit needs alone. The request receive queue path
of the coherent port, which these changes did not touch, moved from -33.3 ps to +152.4 ps between its two runs alone.
The fixes not yet made are these: shorten the sum of the open frame's size, for example by keeping a partial sum of
the base and the costs that are known before the take; give the packer the line and mask flags of the request queue
heads from a small copy of the queue's flags, so they do not wait for the entry multiplexers; and select the receive
queue's output stage by pops prepared for each pop count.

Whole design after checked reads, AXI attributes and half-slot shares
--------------------------------------------------------------------

``make synth TOOL_THREADS=3`` was run once more on the whole design after the tag checker's tickets and read data
queue, the tag cache's acceptance, directory and mask codes and damaged-word table, the AXI attributes and the
half-slot shares had been joined. The run has 818,814 cells and 135,925 register bits, an area of 199,141 µm² with
the macros, a worst setup slack of -167.8 ps and a total negative slack of -5,200 ps. Its own estimate of the layout
meets the clock with 97 ps to spare.

.. list-table:: Worst setup slack into each unit, whole design (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint
   * - ``qd_tagc``
     - -167.8
     - ``plru_q`` of bank 1, from ``way_t3``
   * - ``qd_txpk``
     - -43.2
     - ``buf_count_q``
   * - ``qd_cport``
     - -28.9
     - ``u_txq_dat.valid_q``
   * - ``qd_axib``
     - -14.1
     - ``u_txq_rsp.rd_q``
   * - ``qd_crd``
     - +37.7
     - ``pending_q``
   * - ``qd_strm``
     - +75.6
     - ``u_txq.valid_q``
   * - ``qd_tagx``
     - +97.8
     - ``u_trk.wait_q``
   * - ``qd_flt``
     - +110.8
     - ``u_tag.cache_record_q``
   * - ``qd_rxup``
     - +192.6
     - ``new_pool_r3``
   * - ``qd_rply``, ``qd_crc``, ``qd_lsm``
     - +435.8 or more
     -
   * - Outputs
     - +263.7
     - ``apb_prdata``

The worst path starts at the way number of t3 in a tag cache bank and reaches every set's replacement tree of the
bank. The way flop drives 52 loads through one small inverter, which takes 1,080 ps before any buffering, so most
of the miss is fan-out that the slack before repair does not count as buffered. The fix not yet made is to register
the replacement update of the one set that t3 touches and write it a cycle later, with that update forwarded to a
victim choice of the same set in t2. The packer, the coherent port and the AXI bridge miss on the paths through the
packer's take described in the previous section. The clock is therefore still missed, and this is listed as a known
issue with -104.1 ps as the best whole-design figure of this round of changes (the packer's run before the tag
cache changes were joined).

The replacement update a cycle later
------------------------------------

The tag cache now writes the replacement tree of a set in t4 from registers loaded in t3, instead of writing every
set's tree from the way and set flops of t3. The tree that t2 uses is read in t1 and the one that t3 updates is
taken in t2, each with the younger updates applied, so neither stage reads the trees through the set index. You
repeat the run with ``make synth TOP=qd_tagc TOOL_THREADS=3``.

.. list-table:: The tag cache alone, medium effort
   :header-rows: 1

   * - RTL
     - Worst setup slack (ps)
     - Worst endpoint
     - Cells
   * - Before the change (last run of the section on the directory and mask codes)
     - -0.8
     - ``way_hot_t3`` of a bank, through the forwarding into t2
     - 270,892
   * - Update registered in t3, trees still read in t2 and t3 by the set index
     - -20.4
     - ``way_hot_t3`` of a bank, from the set index of t2
     - 271,054
   * - Trees read a stage ahead
     - +55.7
     - ``end_q_t5`` of a bank, from the mask read
     - 270,972

The tag cache now meets the clock alone with the 50 ps margin. The way choice of t2, the forwarding of the
allocation of t3 into it and the replacement registers have more than +195.0 ps, the slack of the last of the 200
worst endpoints that the run lists. The run's own estimate of the layout meets the clock with 30 ps to spare. The
whole design was not synthesized again after this change.

Open frame size in carry-save form
----------------------------------

The packer now reduces the base and the eight registered take costs of the open frame to two terms in carry-save
form, and only those two are added, so one carry chain stands between the flops and the room instead of a chain of
nine adds. The debit of a source is chosen by its lane 1 take instead of added from both lanes, because lane 1 is
never taken without lane 0. The first run below is the packer alone before the change, and the other two were made
after it.

.. list-table:: Runs in order, slow corner, 480 MHz
   :header-rows: 1

   * - Run
     - After
     - Worst setup slack (ps)
     - Worst endpoint
     - Layout estimate (ps)
   * - ``make synth TOP=qd_txpk TOOL_THREADS=3``
     - No change (the branch's starting point)
     - +48.5 (flops +123.8)
     - ``pk_crd_debit``, from a credit count through the take
     - +67
   * - ``make synth TOP=qd_txpk TOOL_THREADS=3``
     - Open frame size in carry-save form, debit chosen by lane 1
     - +57.0 (flops +139.8)
     - ``pk_crd_debit``, from a credit count through the take
     - +63
   * - ``make synth TOOL_THREADS=3``
     - Open frame size in carry-save form, debit chosen by lane 1
     - -71.3 (total -2,005.5)
     - ``tags_q`` of the tag cache's wait buffer
     - +98

Alone, the packer now meets the clock with 57.0 ps to spare, which is more than the 50 ps that a unit needs alone.
The whole-design run has 820,848 cells and 135,917 register bits. Its worst slack into each unit is shown below,
next to the previous whole-design run.

.. list-table:: Worst setup slack into each unit, whole design (ps)
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Worst endpoint after, and its start
   * - ``qd_tagc``
     - -167.8
     - -71.3
     - ``u_wait.tags_q``
   * - ``qd_cport``
     - -28.9
     - -70.2
     - ``u_txq_snp.valid_q``, from ``u_txq_req.rd_next_q`` through the packer's take
   * - ``qd_strm``
     - +75.6
     - -61.8
     - ``u_txq.valid_q``, from ``used_take_q`` of the packer through the take
   * - ``qd_axib``
     - -14.1
     - -28.1
     - ``u_txq_rsp.count_q``, from ``u_txq_req.rd_next_q`` of the coherent port through the packer's take
   * - ``qd_txpk``
     - -43.2
     - -12.7
     - ``buf_count_q``, from ``used_take_q``
   * - ``qd_crd``
     - +37.7
     - +32.6
     - ``debit_q``

The packer's own miss fell from 43.2 ps to 12.7 ps, but the clock is still missed in the whole design, and this
remains a known issue. The packer's path and the stream unit's still start at ``used_take_q``. On the packer's path
the last full adder of the sum drives six loads through the smallest cell and ends at 910 ps, before any sizing,
and the room and the compare after it take the rest of the cycle. The paths of the coherent port and the AXI bridge now start at the read pointer of the coherent
request queue and reach the fit through the entry multiplexers of its head, which is the other fix that is not yet
made (a small copy of the request queue's line and mask flags). The stream unit and the coherent port moved by more
than 100 ps on paths whose logic outside the packer was not changed, so part of the difference between the two runs
comes from how synthesis placed the shared logic, not from the change alone.

Whole design with the replacement update and the carry-save frame size
----------------------------------------------------------------------

``make synth TOOL_THREADS=3`` was run on the whole design with both changes above. The run has 819,808 cells and
136,129 register bits, an area of 199,066 µm² with the macros, a worst setup slack of -230.9 ps and a total negative
slack of -126,600 ps. Its own estimate of the layout meets the clock with 79 ps to spare.

.. list-table:: Worst setup slack into each unit, whole design, last run (ps)
   :header-rows: 1

   * - Unit
     - Slack
     - Worst endpoint
   * - ``qd_tagc``
     - -230.9
     - ``u_wb.data_q``, from the write-back buffer's ``head_q``
   * - ``qd_axib``
     - -49.4
     - ``u_rxq_dat.stage_q``
   * - ``qd_cport``
     - -5.4
     - ``u_txq_req.count_q``
   * - ``qd_txpk``
     - +7.2
     - ``buf_count_q``
   * - ``qd_crd``
     - +14.8
     - ``pending_q``
   * - ``qd_flt``
     - +54.5
     - ``u_tag.cache_record_q``
   * - ``qd_tagx``
     - +58.3
     - ``u_trk.look_out_q``
   * - ``qd_strm``
     - +101.5
     - ``u_txq.rd_next_q``
   * - Other units and the outputs
     - +235.7 or more
     -

The replacement trees and the packer's take are no longer the worst paths. The worst path is now the merge of the
tag cache's write-back buffer, from its head pointer through an inverter with 84 loads into every entry's data,
which the tag cache alone had met after the same-line pairs were moved into flops. The whole design therefore still
misses the clock. The best whole-design figure of this round of changes is -71.3 ps, from the run of the carry-save
change before the replacement change was joined, and the figure of the last RTL is -230.9 ps. Both are listed as a
known issue. The fix not yet made is to select the write-back entry to merge from a one-hot head register, as the
bank's way choice already does, so the head pointer drives no decoder.

The take, the credit returns and the fault address
--------------------------------------------------

After the last run above, the registers of the packer, the credit unit and the register block that ended within
100 ps of the clock were these: the packer's ``buf_count_q`` (+7.2 ps), ``late_debit_q``, ``open_busy_q``,
``used_take_q``, ``line_take_q`` and ``u_arb.cost_q``, the credit unit's ``pending_q`` (+14.8 ps), ``ret_q``,
``debit_q`` and ``owed_q``, and ``cache_record_q`` of the register block's tag part (+54.5 ps). These changes were
made:

- The credit unit prepares the owed count, the saturated return and the pending flag both for a flit that takes
  the returns and for one that does not, and the packer's late decision only selects one. The pending flag is now
  the OR of the registered owed counts, which the old flag register always equalled.
- The credit unit stores its count also less one and less two, and the registered debit, which is two at most,
  selects the spendable count among the three, so no subtraction stands between its flops and the packer's credit
  compares.
- The packer takes the room of the open frame from the carry-save terms of its size with one carry chain, and the
  room of a new frame from the same terms when the open frame is over a flit (its carried data slots take
  ``used - FLIT_HALVES + used[0]`` half-slots). Before, the size was added, the carried slots derived from it and
  the room subtracted in turn.
- Whether a head fits alone is looked up from compares of every possible head size with the registered bounds,
  made before the heads arrive.
- The lone-message layout of a new frame is decoded from the first requester instead of from the take, and the
  frame counts are chosen among counts prepared before the take.
- The register block splits the add of the protected base and the tag line number at bit 24, with the upper half
  chosen by the lower half's carry. Synthesis had built it as one ripple chain.

The fit was checked against the fit of the previous RTL by a combinational miter (``yosys`` and ``yosys-abc``
``iprove``) for every frame size up to 36 half-slots, and a planted change of one room constant was found by the same
check. This check is not part of ``make formal``.

.. list-table:: Slack of the listed registers, ``make synth TOOL_THREADS=2`` (ps)
   :header-rows: 1

   * - Register
     - Before
     - After
   * - ``u_txpk.buf_count_q``
     - +7.2
     - -10.3
   * - ``u_txpk.late_debit_q``
     - +17.7
     - +48.3
   * - ``u_txpk.open_busy_q``
     - +38.4
     - -77.5
   * - ``u_txpk.used_take_q``
     - +63.7
     - +101.0
   * - ``u_txpk.u_arb.cost_q``
     - +65.4
     - +95.6
   * - ``u_txpk.line_take_q``
     - +92.1
     - +114.0
   * - ``u_crd.pending_q``
     - +14.8
     - No longer a register
   * - ``u_crd.ret_q``
     - +26.2
     - +224.3
   * - ``u_crd.debit_q``
     - +58.1
     - +86.4
   * - ``u_crd.owed_q``
     - +70.4
     - +317.4
   * - ``u_flt.u_tag.cache_record_q``
     - +54.5
     - +172.5

Alone, the packer's worst output (``pk_crd_debit``) moved from +57.0 ps to +85.0 ps and its worst flop from
+139.8 ps to +214.1 ps (``make synth TOP=qd_txpk TOOL_THREADS=2``), and the credit unit's worst flop from +379.1 ps
to +419.3 ps (``make synth TOP=qd_crd``). The whole-design run after the changes has 818,679 cells and a worst slack
of -227.3 ps, in the tag cache. Its own estimate of the layout meets the clock with 90 ps to spare.

The credit unit's returns and the register block now meet the 100 ps margin that run-to-run noise asks for, but the
packer's take does not, and ``u_crd.debit_q``, which the take ends in, has +86.4 ps. This is listed as a known
issue. The take's worst path moves between three starts from run to run: the read pointer of a coherent transmit
queue through its head multiplexer, the credit unit's registered debit through the credit compares, and the packer's
``used_take_q`` through the frame size and the choice of a new frame's room. The four whole-design runs made while
these changes were joined put the packer's worst register at -22.6, -18.3, -78.5 and -77.5 ps. In the last run the
frame-size path ends at ``open_busy_q``, and the flag that the open frame is over a flit drives the new frame's
rooms through inverters with 10 to 13 loads each. The fixes not yet made are these: take that flag from the
carry-out of the size's carry-save terms, give the packer registered credit flags (at least one and at least two) in
place of the count, and give it the line and mask flags of the request queue heads from a small copy of the queue's
flags.

A further ``make synth TOOL_THREADS=2`` was run after the one-hot selects of the next section were joined, with no
change to the packer, the credit unit or the register block. In it ``buf_count_q`` has -44.7 ps and
``late_debit_q`` -35.0 ps, both from the read pointer of the coherent response transmit queue, ``u_crd.debit_q``
+7.6 ps, ``u_crd.ret_q`` +163.4 ps, ``u_crd.owed_q`` +218.3 ps and ``cache_record_q`` +227.8 ps. The run has
836,220 cells and a worst slack of -866.1 ps, in the replacement tree of a tag cache bank.

One-hot selects in the tag cache
--------------------------------

The write-back buffer keeps its head and its write pointer one-hot, orders its four entries by age from the one-hot
head, and merges each entry in place from a one-hot source, so no encoded pointer reaches the data of an entry. The
other tag cache paths that the last whole-design run left within 100 ps of the clock were shortened in the same way:

- The waiting table frees the entries that it picks through one-hot picks of the lowest and the highest ready
  entry, instead of decoding the picked ticket into every entry.
- The tickets of the two result lanes of t6 are picked in t5 into flops, so the waiting table decodes a ticket
  straight from a flop.
- The miss buffers give their read one-hot as well, and the write-back buffer selects the read's tag line through it.
- A bank decodes the word of each lookup in t3, so the double-error flags of t4 meet a one-hot select, and the tags
  of damaged granules are cleared in t5 instead of t4.
- The damaged-word table loads its plan of t5 in every cycle, and its entry selects carry the update. The plan had
  been enabled by the late double-error flags of t4, and ``update_t5`` selected every entry field.

No latency seen at the ports changed. You repeat each run of the tag cache alone with
``make synth TOP=qd_tagc TOOL_THREADS=2``. The second run was made with ``TOOL_THREADS=1``.

.. list-table:: The tag cache alone, medium effort, in order
   :header-rows: 1

   * - RTL
     - Worst setup slack (ps)
     - Worst endpoint
     - Cells
   * - Before the changes
     - +55.7
     - ``end_q_t5`` of bank 1, from the mask read
     - 270,972
   * - One-hot write-back merge, waiting table picks, lane tickets and word selects
     - -37.4
     - ``word_held_t5`` of the damaged-word table of bank 2
     - 266,976
   * - Plan of the damaged-word table loaded every cycle, report queue of 64, bank split
     - +23.7
     - A tag in ``end_q_t5`` of bank 2, from the mask read
     - 276,781
   * - Damaged tags cleared in t5, update carried in the entry selects
     - +41.5
     - ``req_tline`` of the write-back buffer, through the miss buffers' read choice
     - 279,639
   * - Miss buffer read selected one-hot
     - +111.1
     - ``tags_q`` of the waiting table
     - 278,090

In the last run every endpoint of the tag cache has +100 ps or more, and the run's own estimate of the layout meets
the clock with 49 ps to spare. The runs in between show how far a path that was not changed can move, for example
the damaged-word table from +125 ps to -37.4 ps.

``make synth TOOL_THREADS=2`` was then run on the whole design with the last RTL. The run has 820,655 cells and
138,468 register bits, an area of 199,556 µm² with the macros, a worst setup slack of -129.3 ps and a total negative
slack of -10,311 ps. Its own estimate of the layout meets the clock with 78 ps to spare.

.. list-table:: Worst setup slack into each unit, whole design (ps)
   :header-rows: 1

   * - Unit
     - Before (previous section)
     - After
     - Worst endpoint after
   * - ``qd_tagc``
     - -230.9
     - +115.5
     - ``valid_q`` of bank 2
   * - ``qd_crd``
     - +14.8
     - -129.3
     - ``pending_q``
   * - ``qd_axib``
     - -49.4
     - -122.4
     - ``u_txq_rsp.valid_q``
   * - ``qd_cport``
     - -5.4
     - -102.3
     - ``u_txq_snp.count_q``
   * - ``qd_txpk``
     - +7.2
     - -73.9
     - ``buf_count_q``
   * - ``qd_strm``
     - +101.5
     - +24.6
     - ``u_txq.rd_next_q``
   * - ``qd_tagx``
     - +58.3
     - +76.1
     - ``u_trk.wait_q``
   * - ``qd_flt``
     - +54.5
     - +128.7
     - ``u_tag.cnt_q``
   * - ``qd_rxup``
     - +235.7 or more
     - +140.9
     - ``new_pool_r3``
   * - Outputs
     - +235.7 or more
     - +207.5
     - ``apb_prdata``

Every endpoint of the tag cache has +100 ps or more in this run as well. The RTL of the credit pools, the AXI
bridge, the coherent port, the packer and the stream unit was not changed, yet their worst paths moved by up to
144 ps, as described under Running synthesis. The whole design therefore still misses the clock
outside the tag cache, and this remains a known issue.
The tag checker's tracker paths
-------------------------------

A whole-design run left four registers of the tag checker's tracker within 100 ps of the clock. Each path was
changed in the RTL, and the latency and throughput that the tag checker's tests measure did not change.

- The lookup register takes the line's offset from the protected base. The offset is now summed by a log-deep
  tree of carry pairs, because synthesis had folded the earlier carry select of two halves back into one ripple
  through 32 bits.
- Each bank's free row is searched both with and without the row that the bank offers, and the take selects one
  result. The take follows the request valid of ``qd_cport``, which arrives late, so it no longer feeds the search
  of ``free_row_q`` and ``ready_q``.
- A new request's wait flag no longer reads the vector of entries freed in the cycle. The tail's duties and memory
  slot are read through the one-hot tail match, its completion pick is found by comparing entry numbers, and the
  flag is written by bank, so each late result drives 32 flags instead of 64.

.. list-table:: Setup slack of the tracker registers (ps)
   :header-rows: 1

   * - Register
     - Whole design, before
     - Whole design, after
     - Unit alone, before
     - Unit alone, after
   * - ``look_out_q``
     - +58.3
     - +1,136.9
     - above +139
     - +922.9
   * - ``free_row_q``
     - +84.5
     - +642.3
     - above +139
     - +561.6
   * - ``ready_q``
     - +95.4
     - +607.9
     - above +139
     - +554.1
   * - ``wait_q``
     - +84.5
     - +174.7
     - +95.5
     - +249.5
   * - Worst of the tag checker
     - +58.3
     - +174.7
     - +95.5
     - +132.3 (``u_rdat.head_q``)

The whole-design figures after the change come from ``make synth TOOL_THREADS=2``, and the unit figures from
``make synth TOP=qd_tagx TOOL_THREADS=2``. The unit report lists only its 200 worst endpoints, so "above +139"
means that the register was not among them. The worst tracker register of the unit after the change is
``need_cmp_q`` at +150.9 ps. A whole-design run of the same RTL before the change, but with the tracker already
split into two modules, gave ``look_out_q`` +118.4 and ``wait_q`` +107.1 ps, which shows how far these paths move
from run to run. Between the five whole-design runs of this section, the worst slack of ``qd_txpk`` ranged from
-19.8 to -232.2 ps with no change to its RTL.
The AXI bridge and the coherent port queues
-------------------------------------------

In the last whole-design run above, 30 register groups of the AXI bridge and the coherent port ended within 100 ps
of the clock. Because a path that is not the worst one moves by 100 ps or more from run to run, each of them should
end at +100 ps or more. Most of them sit in the queue primitives, where a late pop or push met adders and compares
before it reached wide enables. These changes were made:

.. list-table:: Paths and changes
   :header-rows: 1

   * - Path
     - Cause
     - Change
   * - ``u_axib.u_rxq_dat.stage_q``, from the read side's pop
     - The pop passed the stage count, the bypass count and the fill compares before it reached the enables of the
       four stage entries.
     - The receive queue plans its next state for no, one and two pops from flops and pushes, and the pop selects
       the plan. The RAM and free counts are prepared for every step from -2 to +2 and picked by the plan, because
       synthesis otherwise shares the three count adders behind the pop. The bypass takes only the room that the
       stage has before the pop, so the RAM writes do not wait for it, and the arrivals fill the entries right
       behind the kept ones without an adder.
   * - ``u_axib.u_txq_req.entry_q``, from ``s_axi_arsize``
     - The bad-burst check shifted the length by the size and added it to the address, and its result chose the
       lane of every entry bit.
     - The page crossing is checked for every size at once, with the carry written as generate terms, so the size
       selects last and the sizes share no carry chain. A write takes lane 0 when a read comes in the same cycle,
       and an entry takes its lane by the write pointer, so the late push only enables the write.
   * - ``u_axib.u_wr.walk_data_q``, from ``size_bits_q``
     - A packed FIXED write byte was shifted down by the lane base and then indexed by its offset.
     - The lane of a packed byte is the lane base with the offset set into it, so each byte is read from the bus
       in one step.
   * - Counters, flags and pointers of the transmit queues
     - A push went through the count adder, and the pop through a gate, before the case was chosen.
     - The two-lane FIFO prepares the count and its flags for every step from -2 to +2 from flops. The pushes
       choose the step, and the pops choose the case directly, lane 1 last.
   * - ``u_cport.u_txq_req.count_q`` and the packer's take
     - The packer read the line and mask flags of the request heads through the queue pointers' multiplexers.
     - Copies of the head flags are kept in flops (``qd_cport_head``): the line and mask flags of the request
       queue and the stale flags of the completion and read-line queues. The copies apply the previous cycle's
       pops as they are read, so the late pops load only the two head lanes. The port's checker compares them with
       the queue heads.

Each change keeps the interface and the order of every queue. The receive queue's proof, the FIFO proof and the
burst table proof pass, and the new bad-burst check was compared with the old one for every burst type, size,
length and page offset.

.. list-table:: Worst setup slack into each register group, whole design (ps)
   :header-rows: 1

   * - Registers
     - Before
     - After
   * - ``u_axib.u_rxq_dat.stage_q``
     - -49.4
     - +505.2
   * - ``u_axib.u_txq_req.entry_q``
     - -16.9
     - +192.1
   * - ``u_axib.u_wr.walk_data_q``
     - +48.9
     - +145.6
   * - ``u_axib.u_rxq_rsp`` and ``u_cport.u_rxq_req``
     - +53.5
     - +239.1
   * - ``u_axib`` transmit queues' counters, flags and pointers
     - +50.5
     - -124.1
   * - ``u_cport`` transmit queues' counters, flags and pointers
     - -5.4
     - -130.6
   * - ``u_cport`` head flag copies
     -
     - -75.7
   * - ``qd_txpk``, for comparison
     - +7.2
     - -119.6

The before column is the run of the previous section, and the after column is one ``make synth TOOL_THREADS=2`` on
the changed RTL, with the worst path into each group taken from the same run. The run's worst slack is -839.1 ps,
in the tag cache's replacement state, which these changes do not touch. The registers of the bridge and the port
that do not follow the packer's pop now end at +145.6 ps or more. The exception is the read register of the AXI
read data queue's RAM wrapper (``read_row_q``, +96.6 ps), which the read side's pop reaches through the read
enable. That wrapper tiles only ``fakeregfile_64x64`` since the run of the previous section.

The transmit queues' counters, flags and pointers still miss the margin, and so does the stream unit's transmit
queue (-45.2 ps). Their paths start at the request head flags of the coherent port and run through the packer's
take, whose pops reach the queues 1,890 to 2,020 ps after the clock edge. The queue adds three to six gates after
the pop. These registers follow the packer's paths, which remain a known issue of the packer.

The figures of the units alone are ``make synth TOP=qd_axib TOOL_THREADS=2`` and ``make synth TOP=qd_cport
TOOL_THREADS=2``, before and after the changes, both with the RAM wrapper that tiles only ``fakeregfile_64x64``.

.. list-table:: Units alone, slow corner, 480 MHz (ps)
   :header-rows: 1

   * - Unit
     - Before
     - After
     - Worst endpoint after
   * - ``qd_axib``
     - -14.2 (``u_rxq_dat.stage_q``)
     - +94.0
     - ``read_row_q`` of the read data queue's RAM wrapper, from the read side's pop through the read enable
   * - ``qd_cport``
     - -95.2 (``u_rxq_req.ram_count_q``)
     - -124.1
     - ``read_row_q`` of the line receive queue's RAM wrapper, from the request queue head through the home's
       issue decision, the line queue's pop and the read enable

The port alone gets worse on the read enable of its line queue. The pop now selects the whole plan of the queue,
so it drives more loads than before, and the read count behind it reaches the wrapper later. The fix not yet made is
to take the read count from a smaller multiplexer of its own, or to read the RAM for the room the stage has before
the pop, as the bypass already does, if the throughput targets allow it.

What was not run
----------------

These figures cover synthesis of the whole design at the slow corner only, with no wire timed from a layout.
Placement, routing, hold timing, the fast corner and recovery and removal of the asynchronous resets are checked
unit by unit by ``make pnr``, and the equivalence of each routed unit by ``make equiv``, as Layout and sign-off
describes. Other threshold voltages were not checked.
