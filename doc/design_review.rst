Design review
=============

The plan was reviewed before the design work by reviewers who had no part in it. They worked concrete cases through
it and reported only faults they could show. A second reading of the plan and the requirements added the cases
numbered R1 to R5, and a Murphi model of a retrain that only one die sees added R6. The table gives each failing
case, its severity, the fix, and the test or run that covers it. A row whose covering test does not exist yet says
so.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A die resets while the other runs. A single PARAM puts the running die in a sticky error, and after that die
       is reset neither side sends PARAM again, so the link hangs. The same happens at power-on when one die leaves
       reset after the PHY is up.
     - High
     - PARAM repeats until the peer's PARAM with ``peer_seen`` arrives. A PARAM with ``peer_seen`` clear after
       initialization is a peer reset and causes a link reset.
     - ``reset_host``, ``reset_home``, ``fatal_peer``, ``link_up_skew_host`` and ``link_up_skew_home`` in ``dv/top``
   * - 2
     - A fatal link error during a tag-store stream can only be cleared by ``rst_n``, which loses every dirty tag
       line.
     - High
     - A fatal error causes a link reset that needs no die reset. The tag units are never reset by the link.
     - ``tag_link_reset_stores`` in ``dv/top`` (software link resets and a fatal encoding error in a tag-store
       stream, then every granule fetched)
   * - 3
     - After a retrain, credit returns in the first new flit reach the peer before the peer loads CRD_INIT, which
       then overwrites them. Credits leak on every retrain.
     - High
     - CRD_DONE after loading; new payload only after loading and receiving the peer's CRD_DONE.
     - Murphi model (``make model``); ``retrain_slow_sideband`` and ``retrain_credits`` in ``dv/top``
   * - 4
     - A low-power request while the peer streams never drains, and a request waits at a closed port without limit.
     - High
     - LP_REQ before any port closes, LP_NAK from a busy peer, drain timer and wake on a waiting request.
     - ``lp_peer_streams``, ``lp_port_at_drain_end``, ``lp_drain_faults`` and ``lp_entry_exit`` in ``dv/top``
   * - 5
     - A held sync-checked write lets a later write to another line reach the memory controller first, against the
       stated per-class order.
     - Medium
     - The link keeps every class in order into the receiving die. At the memory-controller port order is kept per
       line and is free across lines.
     - Interface specification (Ordering, Tag order); ``tag_held_write_mc_stall`` and ``tag_tracker_full`` in
       ``dv/top``, whose scoreboard rejects a same-line reorder at ``mc_req`` and accepts any cross-line order
   * - 6
     - A fetch of an invalid nibble starts a fill, a store to the same granule passes it, and the fill hands the
       fetch the newer tag.
     - High
     - Every tag op holds a hazard-tracker entry until its lookup resolves.
     - ``tag_fetch_then_store`` in ``dv/top``; the design-review cases of ``dv/unit/tagc``; the tracker assertions of
       ``qd_tagx_chk``
   * - 7
     - With a non-zero protected base, tag-line addresses fall outside the carve-out.
     - High
     - Tag-line address = carve-out base + ((A - protected base) >> 11) x 64.
     - Every tag test in ``dv/top`` and ``dv/unit/tagc`` runs with a non-zero protected base, and their tag-line
       memory models fail an access outside the carve-out
   * - 8
     - Nibble stores on one-port RAMs without a write mask cost two port cycles and read stale rows back to back.
     - High
     - 1R1W arrays in four banks, written two stages after the lookup, with forwarding.
     - Back-to-back store cases and the store rate of ``dv/unit/tagc``; ``targets_tag_flush`` in ``dv/top``
   * - 9
     - Checked reads at one tag lookup a cycle cap the link at 2.0 lines a flit.
     - High
     - Two lookups a cycle, and two accesses to one tag line share a lookup.
     - Lookup rate of ``dv/unit/tagc`` (2.0 a cycle on hits); ``targets_tag_checked_throughput`` in ``dv/top``, whose
       result is given in the README's Measured results
   * - 10
     - At 1 in 1,000 corrupted flits each way, a C_DAT pool of 192 stalls the home and goodput falls to about 94%.
     - High
     - Both directions corrupted in the goodput run, full-rate pools of 256, ack and NAK from a good half 0, 20 cycles
       of memory latency in target runs.
     - ``targets_goodput`` and ``errors_long`` in ``dv/top``
   * - 11
     - After a credit stall one flit can bring 14 requests or 28 responses, more than a receive queue takes.
     - High
     - At most four messages of a class in a flit; the commit spreads over both cycles of the flit period.
     - Assertion in ``qd_txpk_chk``; rule checked by the decoders of ``dv/unit/txpk``, ``dv/unit/pkrx`` and the
       flit monitor of ``dv/top``; ``stall`` in ``dv/top`` releases long stalls at every consumer
   * - 12
     - Credit check, weighted arbitration and a running sum of slot sizes take about 2.7 ns, more than a cycle.
     - Medium
     - Two-cycle allocation with an idle fast path.
     - ``latency`` and ``targets_latency`` in ``dv/top``; ``make synth`` timing of ``qd_txpk`` (Timing, Results)
   * - R1
     - A straddled line's header was accepted before a retrain. The receiver's queue is empty, so CRD_INIT
       advertises every entry, and the rest of the line arrives after the load without a new debit: one line more
       than the queue holds. A flit packed but not yet sequenced at the retrain has the same fault, and its header
       returns credits that CRD_INIT already counted.
     - High
     - A partly received line reserves its entry and is left out of CRD_INIT. Every granted flit is sequenced, and
       the messages the packer has debited but not yet planned are taken off the credit load.
     - ``r1_straddle``, ``retrain`` and ``retrain_credits`` in ``dv/top``; the resynchronization configuration of
       the Murphi model
   * - R2
     - A link reset answers a home snoop as invalid while the host's caches, which are not reset, still hold the
       line modified. Another requester then gets stale data.
     - High
     - Open snoops are answered ``ST_UNKNOWN``, never as invalid, so the memory controller poisons or blocks the
       line.
     - ``r2_snoop_unknown``, ``link_reset`` and ``reset_host`` in ``dv/top``
   * - R3
     - The hazard tracker frees a held write's entry before the write reaches the memory controller, so a later
       same-line read passes it. Plain requests hold no entries at all.
     - High
     - Every held or waiting request holds a tracker entry until the memory-controller port accepts it, or it is
       suppressed or completes without a memory access.
     - ``tag_held_write_mc_stall``, ``tag_plain_write_behind_check`` and ``tag_sync_mismatch_read_behind`` in
       ``dv/top``; the tracker assertions of ``qd_tagx_chk``
   * - R4
     - One die stops repeating PARAM before the other has been told it was seen, and the link never comes up.
     - High
     - A die leaves the exchange only after receiving a PARAM with ``peer_seen`` set and sending at least one with
       ``peer_seen`` set.
     - ``r4_skew_host`` and ``r4_skew_home`` in ``dv/top`` (reset skews swept around the PARAM interval);
       ``dv/unit/lsm``
   * - R5
     - A reset of one adapter leaves transactions open at its own ports, and old tag-line data can fill a new miss.
     - High
     - ``rst_n`` also cancels every outstanding transaction of the agents attached to that adapter. The harness
       agents do the same.
     - Interface specification (Reset of one die); ``reset_host``, ``reset_home`` and ``tag_reset_home`` in
       ``dv/top``
   * - R6
     - One die retrains alone and the other stays active. Its SEQ_SYNC waits on a slow sideband while the active
       die sends and frees more than 192 flits, so the SEQ_SYNC number falls back inside the active die's window and
       frees flits that were never accepted.
     - High
     - From the start of each round until it takes the peer's SEQ_SYNC, a die caps its sent ack at 128 past its
       value when the round began. The sideband latency is limited to 700 cycles so that the round ends within the
       resynchronization timeout.
     - ``one_sided`` configuration of the Murphi model (``make model``); ``late_seq_sync`` in ``dv/top``;
       ``ack_hold_cap`` in ``dv/unit/rply``

