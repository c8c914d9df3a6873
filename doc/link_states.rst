Link states
===========

The link state machine (``qd_lsm``) brings the link up, keeps the two dies in step through every retrain and resets
the link after a fatal error. It owns the PHY framing and the sideband, and it tells the replay unit, the credit
pools, the packer, the unpacker and the coherent port when to run, when to resynchronize and when to flush. The
credit pools (``qd_crd``) are described at the end of this document because their initialization is driven from here.

States
------

The state is visible in ``LINK_STATUS`` bits 3:0.

.. list-table::
   :header-rows: 1

   * - Code
     - State
     - What the adapter does
     - Leaves for
   * - 0
     - Reset
     - One cycle after ``rst_n`` is released
     - Parameter exchange
   * - 1
     - Parameter exchange
     - Sends PARAM every 64 cycles, holds the other units flushed
     - Resynchronization, or retrain while it waits for the link
   * - 2
     - Resynchronization
     - Runs one round (SEQ_SYNC, DRAINED, CRD_INIT, CRD_DONE), replays, sends no new payload
     - Active, or retrain on a link fall
   * - 3
     - Active
     - Sends new payload flits
     - Retrain on a link fall, resynchronization when the peer starts a newer round, low-power drain
   * - 4
     - Retrain
     - Waits for ``phy_link_up`` on a known flit boundary
     - Resynchronization
   * - 5
     - Low-power drain
     - Closes the request ports and runs as in the active state until both dies are quiet
     - Low power, active when the drain is abandoned, retrain on a link fall, resynchronization when the peer
       starts a newer round
   * - 6
     - Low power
     - Transmits nothing, asks for a retrain on a wake
     - Retrain on the link fall that the wake causes, resynchronization when the peer starts a newer round
   * - 7
     - Link reset
     - Pulses the link reset, flushes, sends ERROR when this die found the error
     - Parameter exchange

A fatal error, a received ERROR or a peer reset moves every state after parameter exchange to link reset. The request
ports take traffic in every state but the low-power drain and low power (see the interface specification, section Clock,
reset and roles).

Parameter exchange
------------------

PARAM carries the role, ``peer_seen``, version 1 and both widths as supported. Any PARAM of the peer sets ``peer_seen``,
one of the wrong role or version included, and a PARAM is sent at once when it becomes set. The adapter repeats PARAM
every 64 cycles and leaves the state when it has received a PARAM with ``peer_seen`` set and has sent at least one
itself. Neither die therefore depends on the other leaving reset first, and a die that stops repeating has always told
the other that it was seen.

A PARAM from a peer of the same role or of another version is a configuration error. The adapter stays in parameter
exchange until a correct PARAM arrives, and shows cause 7 (``FATAL_CONFIG``) in ``LINK_STATUS`` bits 15:12 from then
until the next link reset.

After parameter exchange the adapter needs the link up on a known flit boundary. A boundary is known after a rise of
``phy_link_up`` that this die has seen since its last link reset. A link that is already up when ``rst_n`` is
released, or that stayed up through a link reset, has no known boundary, so the adapter asks the PHY to retrain it.
The retrain also drops flits of the old session that are still on the main band.

Framing
-------

At x16 the CRC stage register drives ``phy_tx_data`` directly and the transmit pipeline advances every cycle.
``phy_tx_valid`` follows the pipeline's own valid flag while the link is up on a known boundary, starting at the
first half 0 after link-up. The receive side registers every valid half and counts halves from link-up, so the first
valid half after a rise is half 0. When ``rst_n`` is released with ``phy_link_up`` already high, the adapter keeps
``phy_tx_valid`` low and takes no half from ``phy_rx_data`` until ``phy_link_up`` has fallen and risen again.

The width is sampled when ``phy_link_up`` rises. At x8 the pipeline advances every other cycle. A half goes out as
bits 511:0 then bits 1023:512, both in bits 511:0 of ``phy_tx_data``, and bits 1023:512 are zero. On receive the first
beat is written into the low half of the receive register and the second into the high half, and the half is valid
in the cycle after its second beat. Lane degrade needs nothing more: a retrain that comes back at x8 runs at x8.

Resynchronization
-----------------

