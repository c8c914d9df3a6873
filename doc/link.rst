Link replay
===========

Every payload flit carries an 8-bit sequence number and stays in the sender's replay buffer until the peer
acknowledges it. Every flit, idle or payload, new or replayed, carries the sender's current ack and a NAK bit. A
receiver takes payload flits only in sequence order, so each flit is delivered exactly once and in order. Lost flits
are recovered by go-back-N replay, started by a NAK or by the replay timer. After a retrain the two dies resynchronize
their sequence state and credit pools over the sideband before new payload flows again.

The replay unit (``qd_rply``) implements the rules on this page. The resynchronization round itself, its epochs and
the link states belong to the link state machine and are described in the Link states specification, section
Resynchronization. The protocol was model-checked before the RTL was written (see `Model`_).

Sequence numbers and acks
-------------------------

After a link reset the first payload flit has sequence number 0, the receiver expects 0 and the ack it sends is
therefore 255. All sequence arithmetic is modulo 256. The replay buffer holds 64 flits, so at most 64 payload flits
are unacknowledged.

The ack field holds the last sequence number accepted in order. It is inserted in the last CRC stage, so an ack is
never older than the flit that carries it.

Let *base* be the oldest unacknowledged sequence number and *used* the number of unacknowledged flits. A received ack
*A* is in the window when (*A* + 1 - *base*) mod 256 <= *used*. An ack in the window frees every flit up to and
including *A*, and is ack progress when it frees at least one. An ack outside the window is stale and is ignored.
Stale acks do occur, for example in flits that were in flight while a SEQ_SYNC freed the flits they acknowledge.

Ack and NAK are taken from every flit whose half 0 CRC is good, whatever the CRC of half 1, the stream code or the
sequence number. Idle flits, duplicates and flits discarded in an error episode therefore still deliver acks. Nothing
is taken from a flit whose half 0 CRC is bad.

Ack hold
--------

A SEQ_SYNC frees flits at the peer like an ack, but it travels on the sideband and can arrive long after the acks
that the main band carried in the meantime. When only one die retrains, the other stays active and keeps sending new
flits. If it could move its window 192 flits past the SEQ_SYNC number, that number would fall back inside its window
and free flits that were never accepted.

A die therefore holds its sent ack from the start of every round until it has taken the peer's SEQ_SYNC of that
round. While held, the sent ack is the lesser of the real ack and the ack of the first held cycle plus 128. The peer's
window then stays less than 192 past the SEQ_SYNC number, and the peer can still send about 190 flits before it
waits, so a sideband within the latency limit of the interface specification does not stall it long enough for four
replays to ask for a retrain. A hold that is still set when a later round starts keeps its value. The NAK is not
affected, and the SEQ_SYNC itself always carries the real next expected number.

Receive rules
-------------

A receiver compares the sequence number *S* of each payload flit with its next expected number *E*.

.. list-table::
   :header-rows: 1

   * - Flit
     - Action
   * - Both halves' CRCs good, payload, *S* = *E*
     - Accepted. *E* advances, the flit's messages and credit returns are committed and an open error episode closes.
   * - Both good, payload, (*E* - *S*) mod 256 in 1 to 64
     - Duplicate, dropped without a NAK.
   * - Both good, payload, any other *S*
     - Sequence gap. The flit is discarded and an error episode opens if none is open.
   * - Both good, idle
     - Only ack and NAK are used.
   * - Either CRC bad, any flit
     - Discarded, and an error episode opens if none is open. Ack and NAK are still used if half 0 is good.
   * - Half 0 good with a reserved stream code
     - Fatal link error.

Opening an error episode owes exactly one NAK, which is set in the next half 0 transmitted, whatever its kind. No
other NAK is sent until the episode closes, and only the acceptance of the expected flit closes it. A half 1 that
arrives without its half 0, which happens only when a flush ends between the two halves of a flit, is dropped and
opens no episode. Such an episode would stay open until the peer next sent payload and hold back the NAK of a later
real loss, for example of the flit that carries the only ack for a full replay buffer. A bad CRC on an
idle flit also opens an episode, because a bad half 0 cannot be told apart from a payload flit. The episode survives
a retrain, and the replay that follows the peer's SEQ_SYNC closes it. If the NAK is lost, the peer's replay timer
recovers the link.

Replay
------

A sender replays go-back-N, from the start point through the newest stored flit. A replay starts on any of these
events:

* A NAK whose ack is in the window. The ack is applied first and the replay starts at *A* + 1. A NAK with a stale ack
  is obsolete, because the peer has accepted a flit since it was sent, and is ignored. So is a NAK that asks for the
  start point of the replay already running.
* Replay timer expiry. The timer counts clock cycles while flits are unacknowledged. It restarts on ack progress, on
  expiry and on SEQ_SYNC, and it expires after ``cfg_rp_timeout`` cycles (256 after reset). The replay starts at the
  oldest unacknowledged flit.