Review of the tag path, the AXI bridge, the stream, the packer and low power
-----------------------------------------------------------------------------

The specification of the home tag path, the AXI bridge and the stream, the packer that fills the flit and low power
was reviewed in the same way by a reviewer who had no part in it and read only the requirements, the plan and these
documents. The packer held in every case worked. The table lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - After ``rst_n`` the tag data RAMs hold random bits. A store or check that allocates a way decodes the old
       row, finds a word uncorrectable and answers ``ST_TAG_ERR`` for a tag that was never damaged.
     - High
     - An allocation writes a freshly encoded row and clears the damaged words without decoding the old row, and
       only a lookup of a line already held reports damage.
     - Every run of ``dv/unit/tagc`` and the tag tests of ``dv/top`` start from random RAM contents and fail on an
       error event without an injected error
   * - T2
     - Checked read data waits in the tag checker for its tag result, and the plain data behind it waits too. When
       the memory controller serves the tag-line port from the same scheduler, a full read-data queue stops
       ``mc_rdat``, the tag-line read of the missing tag line never issues, and the home hangs.
     - High
     - Every read reserves a line of the 256-line read-data queue before it is issued, so ``mc_rdat_ready`` never
       drops out of reset and the tag-line port no longer depends on ``mc_*`` (interface specification,
       Memory-controller port).
     - The checker's ``rdat_ready_a`` and the unit bench's own check in every run of ``dv/unit/tagx`` and
       ``dv/unit/tagxc``, with read data held behind tag results that come 40 to 300 cycles late. No test shares
       one scheduler between the two ports
   * - T3
     - Right after reset, sequential checked reads miss once per tag line, every lookup of the line waits for the
       fill and runs the pipeline again, and every waiting read holds a tracker entry, so checked reads reach about
       1.9 lines a flit instead of 2.85.
     - Medium
     - A read frees its tracker entry once ``mc_req`` has taken it and the tag cache has accepted its lookup,
       which the cache does when it parks the lookup on the fill with its nibbles recorded. Lookups carry tickets
       from a pool of 128 of their own (Tag checker, Rules for the tag units).
     - Checked read throughput of ``dv/unit/tagxc`` and ``targets_tag_checked_throughput`` in ``dv/top``
   * - T4
     - The directory and the nibble-valid masks carry no code, so a single upset in them gives a wrong check or a
       write-back to the wrong tag line without any report.
     - Medium
     - Each directory entry and each 16-bit mask word carries SECDED. A single error is corrected and rewritten, a
       double error in a clean line makes its tags come again from the carve-out, and one in a dirty line is
       counted and recorded like a damaged dirty word (Tag cache, SECDED).
     - ``dir_single_clean``, ``dir_double_clean``, ``mask_single_clean``, ``mask_double_clean`` and their
       ``_dirty`` twins in ``dv/unit/tagc``
   * - T5
     - A dirty word damaged by a double error and never looked up is filled from the carve-out at its eviction or
       flush, so 16 granules fall back to older tags and nothing is counted or recorded.
     - Medium
     - The operation that reads the word, an eviction or flush copy included, counts it, writes a fault record and
       enters its granules in the damaged-word table, which goes on answering them as damaged after the write-back,
       and range done reports the words held (Tag cache, Damaged-word table).
     - ``dmg_flush_unseen``, ``dmg_store_one``, ``dmg_full`` and ``ecc_eviction`` in ``dv/unit/tagc``
   * - T6
     - A partial dirty line evicted just before a range command still waits in the write-back buffer for its
       completion read when the command reports done, so a reset of the home or a new carve-out base at done loses
       or misplaces that write-back.
     - Medium
     - The entries in the write-back buffer when a command is taken are marked as the walk's own, so done waits
       for their responses too (Tag cache, Range walker).
     - ``range_waits_older_writeback`` in ``dv/unit/tagc``, which fails without the fix
   * - T7
     - The tag of a line is freed in the cycle a new request to the same line compares with it, and the new request
       waits on an entry that is reused two cycles later, which can close a waiting cycle.
     - Medium
     - The tracker ignores a tail freed in the same cycle, so the new request becomes the head of its line. The AXI
       burst table counts older bursts instead of pointing at an entry, and its fill takes the late decrement of a
       free into account in each of the three cycles where they meet, so the case does not arise there.
     - Tracker assertions of ``qd_tagx_chk`` and ``tag_tracker_full`` in ``dv/top``; for the AXI table,
       ``free_beside_take`` in ``dv/unit/axib`` and the assertions of ``qd_axib_tab_chk``
   * - T8
     - Low power is entered while an AXI write waits for its B at the peer's manager port, because the drain looked
       at the coherent port only, and the B then waits at a die that transmits nothing.
     - High
     - A die is quiet only when the AXI bridge has no open burst and the AXI and stream transmit queues are empty,
       and low power closes the AXI address channels and the stream input as it closes the coherent request port.
     - ``lp_axi`` in ``dv/top``, with AXI bursts and stream packets of both dies outstanding at each request
   * - T9
     - Both dies are in low power and the PHY retrains only the die that wakes. The other die waits for a link fall
       that never comes, and the waking die fails its retrain four times and resets the link.
     - Medium
     - A die in low power joins a newer round when the peer's SEQ_SYNC arrives, as it does in the active state, so
       the sleeping die leaves low power without a link fall and the round ends in time.
     - ``lp_wake_one_sided`` in ``dv/top``, and the one-sided wake of ``dv/model/qd_lp.m``
   * - T10
     - With one die retraining alone, a 700-cycle sideband and the slowest sideband rate, a resynchronization round
       ends just after the 4,096-cycle timeout.
     - Medium
     - The interface specification bounds the sideband rate as well: ``sb_tx_ready`` must be high at least once in
       every 16 cycles while a message waits.
     - ``resync_sideband_limits`` in ``dv/top``: one-die retrains at 700 cycles of latency and one message in 16
       cycles, longest round about 3,000 cycles
   * - T11
     - After a link reset the AXI subordinate takes neither AR nor AW until both burst tables are empty, so a master
       that feeds a write's W beats from a new read deadlocks.
     - Low
     - AR reopens when no older read is open and AW when no older write is open, each on its own, and the
       interface specification says so.
     - ``read_feeds_w`` in ``dv/unit/axib``; ``axi_reset_reopen`` in ``dv/top``
   * - T12
     - A fault-ring pop and a new record in the same cycle, with the ring full, have no stated outcome.
     - Low
     - Records that meet a pop find the ring as it was before the pop. With the ring full the record is dropped and
       counted, and the pop removes the oldest record.
     - The same-cycle phase of the fault ring testbench in ``dv/unit/tagx``
   * - T13
     - A DRAINED left from an abandoned drain of the same epoch lets one die enter low power before the other has
       its LP_ACK.
     - Low
     - Fixed by the attempt named in every LP message: a die counts a DRAINED only in the drain of the attempt it
       names, and the in-order sideband delivers the peer's DRAINED of an abandoned attempt before the peer's LP_REQ or
       LP_ACK that starts any later drain.
     - The same-attempt check of ``dv/model/qd_lp.m``; ``lp_nak_at_quiet`` in ``dv/top``, which steps the peer's
       LP_NAK around the cycle in which the requester becomes quiet, so that a DRAINED of the abandoned attempt
       crosses it, and checks that the peer drops it and that both dies return to the active state