Every round of resynchronization has a 4-bit epoch, carried in every SEQ_SYNC, DRAINED, CRD_INIT and CRD_DONE.
A round starts when the link is up on a known boundary after parameter exchange or after a retrain. The new epoch is
the old one plus one, or the peer's epoch when a newer one has already arrived. An epoch is newer when it is one to
seven ahead, modulo 16. Parameter exchange resets the epoch to zero, so the first round is epoch 1.

.. list-table:: One round
   :header-rows: 1

   * - Step
     - Condition
     - Action
   * - 1
     - Round starts
     - Hold the sent ack (``lsm_rp_ack_hold``) and send SEQ_SYNC with ``rp_lsm_next_seq``
   * - 2
     - The peer's SEQ_SYNC of this epoch has arrived
     - Pulse ``lsm_rp_sync_valid`` with its number, once, and release the ack hold
   * - 3
     - SEQ_SYNC sent and ``rp_lsm_empty``
     - Send DRAINED
   * - 4
     - DRAINED sent and the peer's DRAINED of this epoch received
     - Pulse ``lsm_crd_snap``, then send CRD_INIT for pools 0 to 9 with the snapshot counts
   * - 5
     - Each CRD_INIT of this epoch as it arrives
     - Load it into the credit pools
   * - 6
     - All ten loaded and all ten of this die's CRD_INIT sent
     - Send CRD_DONE
   * - 7
     - Loaded, CRD_DONE sent and the peer's CRD_DONE of this epoch received
     - Become active

Messages of an older epoch are dropped. SEQ_SYNC and DRAINED of a newer epoch can arrive before this die has started
that round, for example when its own ``phy_link_up`` rises later than the peer's. They are kept, and the round that
starts next takes the peer's epoch. When such a message arrives in resynchronization, in the active state, in the low-
power drain or in low power, the round restarts at once with the peer's epoch. CRD_INIT and CRD_DONE are only taken in
the die's own round, because the peer sends them only after it has seen this die's DRAINED of the same round.

CRD_DONE exists because the sideband can be slower than the main band. A die that loaded the peer's CRD_INIT and
sent new payload at once could deliver credit returns to the peer before the peer's own load, which would then
overwrite them.

Retrain
-------

A retrain starts on a fall of ``phy_link_up``, whether the PHY retrains on its own or on request. A request comes from
``rp_lsm_retrain_req``, from ``LINK_CTRL`` bit 0 or from the resynchronization timeout, and only in resynchronization
or the active state. The adapter holds ``phy_retrain_req`` until ``phy_retrain_ack`` and asks again only after the
link has fallen. A fall during resynchronization abandons the round, and the next rise starts a new one.

A round that is not active 4,096 cycles after it started counts as a failed retrain and requests another. A round
that the replay unit ends with a retrain request before it is active counts as a failed retrain too, because a link
that loses every flit in one direction would otherwise retrain forever without reaching the timeout. A round
that restarts for a newer peer epoch during resynchronization keeps its timer running, and one entered from the
active state starts it at zero. ``RETRAIN_LIMIT`` failures in a row are fatal, so with
the reset value of 4 the fourth timeout resets the link. A value of 0 or 1 makes the first timeout fatal. The count
clears when the link becomes active.

Low power
---------

A die asks for low power when software writes ``LP_CTRL`` bit 0, or when ``LP_IDLE`` is not zero and the die has been
quiet with no request at its ports for that many cycles. It sends LP_REQ in the active state. The peer answers LP_NAK
when a request was valid at one of its request ports within the last 64 cycles, or when it entered the active state
within the last 64 cycles, and LP_ACK otherwise. A die that answers LP_ACK, or that takes LP_ACK for its own request,
enters the drain. Requests that cross are joined into the host's attempt: a host whose own request is on the way ignores
the home's LP_REQ, and a home in the same case answers the host's request by the rule above and withdraws its own. A die
that takes LP_ACK while a request waits at its port abandons at once.

