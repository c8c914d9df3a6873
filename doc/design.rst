Quantock-D2D design specification
=================================

Quantock-D2D moves a coherent memory protocol between two dies over a 16-lane PHY. On each die the protocol ports
feed per-class transmit queues. The packer builds 256-byte flits from the queue heads, the replay unit numbers and
stores them, the CRC unit seals each half and the link state machine drives the PHY. On the receive side the CRC is
checked, the replay unit accepts flits in sequence, and the unpacker commits their messages into per-class receive
queues and reports the credits they return. You can read the ports and flit format in the interface specification;
this document describes how the adapter is built.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Contents
   * - ``qd_top``
     - Reset synchronizer, strap capture, unit wiring, idle ports of units not built yet
   * - ``qd_cport``
     - Coherent requester port (host) and memory-controller port (home), transmit queues, receive queues, the host's
       outstanding table, snoop tracking and error completion
   * - ``qd_axib``
     - AXI4 subordinate and manager bridges, burst splitting, write packing, per-ID burst tables, AXI queues
   * - ``qd_strm``
     - Stream transmit and receive queues, packet abort after a link reset
   * - ``qd_txpk``
     - Weighted, credit-gated arbiter and slot packer
   * - ``qd_rply``
     - Sequence numbers, replay buffer, ack and NAK, replay timer, retrain escalation, receive acceptance
   * - ``qd_crc``
     - CRC-32 generator and checker, two stages each
   * - ``qd_rxup``
     - Speculative slot decode, line reassembly, commit into receive queues, credit-return reporting
   * - ``qd_crd``
     - Credit pools, coalesced returns, credit initialization
   * - ``qd_lsm``
     - PHY framing, sideband, parameter exchange, resynchronization, retrain, link reset
   * - ``qd_flt``
     - APB4 registers, error counters, interrupt

The primitives in ``rtl/prim`` are the FIFOs (``qd_fifo``, ``qd_fifo_2w``), the RAM-backed receive queue
(``qd_rqueue``), the RAM wrappers (``qd_ram_1p``, ``qd_ram_1r1w``), the SECDED encoder and decoder and the reset
synchronizer. The RAM wrappers use flops up to 4,096 bits and tile ASAP7 ``fakeram7`` (one-port) or
``fakeregfile`` (1R1W) macros above that. ``rtl/models`` holds the project's own simulation models of those macros.

Pipelines
---------

Signals carry the cycle in which they are valid as a suffix: ``_sN`` on the transmit side counts from the port
handshake, ``_rN`` on the receive side from the cycle in which a half is at the PHY input.

.. list-table:: Transmit pipeline at x16
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - s0
     - ``qd_cport``
     - Port handshake, message encoded and written into its transmit queue
   * - s1
     - ``qd_txpk``
     - Queue head visible. In a plan cycle the fast path places the first message of an empty flit
   * - s2
     - ``qd_txpk``
     - Plan registered, slot multiplexing
   * - s3
     - ``qd_rply``
     - New, replayed or idle half chosen, sequence number inserted, replay buffer written, CRC stage 1
   * - s4
     - ``qd_crc``
     - CRC stage 2, ack and NAK inserted
   * - s5
     - ``qd_lsm``
     - Half on ``phy_tx_data``

A flit starts every second cycle, so a message can wait one more cycle for its flit phase. The normal path of the
packer arbitrates in the cycle before the plan cycle and places in the plan cycle, because credit checks, weighted
arbitration and the slot prefix sums do not fit one 2.083 ns cycle.

The ack and NAK fields are inserted in the last CRC stage. The CRC is linear, so their contribution is added to the
CRC computed over the rest of the half, and a transmitted ack is never older than the flit that carries it.