Review of the changed bridge table, credit debit, tag cache answers and low-power join
--------------------------------------------------------------------------------------

The shared AXI burst table with its read-open rule and separate reopening, the packer's debit registered a cycle
after the take, the open frame kept filling without a grant, the tag cache's answers from the merged line and the
range-done rule, the tag-line read timing, the one-sided wake, the sideband rate bound and the fault ring's pop were
reviewed in the same way from the specification alone. The reviewer found the table's free and fill, the reopening,
the credit load with the registered debit, the answer registers and the join of a one-sided wake sound. The table
lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T14
     - The idle fast path sends its take in the take's own cycle. If the registered debit were then added to the
       frame that was sent, the held count would stay one too high, and each CRD_INIT load after an idle message
       would take one credit off a pool for good.
     - High
     - The packer marks the registered debit of a fast-path take and never adds it to a frame count (design
       specification, Packer).
     - The credit checker of every top-level test, which checks conservation after each CRD_INIT load; no test
       aims a retrain at the cycle after a fast-path take
   * - T15
     - A lookup still in the tag path when a range command is taken (a read parked on a busy miss buffer) misses
       later and evicts a partial dirty line, whose write-back is neither the walk's own nor marked, so done can
       pulse while that write-back still waits for its completion read.
     - Medium
     - Every line that enters the write-back buffer from the cycle of the command until the walk has visited the
       last set is marked as the walk's, so done waits for its response (Tag cache, Range walker).
     - ``range_done_after_eviction`` in ``dv/unit/tagc``, which fails without the fix
   * - T16
     - The sideband budget of a one-die round counts the 13 messages that each die sends, but its critical chain
       runs through both dies and holds 14. The main band is then left less time than the budget says, and a full
       replay at x8 and its ack round trip take most of it.
     - Low
     - The interface specification gives the bound with the chain of 14 (PHY and sideband). The rate rule is kept,
       and the margin is thin.
     - ``resync_sideband_limits`` and ``resync_sideband_limits_x8`` in ``dv/top`` run at the limits at x16 and x8
   * - T17
     - Answers from the merged line only use result lanes that t6 leaves free, so checked reads that hit in both
       banks every cycle can hold them back without a bound, and the read data behind them waits in order.
     - Low
     - An answer that has waited eight cycles for a lane makes the dispatcher leave out the lookups of one cycle,
       and answers are picked in batches, so each leaves within the bounds stated in the specification (Tag cache,
       Bounded waits).
     - ``answer_bound`` in ``dv/unit/tagc``, which fills both lanes with hits while 100 answers wait,
       ``fill_answer_bound``, which does the same with up to 126, and the assertion ``a_answer_bound``
   * - T18
     - The state table of the link states did not list resynchronization as an exit of the low-power drain and of
       low power, which the one-sided wake uses.
     - Low
     - The table now lists it.
     - ``lp_wake_one_sided`` in ``dv/top``
   * - T19
     - A pop of an empty fault ring in the cycle of a new record has no stated outcome, and the first of two records
       in one cycle is not named.
     - Low
     - The specification now states that such a pop is ignored and every arriving record kept, in lane order.
     - The empty-ring pop phase of ``qd_flt_tb`` in ``dv/unit/tagx``
   * - T20
     - The reason given for the tag-line read timing named the request handshake, and a write-back copy that waits
       in every cycle with tag-line read data has no bound.
     - Low
     - The reason now names the request choice. No tag-line read is chosen while a copy waits, so it waits for at
       most the 20 reads already outstanding (Tag cache, Bounded waits).
     - ``copy_bound`` in ``dv/unit/tagc``, which fails on a copy of the RTL without the fix (planted fault
       ``tagc_copy_reads_on``)

