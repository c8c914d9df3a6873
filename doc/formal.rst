Formal proofs
=============

The queues, the credit pools, the replay unit, the tag checker's hazard tracker and the AXI bridge's burst table
are proved with SymbiYosys.
Each proof has a small harness in ``formal/`` that instantiates one unit, drives its inputs freely within the
rules of its interface and checks the properties with immediate assertions, because the proof flow reads no SVA
implications or sequences. Each harness starts in reset and keeps whatever auxiliary state its properties need,
such as push and pop numbers or a count of the credits held by the peer.

Order is proved with a watched entry, which the three queue harnesses share (``formal/qd_order_watch_fv.sv``). It
picks a push number at random at the start of the proof, stores the data of that push and checks that the pop with
the same number returns it. Because the number is free, the proof
covers every entry, and it shows that nothing is lost, duplicated or reordered. A data width of 2 bits is enough for
this, because a fault can always give the watched entry data that differs from its neighbours.

The transmit queue harness keeps a watched entry of its own, because its entries can also leave without a pop. It
follows the entry from its push to the pop or drop that takes it off, with the late refusal and patch of the cycle
after its push applied, and it counts a drop whenever the queue holds an entry behind the pop that it does not show.
A hidden entry that was never refused, or a refused head that stays, then breaks the count or the watched entry's
checks.

The same properties are written as concurrent SVA in bound checkers in ``dv/chk``, so they run in every top-level
test in Verilator and in the simulator. The unit testbenches of the queues (``dv/unit/prim``), the replay unit, the
link state machine with its credit pools, the tag checker and the AXI bridge bind them too. In simulation the
queue checkers keep a full model of the queue instead of a watched entry.

Running the proofs
------------------

You run every proof with::

   make formal

The target prints one line a proof with its result, engine, kind of proof and run time, and fails when a proof
fails, errors, stays undecided or runs past ``FORMAL_TIMEOUT`` (300 s), when ``sby`` or ``yosys`` is missing, or when
the result cannot be read from the log. ``FORMAL_JOBS`` (2) sets how many proofs run at once. The work folders and
logs are written to ``build/formal``. In the last run of ``make formal``, in ``.ci/run``, every proof passed with
two proofs at a time. The times below are those that the target printed.

.. list-table:: Last run of make formal
   :header-rows: 1

   * - Proof
     - Result
     - Kind
     - Time
   * - ``qd_fifo``
     - Pass
     - Unbounded
     - 14 s
   * - ``qd_fifo_2w``
     - Pass
     - Unbounded
     - 4 s
   * - ``qd_rqueue``
     - Pass
     - Bounded, 9 cycles
     - 20 s
   * - ``qd_crd``
     - Pass
     - Unbounded
     - 6 s
   * - ``qd_rply``
     - Pass
     - Unbounded
     - 6 s
   * - ``qd_rply_progress``
     - Pass
     - Unbounded
     - 0 s
   * - ``qd_rply_fill``
     - Pass
     - Bounded, 140 cycles
     - 12 s
   * - ``qd_tagx_trk``
     - Pass
     - Bounded, 6 cycles
     - 21 s
   * - ``qd_axib_tab``
     - Pass
     - Bounded, 7 cycles
     - 7 s
   * - ``qd_txq``
     - Pass
     - Unbounded
     - 20 s
   * - ``qd_txq_plain``
     - Pass
     - Unbounded
     - 18 s
   * - ``qd_txq_deep``
     - Pass
     - Bounded, 12 cycles
     - 51 s