A die is quiet when its replay buffer is empty, no credit return is owed, no transmit queue holds a message, every
receive pool is free, no output port holds a message and no request or snoop of its own waits for an answer. The
coherent port, the AXI bridge and the stream unit each report their part in a registered idle flag
(``cp_lsm_idle``, ``ax_lsm_idle``, ``st_lsm_idle``). A die counts its quiet cycles again from the start of a
drain, because the last request that a port can take before it closes reaches the idle flags in the drain's first
cycle. Whenever a draining die has been quiet with a receive sequence number it has not yet reported, it sends
DRAINED with that number. The number is the next expected sequence number of two cycles before the quiet flag,
because the idle flags show the receive queues a cycle late and a flit's messages can reach the queues a cycle
after the number moves. The die enters low power when it is
still quiet, its last DRAINED carries its current next expected number, and the peer's last DRAINED carries this
die's next transmit sequence number. The peer's DRAINED then shows that the peer was quiet after it had accepted
every flit of this die, so neither die can be given new work again, and the die's own DRAINED shows the same to the
peer. The transmitter stops at the next flit boundary.

.. list-table:: Leaving the drain
   :header-rows: 1

   * - Event
     - Action
     - ``LP_STATUS`` outcome
   * - Drain timer (``LP_DRAIN``) expires
     - Send LP_NAK, back to active
     - 3
   * - A request is valid at a closed port
     - Send LP_NAK, back to active
     - 4
   * - LP_NAK from the peer
     - Back to active
     - 5
   * - Retrain, newer peer round or link reset
     - As in the active state
     - 5

In low power, a valid request at a request port, ``LP_CTRL`` bit 1 or LP_NAK from the peer asks the PHY for a retrain,
and the outcome becomes 6. Both dies then run a round of resynchronization, which reopens the link with a new epoch.
The peer leaves low power when its own link falls, or, when the PHY retrains only the waking die, when the waking
die's SEQ_SYNC of the new epoch arrives. The peer then joins that round as it would from the active state, so the link
reopens without a second retrain, and the round fits the timeout as any one-die retrain does. Every LP message carries
the current epoch, and messages of another epoch are dropped. A DRAINED of the current epoch that arrives outside a
drain is dropped as well. The interface specification, section Low power, gives the outcome that each die records
when a retrain, a wake or an LP_NAK meets an attempt.

Every LP message names its attempt by the requester's role and a 3-bit request number that the requester counts
up. A die takes LP_ACK or a refusing LP_NAK only for its own outstanding request, and DRAINED or an abandoning LP_NAK
only for the drain it is in. A die that refuses the peer's request also withdraws its own, so that a crossing LP_ACK
cannot start a drain that the refused peer has already left.

The Murphi model ``dv/model/qd_lp.m`` holds the drain handshake: two dies with one request each at their ports,
answers, credit returns, acks that only a transmitting die delivers, one low-power request a die, busy refusals, the
drain timer at any point, retrains of both dies, and wakes in which the PHY retrains only the waking die. A round is
cut down to the exchange of SEQ_SYNC, with messages of another epoch dropped. The model checks that a die in low power
and a peer that drains or sleeps are both quiet with nothing in flight, that a sleeping die whose peer has left the
drain has the peer's LP_NAK on its way, that two dies that drain or sleep are in the same attempt unless an LP_NAK is
on its way, that a sleeping die whose peer runs a newer round has that round's SEQ_SYNC on its way, and that two
active dies share an epoch. The request number is 1 bit in the model. The model found the rules above: without the
withdrawal, or with messages that do not name their attempt, a die sleeps on an answer or a DRAINED of an older
attempt while its peer works. Without the host's precedence, two crossing requests drain in two attempts that never
meet, which the same-attempt check and ``lp_both`` in ``dv/top`` both find. A sleeping die that ignored the peer's
newer round, and waited for a link fall instead, breaks the check on SEQ_SYNC. The model leaves out progress, which
would not finish in five minutes, the idle timer, x8, one-die retrains outside low power and the steps of the round
after SEQ_SYNC. Progress is tested at the top level.

Link reset
----------

.. list-table:: Causes
   :header-rows: 1

   * - Source
     - Cause in ``LINK_STATUS``
     - ERROR sent
   * - ``rp_lsm_fatal`` (uncorrectable replay-buffer error)
     - 1
     - yes
   * - ``rp_lsm_bad_stream``, ``up_lsm_bad_encoding``
     - 2
     - yes
   * - ``crd_lsm_overflow``, ``cp_lsm_overflow``, ``ax_lsm_overflow``, ``st_lsm_overflow``
     - 3
     - yes
   * - ``RETRAIN_LIMIT`` reached
     - 4
     - yes
   * - PARAM with ``peer_seen`` clear after parameter exchange
     - 5
     - no
   * - ERROR received after parameter exchange
     - 6
     - no
   * - ``LINK_CTRL`` bit 1
     - 0
     - yes, with cause 0