* The peer's SEQ_SYNC with its next expected number *N*. If *N* - 1 is an ack in the window, every flit before *N* is
  freed and the replay starts at *N*. Otherwise *N* is stale and the replay starts at the oldest unacknowledged flit.

A replay event with nothing unacknowledged does nothing. An event during a replay restarts it, except that a NAK or
SEQ_SYNC that leaves nothing unacknowledged ends the replay, which is not counted. New payload flits are
not granted while a replay is in progress. A flit granted before the replay started is still stored under the next
sequence number, and the replay includes it.

Replays started by a NAK or by timer expiry are counted. The count clears on ack progress and on SEQ_SYNC. The fourth
replay without progress pulses ``rp_lsm_retrain_req`` and clears the count, so another four ask again.

During resynchronization, acks, NAKs, replays and the timer work as in the active state. Only new payload is held
back. ``rp_lsm_empty`` is high when nothing is unacknowledged and no granted flit is still on its way into the replay
buffer, and DRAINED follows it.

A link reset (``lsm_rp_flush``) empties the replay buffer, returns the next sequence number and the next expected
number to 0, closes any error episode, cancels any replay and clears the replay count and the timer. It takes effect
at a flit boundary: a flit whose half 0 has been sent is completed with its own half 1, new or replayed, and idle
flits follow. While the flush is high, nothing received is accepted or counted, and no ack, NAK, stream code or CRC
error is taken from it. This also holds for a half that arrives in the last two cycles of the flush and is checked
after it has ended. A half that arrives in the four cycles before the flush rises may or may not be
counted or reported.

Model
-----

The Murphi model ``dv/model/qd_link.m`` holds two dies, each with a replay buffer of four flits (two in the
one-sided configuration) and 3-bit sequence numbers, a main band in each direction that corrupts flits, an in-order sideband and a credit pool of two. A received
flit is good, bad in half 0 (nothing used) or bad in half 1 (ack and NAK used). The replay timer may expire at any
time while flits are unacknowledged, which covers every timeout value. The rules above and the round of the Link
states specification are in the model, scaled down: a duplicate is 1 to 4 behind, a gap 1 to 3 ahead, and the 4-bit
epoch is 2 bits with one epoch ahead counted as newer. The ack hold caps the ack at 8 - 2 x the buffer size past its
held value, which scales the design's 128 (256 - 2 x 64). ``dv/model/qd_link.sh`` builds and runs it (apt package rumur,
C compiled with -O2 -mcx16), and ends with a line of passed and failed configurations.

The model checks these properties:

* Every freed flit has been accepted by the peer, and no flit is accepted before it is sent.
* No sequence number, ack or epoch is ever taken for another one with the same wire value. The model keeps exact
  values beside the wire values to check this.
* Messages are accepted exactly once and in order, and a receive queue never overflows.
* Credits at the sender, messages in flight, receive entries in use, pending returns and returns in flight add up to
  the pool. While a CRD_INIT is outstanding, its count, the entries in use and the pending returns add up to the pool.
* Every sideband message of the current epoch arrives in a state that expects it (see the table below).
* From every reachable state both dies can return to active with empty replay buffers and every credit home, so the
  link can never be trapped in a deadlock or a livelock.

.. list-table:: Expected sideband messages
   :header-rows: 1

   * - Message
     - Expected when
   * - SEQ_SYNC
     - Resynchronizing, and the peer's SEQ_SYNC of this round not yet received
   * - DRAINED
     - The peer's SEQ_SYNC received, its DRAINED not yet
   * - CRD_INIT
     - DRAINED sent and received, own CRD_INIT sent, the peer's CRD_INIT not yet loaded
   * - CRD_DONE
     - The peer's CRD_INIT loaded, its CRD_DONE not yet received

The model runs in three configurations, because one that holds all of them would not finish in five minutes.
Together they take under five minutes on two cores.

.. list-table:: Model results
   :header-rows: 1

   * - Configuration
     - Content
     - States
     - Result
   * - replay
     - One die fills its buffer with message flits and flits of other traffic, the other returns credits. No retrain.
     - 2.10 million
     - Pass
   * - resync
     - The PHY may retrain the link at any point, also during resynchronization. The message die sends message flits
       only, so its buffer holds at most two flits.
     - 1.78 million
     - Pass
   * - one_sided
     - The PHY retrains one die alone at any point, and the other die stays active and sends flits of other traffic
       without limit while the SEQ_SYNC waits on the sideband. No messages, two-flit buffers.
     - 0.20 million
     - Pass

The model leaves out the following:

* Only one die sends messages, and the other sends credit returns. The rules are the same on both dies, and acks and
  returns still travel both ways in sequenced, replayed flits.
* At most one flit is in flight in each direction of the main band, and it is overtaken by at most two new flits
  of the other direction. The real main band holds about 15 flits against a window of 64. Without the bound, a flit
  held back for ever would bring an ack that aliases only in the model's small sequence space.