Properties
----------

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Size
     - Engine
     - Bound
     - SVA checker
   * - ``qd_fifo``
     - ``qd_fifo``
     - Every pop returns the entry of the same push number, the count equals pushes less pops, the head is valid
       exactly when the count is not zero
     - 4 entries of 2 bits
     - abc pdr
     - Unbounded
     - ``qd_fifo_order_chk``
   * - ``qd_fifo_2w``
     - ``qd_fifo_2w``
     - The same, with lane 0 numbered ahead of lane 1
     - 4 entries of 2 bits
     - abc pdr
     - Unbounded
     - ``qd_fifo_2w_order_chk``
   * - ``qd_rqueue``
     - ``qd_rqueue``
     - The same through the RAM banks and the output stage, with each pair of writes decided when it is written and
       counted at its commit in the next cycle. Free entries equal the depth less what is committed, no entry shows
       that was not committed, and nothing is dropped while a committed pair keeps to the free rows
     - 8 entries of 2 bits
     - abc bmc3
     - Bounded, 9 cycles
     - ``qd_rqueue_order_chk``
   * - ``qd_crd``
     - ``qd_crd``
     - Credits plus those held by the peer equal the peer's pool after a load or a clear, the peer never holds more
       than its pool, returns on offer never exceed those owed, every freed entry is owed once (in the owed count or
       the register of last cycle's frees), the pending flag matches the returns owed, and the overflow flag stays
       low
     - Full size, 10 pools
     - smtbmc, yices
     - Unbounded, k-induction at depth 3
     - ``qd_crd_loop_chk``
   * - ``qd_rply``
     - ``qd_rply``
     - The window holds at most 64 flits with the granted flit in flight, acks move the window forward and never past
       the newest flit, a replay reads only rows not yet written again, a stored flit stays in the window until
       an ack or a resynchronization covers it, and the replay pointer falls behind the newest flit only with a
       replay event, so no flit is sent again uncounted
     - Full size, 8-bit sequence numbers
     - smtbmc, yices
     - Unbounded, k-induction at depth 6
     - ``qd_rply_window_chk``
   * - ``qd_rply_progress``
     - ``qd_rply``
     - A window that waits for an ack starts a replay within ``cfg_rp_timeout`` cycles
     - Full size, timeout of 1 to 6 cycles
     - abc pdr
     - Unbounded
     - ``qd_rply_window_chk``
   * - ``qd_rply_fill``
     - ``qd_rply``
     - The window properties of ``qd_rply``, from reset with no ack, nak, flush or resynchronization, so that the
       window fills
     - Full size, 8-bit sequence numbers
     - smtbmc, yices
     - Bounded, 140 cycles
     - ``qd_rply_window_chk``
   * - ``qd_tagx_trk``
     - ``qd_tagx_trk``
     - A request never takes an entry that is still held, a later request to a line makes no lookup, memory
       request or completion, and is not freed, while an earlier request to that line is held, and a lookup never
       takes a ticket that is still out
     - Full size, 64 entries, 128 tickets
     - smtbmc, yices
     - Bounded, 6 cycles
     - ``qd_tagx_trk_order_chk``
   * - ``qd_axib_tab``
     - ``qd_axib_tab``
     - The bursts of one ID are freed in request order, and only the oldest open burst of an ID carries the head
       flag
     - Full size, 64 entries and 64 IDs, bursts of two IDs
     - abc bmc3
     - Bounded, 7 cycles
     - ``qd_axib_order_chk``
   * - ``qd_txq``
     - ``qd_txq``
     - An entry that leaves by a pop is the push of the same number, not refused and not pushed in the cycle before,
       with its payload at the popped lane. An entry leaves without a pop only when it is refused. The count equals
       pushes less leaves, no view shows a place that is not held, and a held entry is shown in its place exactly
       when it is not refused, with its fit and, at the two heads, its payload from the cycle after its push
     - 4 entries of 2 bits, 1 fit bit, 1 patch bit
     - abc pdr
     - Unbounded
     - ``qd_txq_order_chk``, ``qd_txq_chk``
   * - ``qd_txq_plain``
     - ``qd_txq``
     - The same, for a queue built without late checks (``LATE_CHECK`` 0), whose source sets no check
     - 4 entries of 2 bits, 1 fit bit, 1 patch bit
     - abc pdr
     - Unbounded
     - ``qd_txq_order_chk``, ``qd_txq_chk``
   * - ``qd_txq_deep``
     - ``qd_txq``
     - The same, with the places past the four views read from the entry flops
     - 6 entries of 2 bits, 1 fit bit, 1 patch bit
     - abc bmc3
     - Bounded, 12 cycles
     - ``qd_txq_order_chk``, ``qd_txq_chk``

Assumptions
-----------

Each harness assumes only what the neighbouring unit guarantees. The two-lane queues get a lane 1 request only with
lane 0 and a pop only of a valid lane. The receive queue gets no more writes than it has free entries.

The credit harness keeps the role strap fixed. The packer spends at most two credits a pool a cycle and never more
than the pool holds, and it takes no returns in a snapshot cycle. The peer returns only credits that it holds, sends
no return in the cycle of a load, and loads no more than its pool and no less than the credits held and spent in
that cycle. The receive queues free no more entries than the own pool holds.

The replay harness cuts the replay buffer and the receive side out of the proof, so the read data, the peer's acks
and naks and the SEQ_SYNC numbers are free. A flit's ack is taken as covering it when the ack lies in the window and
the flit lies before the acked number, and a resynchronization when its number lies in the window and the flit lies
before it. The window proof also proves two helper invariants that make it inductive: the window plus the granted
flit in flight holds at most 64 flits, and the replay pointer plus that flit lies at most 64 flits behind the newest.

The tracker harness cuts the payload RAM and the RAMs of fields by identifier out of the proof, so what they read
back is free. It watches two entries picked at random, an earlier and a later one. The tag cache answers only
lookups that it has taken and not yet answered, each once, and accepts only a check or fetch that it has taken and
neither accepted nor answered. Without that rule the proof finds a false fault, in which an answer for an entry that never
sent a lookup suppresses a write that already waits in the memory request stage.

The fill proof adds to the replay harness the assumptions that the link stays active and advances every cycle,
and that no ack, nak, flush or SEQ_SYNC arrives. The timeout is any fixed nonzero value. A full window is then
reached from reset after about 130 cycles.

The burst table harness watches one burst, picked at random by its ID and its number among the bursts of that ID,
and counts the earlier bursts of its ID that are still open. The bridge frees only a head entry, by that entry's
own ID, and it closes a burst when it frees the entry, as the write side does. Bursts of only two IDs are taken,
the watched one and one other, both picked at random. The table treats every ID alike, and a free choice of all
64 IDs made the seventh cycle take several minutes.

The transmit queue harness takes a lane 1 push only with lane 0 and a lane 1 pop only with lane 0. The packer pops
only heads that it saw shown behind its own pop in the cycle before, which includes the cycle after a flush, where
the queue ignores the pop. The source refuses or patches late only a lane that it pushed in the cycle before. Every
other input is free, the checks and pass flags included, so pushes, refusals at the push, checks, late refusals, pass
flags, patches, pops and flushes come in any mix.

Note that the replay pointer can fall behind the window when an ack arrives during a replay. The unit then resends
flits that the peer has already taken and drops, which is harmless because their rows have not been written again.

Fault checks
------------

Each proof was shown to fail on a copy of the RTL with a one-line fault. The faulted copies are not kept.
``dv/mutants/plant.py`` runs only the testbenches under ``dv``, so it cannot score a proof, and these runs were made
outside it, each with the proof's job file pointed at the faulted copy.

.. list-table:: Faults
   :header-rows: 1

   * - Proof
     - Fault
     - Result
   * - ``qd_fifo``
     - A push into an empty head skips the ring check, so it can overtake entries in the ring
     - Fails at step 6
   * - ``qd_fifo_2w``
     - Lane 1 writes at the lane 0 pointer
     - Fails
   * - ``qd_rqueue``
     - The first RAM lane always takes lane 0 data, also when lane 0 went through the bypass
     - Fails at step 7
   * - ``qd_rqueue``
     - A written entry shows in the stage before its commit
     - Fails at step 2
   * - ``qd_crd``
     - A debit of one credit is not taken off the pool
     - Fails
   * - ``qd_crd``
     - A snapshot drops the entries freed in its own cycle
     - Fails in the base case
   * - ``qd_rply``
     - A new flit is granted when the window already holds 64
     - Undecided: the induction fails and the base case passes to depth 6, because a full window is first reached
       after about 130 cycles
   * - ``qd_rply_fill``
     - The same fault
     - Fails at step 131 in 54 s
   * - ``qd_rply``
     - An ack moves the window one flit past the acked number
     - Fails
   * - ``qd_rply``
     - A NAK or SEQ_SYNC that starts at the next sequence number with no replay running still restarts, so the
       replay pointer falls one behind a flit stored and sent as new in that cycle (the RTL without ``nak_none`` and
       ``sync_none``)
     - Fails at step 4
   * - ``qd_rply_progress``
     - The replay timer expires one cycle late
     - Fails
   * - ``qd_tagx_trk``
     - The free row search offers again the row taken in the same cycle
     - Fails at step 3
   * - ``qd_tagx_trk``
     - A lane 0 request never waits for an earlier request to its line
     - Fails at step 4
   * - ``qd_axib_tab``
     - A new burst becomes the head of its ID when one earlier burst of the ID is open
     - Fails at step 4
   * - ``qd_txq``
     - Lane 1 writes at the lane 0 pointer
     - Fails at step 5
   * - ``qd_txq``
     - A refused head behind the pop is never dropped
     - Fails at step 4
   * - ``qd_txq``
     - A view's refused flag leaves out the late refusal of its cycle
     - Fails at step 4
   * - ``qd_txq``
     - The pop in the cycle after a flush is applied
     - Fails at step 5
   * - ``qd_txq_deep``
     - Lane 1 writes at the lane 0 pointer
     - Fails at step 5
   * - ``qd_txq_deep``
     - An entry past the views loses the refusal it was pushed with
     - Fails at step 6

Planted faults in the checkers
------------------------------

Each order checker was shown to fire on a copy of the RTL with a one-line fault. The faults below are deliberate test
bugs, listed with their old and new text in ``dv/mutants/planted.tsv``, and the product never carries one. You run
them with::

   python3 dv/mutants/plant.py [-j JOBS] [NAME ...]

The script copies the sources for each fault, applies it, runs the unit testbench that binds the checker, and
reports a fault as caught only when that checker's own assertion fails and the testbench passes on the unchanged
copy. It is a sign-off run and not part of CI. On the RTL of this release ``python3 dv/mutants/plant.py -j 4`` ran
all 24 rows in 15 minutes, and 23 were caught. In the one other row
(``home_pass_early_unit``) the cport testbench failed, but ``a_pop_held`` of ``qd_txq_chk`` stopped the run before
``qd_cport_chk`` fired, so the script scores it as caught by another checker. The top-level row ``home_pass_early``
plants the same fault and was caught. The table below gives the assertion that stopped each checker row.

.. list-table:: Planted faults in the checkers
   :header-rows: 1

   * - Checker
     - Fault
     - Testbench
     - Result
   * - ``qd_fifo_order_chk``
     - A push into an empty head skips the ring check (``qd_fifo.sv``)
     - ``dv/unit/prim``
     - Fires (``a_fifo_order``)
   * - ``qd_fifo_2w_order_chk``
     - Lane 1 writes at the lane 0 pointer (``qd_fifo_2w.sv``)
     - ``dv/unit/prim``
     - Fires (``a_fifo_2w_order0``)
   * - ``qd_rqueue_order_chk``
     - The first RAM lane always takes lane 0 data (``qd_rqueue.sv``)
     - ``dv/unit/prim``
     - Fires (``a_rqueue_order0``)
   * - ``qd_rqueue_order_chk``
     - A written entry shows in the stage before its commit (``qd_rqueue.sv``)
     - ``dv/unit/prim``
     - Fires (``a_rqueue_shown0``)
   * - ``qd_crd_chk``
     - The available count ignores a double debit (``qd_crd.sv``, ``crd_debit_lost``)
     - ``dv/unit/lsm``
     - Fires (``a_credit_flags``)
   * - ``qd_crd_loop_chk``
     - A pending debit is not taken off the spendable count (``qd_crd.sv``, ``crd_pending_debit_dropped``)
     - ``dv/unit/lsm``
     - Fires (``a_crd_conserved``)
   * - ``qd_rply_window_chk``
     - A new flit is granted into a full window (``qd_rply.sv``)
     - ``dv/unit/rply``
     - Fires (``a_rply_window``)
   * - ``qd_tagx_trk_order_chk``
     - A lane 0 request never waits for an earlier request to its line (``qd_tagx_trk.sv``)
     - ``dv/unit/tagx``
     - Fires (``a_trk_line_order``), in the same cycle as ``one_head_a`` of ``qd_tagx_chk``
   * - ``qd_axib_order_chk``
     - A read response frees any entry of its ID, not only the head (``qd_axib_rd.sv``)
     - ``dv/unit/axib``
     - Fires (``a_free_oldest``)
   * - ``qd_txq_order_chk``
     - Lane 1 writes at the lane 0 pointer (``qd_txq.sv``)
     - ``dv/unit/prim``
     - Fires (``a_txq_payload``)
   * - ``qd_rply_window_chk``
     - The replay timer expires one cycle before its count reaches the timeout (``qd_rply.sv``,
       ``rply_timer_early``)
     - ``dv/unit/rply``
     - Fires (``a_rply_expiry_due``)
   * - ``qd_lsm_chk``
     - Each CRD_INIT names the pool with the lowest bit of its number flipped (``qd_lsm_round.sv``,
       ``lsm_init_pool_order``)
     - ``dv/unit/lsm``
     - Fires (``a_sb_order``)
   * - ``qd_lsm_chk``
     - A die released with its link up sends and receives before the link falls (``qd_lsm_phy.sv``,
       ``lsm_framed_before_fall``)
     - ``dv/unit/lsm``
     - Fires (``a_framed_after_fall``)
   * - ``qd_lsm_chk``
     - A NAK is counted in a half 0 handed to the PHY while its link is down (``qd_lsm_phy.sv``,
       ``lsm_nak_link_down``)
     - ``dv/unit/lsm``
     - Fires (``a_nak_count_sent``)
   * - ``qd_cport_chk``
     - A queue view shows its entry in the cycle in which a late refusal holds it (``qd_txq.sv``,
       ``home_pass_early_unit``)
     - ``dv/unit/cport``
     - The testbench fails on ``a_pop_held`` of ``qd_txq_chk`` first

Limits
------

The receive queue proof is bounded to 9 cycles, because the watched-entry proof through the RAM banks did not close
with abc pdr in ten minutes. Nine cycles fill and empty all 8 entries once and wrap both pointers.

The hazard tracker proof is bounded to 6 cycles, because each further cycle takes several minutes. Six cycles
reach a few requests on one line with their lookups and memory requests, far from a full tracker.

The replay fill proof is bounded to 140 cycles, which is enough to fill the window from reset and try one more
grant. It covers only the run without acks, and the window proof covers the rest by induction.

The transmit queue proof is unbounded at 4 entries, the stream unit's depth, where every held entry sits in a view
and only payload is read from the entry flops. At 5 entries abc pdr proved the same properties in 452 s, and at 6
entries in 407 s and 420 s in two runs, with other work on the machine, all past ``FORMAL_TIMEOUT``. The proof at
6 entries, the depth of the line queues, is therefore bounded to 12 cycles. The queue can be full at step 5, and a
refusal lost at place 4 or 5 fails at step 6.

The burst table proof is bounded to 7 cycles, because the eighth cycle took more than two minutes. Seven cycles
reach two bursts of one ID, the first freed, and the second made head and freed. The proof covers the table alone.
The bridge's choice of which head entry a response frees is covered by ``qd_axib_order_chk`` in simulation.