When several sources fire in one cycle, the lowest cause number wins. On entry the adapter pulses
``lsm_cp_link_reset`` for one cycle and raises ``lsm_rp_flush``, ``lsm_up_flush``, ``lsm_pk_flush`` and
``lsm_crd_clear``. The four flush outputs stay high through parameter exchange and the retrain that follows, until the
first round starts, so nothing of the old session reaches the new one. The transmitter ends the flit it has
started, so the peer never receives a half 1 other than the one formed with its half 0. ERROR, when it is sent, goes ahead of the
first PARAM. An ERROR that arrives during parameter exchange is ignored, because the in-order sideband delivers the
echo of a link reset before the peer's first PARAM. A die in reset sends nothing on the sideband.

Reset of one die
----------------

The die that was reset starts in parameter exchange with its link up and no known flit boundary. The running die
sees its PARAM with ``peer_seen`` clear and performs a link reset without sending ERROR. Both then ask for a retrain,
and the link comes back with a new boundary in both directions. Until then the die that was reset sends no half, so
a flit that its reset cut after half 0 is never completed by another flit's half, and it judges and counts no half
it receives. A die in parameter exchange repeats PARAM for as long
as the peer stays in reset.

Outputs to other units
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``lsm_tx_adv``
     - Transmit pipeline advances. Always high at x16 and while the link is down, every other cycle at x8
   * - ``lsm_rx_valid_r1``, ``lsm_rx_half1_r1``, ``lsm_rx_data_r1``
     - Framed receive half, registered
   * - ``lsm_rp_active``, ``lsm_cp_active``
     - High in the active state and in the low-power drain
   * - ``lsm_cp_closed``
     - High in the low-power drain and in low power. The coherent port, the AXI bridge and the stream unit close
       their request ports with it
   * - ``lsm_rp_sync_valid``, ``lsm_rp_sync_seq``
     - One pulse a round with the peer's next expected sequence number
   * - ``lsm_rp_ack_hold``
     - High from every round start until the peer's SEQ_SYNC of the current round is handed over, or a link reset
   * - ``lsm_rp_flush``, ``lsm_up_flush``, ``lsm_pk_flush``, ``lsm_crd_clear``
     - High from reset or link reset until the first round starts
   * - ``lsm_cp_link_reset``
     - One-cycle pulse on entry to link reset
   * - ``lsm_crd_snap``
     - One pulse a round, before the first CRD_INIT
   * - ``lsm_crd_load_valid``, ``lsm_crd_load_pool``, ``lsm_crd_load_count``
     - One pulse for each CRD_INIT of the round

The replay unit must keep ``rp_lsm_empty`` low while a flit that the packer was granted is still on its way into the
replay buffer, because DRAINED follows ``rp_lsm_empty`` directly.

Status and events
-----------------

``LINK_STATUS`` shows the state, ``phy_link_up`` as registered, the width sampled at the last link-up, the epoch and the
last fatal cause, which is the cause of the last link reset or 7 after a configuration error (see Parameter exchange).
The events are one-cycle pulses.

.. list-table::
   :header-rows: 1

   * - Event
     - Pulses when
   * - ``retrain``
     - ``phy_link_up`` falls in resynchronization, the active state, the low-power drain or low power, the fall that a
       wake causes included
   * - ``retrain_fail``
     - A round times out
   * - ``link_reset``
     - Link reset is entered
   * - ``proto_err``
     - Link reset is entered for an encoding error
   * - ``crd_overflow``
     - Link reset is entered for a credit overflow
   * - ``peer_reset``
     - Link reset is entered for a peer reset
   * - ``link_up``
     - The active state is entered from resynchronization
   * - ``lp``
     - A low-power attempt has a new outcome

Credit pools
------------