Review of the changed plan for checked reads, tag cache protection and AXI attributes
-------------------------------------------------------------------------------------

The plan's new rules for checked reads at the full read rate, SECDED on the tag cache's directory and masks with
the damaged-word table, and the AXI attributes with exact accesses at the manager port were reviewed in the same
way, from the requirements and the plan alone, before the specification was changed. The rows continue the
numbering of the first table.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - A checked read misses on a dirty tag line, starts its fill and frees its tracker entry. Stores then make the
       line fully valid, it is evicted and written back while the fill is in flight, a store allocates it again and
       the fill merges its older nibble over the store. A write-back that overtakes the fill also hands the read a
       tag stored after it.
     - High
     - A tag line with a fill outstanding stays in its way and is neither evicted, flushed nor written back until
       the fill has merged. A waiting lookup is answered from the nibbles it hit and the raw fill.
     - ``fill_held_line`` and ``fetch_store_fetch_on_fill`` in ``dv/unit/tagc``; ``tag_fill_held_line`` and
       ``tag_fetch_then_store`` in ``dv/top``
   * - 14
     - A FIXED write of 16 4-byte beats to a device FIFO is packed by address, so every beat lands on bytes 0 to 3
       and 15 are lost, and a FIXED read of 16 beats returns one value.
     - High
     - A FIXED burst is packed by beat number, and each line request reaches the far manager as a FIXED burst of
       its own beats.
     - ``fixed_fifo`` in ``dv/unit/axib``; ``axi_device`` in ``dv/top``
   * - 15
     - The read-data buffer sized for the average occupancy of 56 lines holds about 72 just before a tag line's
       fill returns, and with a line reserved at issue every read also holds one through the memory latency, so
       checked reads reach about 2.56 lines a flit.
     - Medium
     - The buffer has 256 lines and covers 1.43 reads a cycle over 170 cycles from issue to arrival, which the
       interface specification states.
     - ``targets_tag_checked_throughput`` and ``tag_checked_slow_memory`` in ``dv/top``; the 170-cycle runs of
       ``dv/unit/tagxc``
   * - 16
     - A store to one granule of a dirty word that holds an unseen double error re-encodes the word, so its other
       granules carry garbage under a good code and a later sync-mode check passes on it.
     - High
     - Damaged granules are held in a damaged-word table outside the rows, consulted by every lookup and cleared
       by no re-encode. A granule leaves it only when a new tag is stored to it.
     - ``dmg_store_one`` in ``dv/unit/tagc``; ``tag_damaged_store`` in ``dv/top``
   * - 17
     - After a double error in a dirty line a flush can neither write the word back as good nor mark it damaged in
       the carve-out, so it never reports done or leaves the line dirty, and after ``rst_n`` the older carve-out
       copy is answered as good.
     - Medium
     - A flush or eviction fills the damaged nibbles from the carve-out and writes the line back while the table
       goes on answering them as damaged. Range done reports the damaged words still held, a full table raises its
       own interrupt cause, and ``rst_n`` clears the table, as the interface specification states.
     - ``dmg_flush_unseen`` and ``dmg_full`` in ``dv/unit/tagc``; ``tag_damaged_flush`` in ``dv/top``