.. list-table:: Receive pipeline at x16
   :header-rows: 1

   * - Cycle
     - Unit
     - Work
   * - r1
     - ``qd_lsm``
     - Half registered and framed; CRC stage 1; slot decode starts
   * - r2
     - ``qd_crc``, ``qd_rxup``
     - CRC stage 2; decode finishes
   * - r3
     - ``qd_rply``, ``qd_rxup``
     - CRC result of half 1; accept decision; commit of the first two messages of each class
   * - r4
     - ``qd_rxup``
     - Commit of the remaining messages
   * - r5
     - ``qd_cport``
     - Receive queue head, message at the port

Packer
------

The packer takes queue heads into one of two frame buffers of four messages. In every cycle one source wins the
weighted round robin, and up to two of its head lanes are popped and debited and placed in the open frame at slot
positions fixed at that moment. A plan cycle closes the open frame, and the next take starts the other buffer. The
cycle after the plan only selects slot contents from the registered positions, so the slot multiplexers never wait
for arbitration. The idle fast path is the same take made in the plan cycle into an empty frame: it lands at slot 0,
or with a data header in slot 0 and its line in slots 1 to 4, and the flit goes out with it.

The weights count wins. A source that requests but does not fit keeps its turn while other sources fill the flit,
and the turn moves on only when the source stops requesting. The AXI sources would rotate with a weight of 1 each.
A line's data slots follow the slot of its header, two data headers can share a slot, and one line can straddle
into the next payload flit. A granted plan cycle with nothing to send and credit returns owed produces a payload
flit with no slots.

Because a flit is built from two takes of at most two messages each, a flit carries at most four messages in all.
This meets the four-a-class rule and both throughput figures, and it caps a flit of mixed small messages at four.

The packer counts, per frame and pool, the messages it has debited and not yet sent. A retrain can leave such
messages in the frames while the credit unit loads the peer's CRD_INIT, which counts their entries as free, so the
load takes them off.

Unpacker
--------

The unpacker decodes half 0 as it arrives and half 1 in the next cycle, gathers the data slots into order, and builds
the message lists, line lanes and encoding checks in the cycle after. It commits on the replay unit's decision:
header classes push their first two messages in cycle r3 and the next two in r4, and line classes push the carried
line and the first new line in r3 and the next two new lines in r4. A line is pushed only when its four data slots
are in. A data slot before its own line's header is a slot with no announced line. The continuation of a straddled
line must take exactly the first slots of the next accepted payload flit. After an encoding error nothing of that
flit is committed, and the link reset that follows flushes the unpacker.

Replay unit
-----------

The replay unit owns the flit phase. It offers the packer a plan cycle every second cycle at x16, with a grant while
the link is active and the replay buffer has room for one more flit, counting granted flits in flight. A granted flit
is always stored and sent, if need be as part of a replay that started meanwhile.

The replay buffer is one one-port RAM of 128 rows of 16 words of 64 bits with 8 SECDED check bits each. A new flit's
halves are written in cycle s3. A replay reads the RAM two cycles ahead, and the corrected data is registered, so the
transmit choice in cycle s3 is a three-way multiplexer of registers. Because the RAM has one port, a replay cannot
use the flit slot right after a granted one and starts one flit later. A half with an uncorrectable error is sent as
all ones, so the peer sees a reserved stream code or invalid slot kinds and never accepts it, and the link resets.

The receive side accepts a flit when both halves' CRCs are good, it is a payload flit and its sequence number is the
next expected one. A good duplicate is dropped without a NAK. A bad CRC or a sequence gap opens an error episode: the
next transmitted flit carries the NAK, and the episode stays open until the expected flit arrives. Ack and NAK are
taken only from flits whose half 0 is good. The replay timer counts clock cycles without ack progress while flits are
unacknowledged. Four replays without ack progress ask the link state machine for a retrain. A SEQ_SYNC frees the flits
before the peer's next expected number and replays the rest.

Coherent ports
--------------

The host side keeps a table of 256 outstanding requests, set when a request is taken at ``rq_req`` and cleared when
its completion is delivered. On a link reset it completes every request that has no completion in a receive queue,
two a cycle, picking one even and one odd identifier from the table. It tracks snoops delivered at ``rq_snp`` and
discards their answers after a link reset. The home side pairs each write request with its line from the line queue,
two requests a cycle, keeps a stale bit per request identifier for requests in flight at the memory controller
across a link reset, and tracks the 64 snoop identifiers to answer the open ones after a link reset.