``qd_crd`` keeps two counts for each of the ten pools. The spendable count is what this die may still send to the
peer. It is loaded from the peer's CRD_INIT, debited by the packer (visible in the next cycle) and raised by the
returns in every accepted flit. The owed count is what this die must return. It rises by ``cp_crd_free`` and falls by
exactly the offered ``crd_pk_ret`` when the packer takes the returns. ``crd_pk_ret`` offers at most 7 a pool, and
``crd_pk_ret_pending`` is high while anything is owed. Both outputs are registered.

A spendable count above the peer's pool size is a credit overflow. The pool size comes from the table of advertised
receive entries in the interface specification, by the peer's role. The last loaded value is not the limit, because
a load after a retrain or a link reset advertises only the entries free at that time, and the returns of the others
follow it.

At ``lsm_crd_snap`` the adapter records, for every pool, ``cp_crd_avail`` less one when ``up_crd_partial`` is set,
because the peer already spent the credit of a partly received line. The owed count restarts from the frees of the
same cycle. ``cp_crd_avail`` must therefore count the entries free at the start of the cycle, without the frees
signalled in it. ``lsm_crd_clear`` sets every count to zero.

Timers and limits
-----------------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - PARAM repeat
     - 64 cycles
   * - Resynchronization timeout
     - 4,096 cycles from the start of the round (parameter ``RESYNC_TIMEOUT``)
   * - Failed retrains in a row that are fatal
     - ``RETRAIN_LIMIT``, reset 4
   * - Sideband transmit queue
     - 4 messages
   * - Epoch
     - 4 bits, newer when one to seven ahead

Verification
------------

The unit testbench in ``dv/unit/lsm`` joins two dies, each a ``qd_lsm`` and a ``qd_crd``, through a PHY model (30
cycles each way, retrains on request or on command, x8 or x16, link-up skew) and an in-order sideband model with
latency and backpressure. Stand-ins take the place of the CRC stage (numbered halves), the replay unit, the packer,
the unpacker and the port. They keep a credit-flow model of both directions with replay buffers, acks, receive queues,
partly received lines and returns. You run it with ``make -C dv/unit/lsm test`` (``SEED`` selects the seed), and it
ends with a line of passed and failed scenarios and stops with an error when a scenario failed.

The stand-ins never report a quiet die, so the testbench does not reach the low-power states. The drain, the
abandon cases and the wake are tested at the top level (``lp_entry_exit``, ``lp_both``, ``lp_peer_streams``,
``lp_port_at_drain_end``, ``lp_port_at_drain_start``, ``lp_drain_faults``, ``lp_reset`` and ``lp_wake_one_sided`` in
``dv/top``).

The testbench checks every received half against the sender's numbering, every load against the peer's snapshot,
every SEQ_SYNC hand-over against the message that carried it, the CRD_INIT and CRD_DONE of the round at every
activation, and credit conservation in every cycle in which a die is active. The checkers ``qd_lsm_chk`` and
``qd_crd_chk`` are bound to the units and run in the same simulation.

.. list-table:: Scenarios
   :header-rows: 1

   * - Scenario
     - What it covers
   * - Power-on, traffic, drain
     - First initialization, credit flow at x16, every credit back at the end
   * - PHY, replay and software retrains
     - One new epoch a retrain, the request handshake
   * - Degrade to x8 and back
     - Gearbox in both directions, width sampled at link-up
   * - Retrain in resynchronization, skewed link-up, slow sideband
     - Abandoned rounds, SEQ_SYNC ahead of a die's own link-up, a sideband slower than the main band
   * - Stale epoch, peer round ahead
     - Old messages dropped, joining a newer round from the active state
   * - Six fatal causes, both dies at once, retrain limit
     - Causes, ERROR only from the die that found the error, recovery
   * - Reset of either die, resets far apart, link up during parameter exchange
     - PARAM repeat, peer reset, retrain for the flit boundary, parameter exchange straight into a round
   * - Reset of one die a cycle after its half 0, x16 and x8
     - Nothing sent or taken by the released die before its link falls and rises, one peer reset, halves flowing
       again at the same width
   * - Same role
     - Configuration error held in parameter exchange
   * - SEQ_SYNC and DRAINED ahead of link-up
     - The peer's SEQ_SYNC and DRAINED kept when both arrive before this die's link is up, and the number handed over
       taken from that SEQ_SYNC