Review of the release changes
-----------------------------

The tag cache's report queue hold, the exclusive pairs across a link reset, the port delays of the unit layouts and
the 1R1W wrapper built of ``fakeregfile_64x64`` rows were reviewed after they were built, from the documents and the
RTL, by a reviewer who had no part in them. The RAM wrapper showed no fault. The rows continue the numbering.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 18
     - With the reader held, the report queue holds 24 reports and four more arrive as the hold rises. The 20
       operations already in the pipeline and the fills that they free can then add 36 more, which fills the 64
       entries exactly, so any new report source would overflow it.
     - Low
     - None. The hold level leaves no spare room, and the count is stated in the design specification. A new report
       source must lower the hold level.
     - ``rpt_room_a`` of ``qd_tagc_rpt_chk``; report_queue_full in ``dv/unit/tagc`` fills the queue to 29 entries
       only
   * - 19
     - An exclusive read is answered SLVERR by a link reset after it set a reservation at the far subordinate. The
       exclusive write that follows after the link reset gets EXOKAY from the far side, which the first wording of
       the link reset rule forbade. A two-line exclusive write cut by a link reset is answered OKAY, not SLVERR.
     - Low
     - The interface specification now says that an EXOKAY always comes from the far subordinate, and that an
       outstanding exclusive write is answered SLVERR only when it was sent over the link.
     - axi_exclusive_link_reset in ``dv/top``
   * - 20
     - A flop of ``qd_cport``, whose reference flop sees the clock 591 ps after the clock port at WC, drives a port
       into ``qd_crd``, whose reference sees it 78 ps after. Each unit's layout takes a fifth of the period for the
       other side, so both can meet timing while the joined path misses setup by the logic outside the budget plus
       the 513 ps between the references, and hold by up to 84 ps plus the same offset the other way.
     - Medium
     - ``make sta`` times the routed units joined by the top-level netlist, with their parasitics, at WC and BC.
       Each unit's clock delay is balanced from that corner's insertion delays, with 50 ps of uncertainty between
       units. The paths that it found were fixed in the RTL and the unit constraints: registered interfaces between
       the packer, its sources and the credit unit with port budgets by group (rows U1 to U8), no gates in the top
       level, hold margin at the unit ports, the strap register in the reset unit and the tag checker's pass flags
       on the last gate of the valid bits.
     - ``make sta`` at WC and BC. The joined timing is given in the README's Measured results (Layout and sign-off,
       Joined timing results)