AXI bridge
----------

``qd_axib`` holds the subordinate bridge (``qd_axib_rd`` for AR and R, ``qd_axib_wr`` for AW, W and B), the manager
bridge (``qd_axib_mgr``) and the AXI queues. ``qd_axib_pkg`` holds the beat arithmetic that all three share. Every
burst is walked in runs: a run is the beats of one burst that fall in one line, and one function gives, from the
current address, size, burst type, wrap window and beats left, the length of the run and the address after it. Only
address bits 11:0 move, because no accepted burst crosses 4 KB, so the arithmetic is 12 bits wide.

.. list-table:: AXI pipelines
   :header-rows: 1

   * - Path
     - Stages
   * - AR to link
     - The first run is computed from the port in the handshake cycle and its line request is pushed into the A_REQ
       transmit queue in that cycle. The splitter register then sends one line request a cycle
   * - W to link
     - A walker steps through the head burst of the AW queue, one W beat a cycle, and merges the touched lanes into
       a line buffer. The beat that ends a run pushes the line request with itself merged in
   * - Link to R
     - The A_DAT queue head looks up the head burst of its ID and loads a run register with the line, the first beat
       address and the beat count. R beats leave the run register one a cycle, and the next run loads in the cycle
       of the last beat
   * - Link to B
     - The A_RSP queue head looks up the head burst of its ID and counts the response. The last one pushes the B
       queue
   * - Link to ``m_axi``
     - The A_REQ queue head loads the AR register, or the AW register and the two-beat W register together with the
       A_WD queue head
   * - ``m_axi`` to link
     - B is pushed into the A_RSP transmit queue at its handshake. A first R beat is written into a per-ID half-line
       RAM (64 x 256 bits) and into a register. A second beat whose ID matches the register is pushed at once,
       otherwise the first half is read from the RAM and pushed a cycle later

Per-ID order is kept by two burst tables of 64 entries, one for reads and one for writes. An entry holds the burst's
ID and a wait count, the number of older open bursts of the same ID when it was taken. The entry with wait 0 is the
head of its ID. A response compares its ID against all 64 entries to find that head, which selects the entry one-hot,
and every entry's next run is computed ahead of that selection. Freeing an entry lowers the wait count of the other
entries of its ID in the next cycle, so the next burst of the ID becomes its head one cycle after the free, and a
response that finds no head in that cycle waits for it. No list is walked, and bursts of other IDs never wait. The
entry index is reserved at the address handshake and the entry is filled in the next cycle from a per-ID count of
open bursts, so nothing on the way to the wait count starts at the port. A read entry keeps
the walk state of the next R beat. A write entry counts the line requests sent and answered, has a flag set by the
walker once the last W beat is taken, and keeps the largest response.

An unsupported burst gets an entry with its error flag set and sends nothing. When it reaches the head of its ID, an
error run (SLVERR, all remaining beats) is made for it, a read by the R side and a write by the B side once the
walker has taken its W beats. The same error runs answer every open burst after a link reset, once the receive queue
of that side is empty. AR and AW stay closed from the link reset until both tables are empty, and the walker and
splitter send nothing for the old bursts, so no stale response can arrive.

The manager counts its outstanding reads and writes. After a link reset it flushes its A_REQ and A_WD receive queues,
finishes the transactions it holds, drops their responses and issues nothing new until both counts reach zero.

Stream unit
-----------

``qd_strm`` turns every input beat into one ``MK_S_DAT`` message in a four-entry transmit queue in the handshake
cycle. The receive queue holds 256 lines, and its head drives ``st_out`` directly. The unit remembers whether the
last beat pushed into the receive queue ended a packet. When a link reset leaves a packet open, the first beat pushed
after it carries a cut flag, and the output sends the abort beat in front of that beat. If the queue runs empty
before any beat follows, the abort beat is sent at once. Because the mark travels in the queue, every cut packet is
ended, however many link resets come while the output is stalled. On the input side, a link reset in the middle of a
packet sets a flag that drops the input beats up to the packet's last beat.