* Only one die retrains alone, and only while it is not a round ahead, so that the 2-bit epoch cannot alias.
* A flit is lost without a CRC error only in a retrain, as on the real PHY.
* An idle flit is only sent when it carries an ack the peer has not yet had, or a NAK.
* The replay count is not kept. The resync configuration lets a retrain begin at any point, which covers every point at
  which four replays could ask for one. The count is tested in the qd_rply testbench.
* A retrain begins only while no sideband message is two rounds old, because a 2-bit epoch would alias beyond that.
  The design's 4-bit epoch holds up to seven rounds, far more than the sideband latency allows.
* The model has one credit pool, no transmit pipeline and no replay buffer RAM.

Both dies see every retrain in the model, so a die never meets a message one epoch ahead without a retrain of its own
to enter. The restart at the peer's epoch from the active state is therefore not reached in the model, and the link
state machine testbench covers it.

Decisions
---------

These rules were fixed while the model was built, and the RTL follows them.

* Ack and NAK come from every flit with a good half 0, also when half 1 is bad.
* Any bad CRC opens an error episode, also on an idle flit, and the episode survives a retrain.
* A NAK with a stale ack is ignored, and a NAK replays from the flit after its ack.
* SEQ_SYNC is applied as an ack of *N* - 1 under the window rule, followed by a replay that is not counted.
* The sent ack is held from the start of a round until the peer's SEQ_SYNC of the round is taken. With the cap at 5
  past the held value in the one-sided configuration the model passes, and at 6 it finds ack aliasing, so the
  design's 128 is well inside the limit of 191.
* DRAINED needs only an empty own replay buffer, not the peer's SEQ_SYNC.
* CRD_INIT goes out in the same step that completes the DRAINED exchange, and pending returns clear in the same cycle.

Model counterexamples
---------------------

Each fault below was applied to a copy of the model, and the model found a counterexample. The named test runs the
case against the RTL.

.. list-table::
   :header-rows: 1

   * - Test
     - Fault and counterexample
     - Property that failed
     - Testbench
   * - ``ack_in_idle``
     - Acks taken only from accepted flits. The flit that held the only ack is corrupted and the peer sends only idle
       flits after it.
     - Liveness
     - qd_rply
   * - ``lost_nak_timer``
     - No replay timer. The only NAK of an episode is lost.
     - Deadlock
     - qd_rply
   * - ``stale_seq_sync``
     - SEQ_SYNC taken as an ack without the window rule. Acks in idle flits freed the flits it covers before it
       arrived.
     - Ack aliasing
     - qd_rply
   * - ``drained_before_empty``
     - DRAINED sent with flits unacknowledged.
     - Credit conservation
     - qd_rply (``rp_lsm_empty``), qd_lsm
   * - ``early_seq_sync``
     - A SEQ_SYNC one epoch ahead dropped. It arrives before this die sees the retrain.
     - Unexpected DRAINED
     - qd_rply (skewed SEQ_SYNC), qd_lsm
   * - ``retrain_in_resync``
     - Epoch not checked. A second retrain during resynchronization leaves messages of the first round.
     - Unexpected DRAINED
     - qd_rply, qd_lsm
   * - ``slow_sideband``
     - Active on loading CRD_INIT, without waiting for the peer's CRD_DONE.
     - Credit conservation
     - qd_lsm
   * - ``phy_retrain``
     - Pending returns kept after CRD_INIT, or counted as entries in use in it.
     - Credit conservation
     - qd_lsm
   * - ``full_buffer_timer``
     - Gap window one flit wider, so a duplicate a full buffer behind looks like a gap. The timer replays a full
       buffer whose acks were lost.
     - Sequence aliasing
     - qd_rply
   * - ``late_seq_sync``
     - No ack hold. One die retrains alone, the other sends and frees more than a window of flits while the
       SEQ_SYNC waits on the sideband, and the SEQ_SYNC frees flits that were never accepted.
     - Ack aliasing
     - top level, qd_rply (``ack_hold_cap``)

The link state machine testbench has no scenario written for the two CRD_INIT faults alone, and its checks run in
every scenario. ``slow_sideband`` makes the sideband slower than the main band's round trip, so that a die that
became active on its loads would send credit returns ahead of the peer's load, and the testbench fails a die that
becomes active without every CRD_INIT and the CRD_DONE of its round. ``phy_retrain`` and the later retrain
scenarios run under traffic, and at each CRD_INIT snapshot the testbench checks that the counts leave out only the
entries in use and the partly received lines, and that no return from before it stays on offer. At the top level
``retrain_slow_sideband`` and ``retrain_credits`` cover the same rules (Design review, row 3).

Faults that the model tolerated, with the link still correct but slower: acks taken only when both halves are good,
a NAK applied before its ack, SEQ_SYNC without its replay, and an episode that never closes.