Review of the timing between units
----------------------------------

The registered interfaces between the packer, its sources and the credit unit, the copy registers on macro pins and
the joined timing run were reviewed from the requirements, the plan and the timing document by a reviewer who had
no part in them. The reviewer worked cases through the new rules and reported the faults below, and the plan was
fixed before the work was built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U1
     - With every port budgeted at a fifth of the period, the heads reach the packer at 417 ps and the pops must
       leave by 1,666 ps. That leaves 1,249 ps for a fit and take of about 1.7 to 1.9 ns, so the packer fails its
       own layout whichever form of pop is built.
     - High
     - Ports that leave a flop, or only select into flops, get short budgets in the unit constraints, named by
       port group. Every other port keeps 417 ps, and the joined timing run checks that the budgets hold.
     - ``make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc``; ``make pnr`` of ``qd_txpk`` and its sources; ``make sta``
   * - U2
     - A pool holds 2 credits. The packer takes two messages and holds the debit of 2 in a register, while the
       credit unit loads its registered flags from the undebited count. The flag for at least two stays set, and
       the frame's next take sends two more messages on no credit.
     - High
     - The credit unit shows its flags net of any debit not yet applied, prepared for every debit and selected after
       its registers. The packer reads flags for at least one to at least four credits.
     - credit_edges in ``dv/top``, with ``qd_crd_loop_chk`` and the receive queues' bound checkers; the planted fault
       crd_debit_lost; the one-to-four credit checks of ``dv/unit/txpk`` and ``dv/unit/pkrx``
   * - U3
     - With a registered pop and heads read from source registers, the data heads L0 and L1 are taken, and in the
       frame's second take the heads still show L0 and L1. They are sent twice, or the source is masked and data
       falls to two lines a flit.
     - High
     - The heads that the packer reads in the cycle after a take already reflect it. The pop is a packer register
       and selects the source's heads prepared for none, one and two pops. No source is masked after a take.
     - targets_throughput and targets_tag_checked_throughput at 3.000 lines a flit; the exactly-once scoreboard of
       every x16 test in ``dv/top``; take_retrain_x16 and take_retrain_x8
   * - U4
     - A debit that arrives in the cycle in which the credit unit loads CRD_INIT after a retrain is not taken off the
       loaded value, so the pool keeps one credit too many for good and a later message overflows the peer's
       receive queue or resets the link.
     - Medium
     - The load value is prepared for every debit outcome of the load cycle, so a take in that cycle is taken off
       exactly once.
     - crdinit_take in ``dv/top``, with ``qd_crd_loop_chk`` and the load-cycle cover points of ``qd_crd_chk``; the
       planted fault crd_pending_debit_dropped
   * - U5
     - The joined run balances the units' clock delays at one corner only, so at the other corner a false skew
       between units hides real hold failures on the short paths from a flop to a select that the new rule creates.
     - Medium
     - Each unit's clock delay in the joined run is set per corner from that corner's insertion delays, and a
       stated clock uncertainty between units is added for setup and hold.
     - ``make sta`` at WC and at BC

