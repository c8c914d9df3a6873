Design review
=============

The plan was reviewed before the design work by reviewers who had no part in it. They worked concrete cases through
it and reported only faults they could show. A second reading of the plan and the requirements added the cases
numbered R1 to R5, and a Murphi model of a retrain that only one die sees added R6. The table gives each failing case, its severity, the fix, and the test or run that covers it.
A row whose covering test does not exist yet says so.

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
     - Not built yet: the tag cache is not in this release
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
     - Specified in the interface specification (Ordering). The tag checker that makes use of it is not built yet
   * - 6
     - A fetch of an invalid nibble starts a fill, a store to the same granule passes it, and the fill hands the
       fetch the newer tag.
     - High
     - Every tag op holds a hazard-tracker entry until its lookup resolves.
     - Not built yet: the tag checker is not in this release
   * - 7
     - With a non-zero protected base, tag-line addresses fall outside the carve-out.
     - High
     - Tag-line address = carve-out base + ((A - protected base) >> 11) x 64.
     - Not built yet: the tag cache is not in this release
   * - 8
     - Nibble stores on one-port RAMs without a write mask cost two port cycles and read stale rows back to back.
     - High
     - 1R1W arrays in four banks, written two stages after the lookup, with forwarding.
     - Not built yet: the tag cache is not in this release
   * - 9
     - Checked reads at one tag lookup a cycle cap the link at 2.0 lines a flit.
     - High
     - Two lookups a cycle, and two accesses to one tag line share a lookup.
     - Not built yet: the tag cache is not in this release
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
     - ``latency`` and ``targets_latency`` in ``dv/top``; ``make synth`` timing of ``qd_txpk`` (``doc/timing.rst``)
   * - R1
     - A straddled line's header was accepted before a retrain. The receiver's queue is empty, so CRD_INIT
       advertises every entry, and the rest of the line arrives after the load without a new debit: one line more
       than the queue holds. A flit packed but not yet sequenced at the retrain has the same fault, and its header
       returns credits that CRD_INIT already counted.
     - High
     - A partly received line reserves its entry and is left out of CRD_INIT. Every granted flit is sequenced, and
       the messages the packer has debited but not yet planned are taken off the credit load. The second part was
       found by ``retrain`` in ``dv/top``, which saw a credit overflow before it was fixed.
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
     - Not built yet. Rule for the tag checker: every held or waiting request holds an entry until the
       memory-controller port accepts it, or it is suppressed or completes without a memory access.
     - Not built yet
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
     - Interface specification (Reset of one die); ``reset_host`` and ``reset_home`` in ``dv/top``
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