Link layer
----------

The link states, the resynchronization round, retrain and link reset are described in ``doc/link_states.rst``, and
the replay, ack and resynchronization rules in ``doc/link.rst``. Both were checked against the Murphi model in
``dv/model``, which ``make model`` runs.

Credit pools
------------

Each pool counts receive entries at the die that takes the class. The full-rate pools have 256 entries, which cover
the credit loop (about 90 cycles at 30 cycles of PHY latency each way) plus one replay (about 80 cycles) at two
messages a cycle, so a corrupted flit in either direction does not stall the sender for credit.

.. list-table:: Receive queues
   :header-rows: 1

   * - Queue
     - Entries
     - Used by
   * - Request
     - 256 requests with their byte masks
     - C_REQ at the home
   * - Line A
     - 256 lines with header and tags
     - C_WD at the home, C_DAT at the host
   * - Line B
     - 64 lines with header and tags
     - C_DAT at the home (snoop data)
   * - Snoop
     - 64
     - C_SNP at the host
   * - Response
     - 256
     - C_RSP at both dies (64 advertised at the home)
   * - AXI request
     - 128 line requests
     - A_REQ at both dies
   * - AXI write line
     - 128 lines
     - A_WD at both dies
   * - AXI response
     - 128
     - A_RSP at both dies
   * - AXI read line
     - 128 lines with header
     - A_DAT at both dies
   * - Stream
     - 256 lines with header
     - S_DAT at both dies

A partly received line holds its entry. The unpacker reports it, and the credit unit leaves it out of the count it
advertises in CRD_INIT, because the peer already spent the credit for it when it sent the line's header.

Every flit the packer plans after a grant from the replay unit is sequenced and stored, even when the link leaves
the active state in the meantime, so the credit returns in its header are part of the replay that completes before
DRAINED. Messages that the packer has debited but not yet planned are taken off the next credit load (see Packer).

Reset of one die
----------------

``rst_n`` resets the whole adapter. The die that stays up sees a PARAM with ``peer_seen`` clear after
initialization and performs a link reset: it completes its own outstanding requests with ``ST_ERR``, answers its open
snoops with ``ST_UNKNOWN``, discards its transmit queues, replay buffer and reassembly state, and initializes again.
Requests it has already received still go to its memory controller, and their completions are discarded.

Limits
------

.. list-table::
   :header-rows: 1

   * - Limit
     - Value
   * - Outstanding host requests
     - 256 (8-bit identifiers)
   * - Outstanding snoops
     - 64 (6-bit identifiers)
   * - Replay buffer
     - 64 flits
   * - Sequence numbers
     - 8 bits, window of 64
   * - Messages of one class in a flit
     - 4
   * - Incomplete lines at the end of a flit
     - 1
   * - Messages a port channel takes a cycle
     - 2 (REQ, RSP, DAT), 1 (SNP)
   * - Credit return per pool per flit
     - 7
   * - Open AXI bursts at the subordinate
     - 64 reads, 64 writes
   * - Outstanding ``m_axi`` transactions
     - 256 reads, 256 writes

Rules for the tag units
-----------------------

The tag checker and the tag cache are not built in this release. The following rules bind them, and their tests
must cover each:

- Every request that is held or waiting in the tag checker holds a hazard-tracker entry, plain requests included.
  The entry is freed only when the memory-controller port accepts the request, or when the request is suppressed or
  completes without a memory access. A later request to the same line never passes it.
- Every tag op (check, fetch and store) holds its entry until its lookup resolves.
- The tag line of address A is at carve-out base + ((A - protected base) >> 11) x 64, and the carve-out lies outside
  the protected range.
- A reset of the home adapter cancels the tag-line reads outstanding at the tag-line memory, so that old read data
  never fills a new miss.