Review of the changes after the joined timing run
-------------------------------------------------

The rules that the joined timing run added (fit fields from source flops, the payload a cycle after its take, the
home's read data behind registered pass flags, receive writes ahead of a registered accept, no gates in the top level
and hold margin at the unit ports) were reviewed from the requirements, the plan and the timing, layout and pipeline
documents by a reviewer who had no part in them. Consecutive takes at x16, two lanes a source, a dropped head, a flush
after a take, straddled lines and x8 gave no failing case. The plan was fixed for the faults below before the work was
built.

.. list-table::
   :header-rows: 1
   :widths: 4 36 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - U6
     - A sync-mode checked read misses in the tag cache, and its data reaches the data transmit queue through a
       select with its result applied a cycle later. The packer takes the line in the next cycle and sends protected
       data with status OK, while the check fails 20 cycles later. Keeping the lookup of the pass flag by identifier
       in front of the queue's write keeps the failing path.
     - High
     - The read's known and stale flags are looked up in its arrival cycle and registered, and that register gates
       the new entry's valid toward the packer in the next cycle. A refused entry is dropped at the queue's head and
       the line is sent later from the tag checker's read-data buffer.
     - tag_checked_miss_sync and tag_checked_miss_async in ``dv/top``; the planted fault home_pass_early;
       targets_latency with a checked read whose result is known on arrival
   * - U7
     - Registering the accept in front of the receive queues' write adds a cycle, and at the home the port is
       ``mc_req``, behind the tag checker. An idle checked read then reaches ``mc_req`` at cycle 9 of an 8-cycle
       budget.
     - Medium
     - The receive queues write the decoded entries of r3 into free rows whatever the accept, and the registered
       accept sets only valid flags, write pointers and credit returns in r4, so the commit costs no cycle. The
       budget is counted to ``mc_req`` at the home, checked reads included.
     - targets_latency measured at ``mc_req``; rx_commit_window_x16 and rx_commit_window_x8 in ``dv/top``; the
       receive queue cases of ``dv/unit/prim``; the planted fault rx_visible_early
   * - U8
     - Moving the payload leaves the fit fields as a select after flops in the source. The routed packer needs
       1,781 ps from the heads through the fit and take, so with the 350 ps select budget the loop is 2,131 ps
       against the 2,083 ps period, and its failing endpoints hold counts and costs, not payload.
     - Medium
     - Each source shows the fit fields of its four oldest entries straight from flops, at the flop budget, and the
       packer selects its two heads with its own pop register. The open frame's size is kept in fewer terms.
     - ``make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc`` and the same for each source; ``make pnr`` of ``qd_txpk``,
       ``qd_cport``, ``qd_axib`` and ``qd_strm``; ``make sta``
