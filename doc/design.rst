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

The packer builds each flit in one of two frames. In every advancing cycle it takes from all sources at once: each
source whose lane 0 has credit, room in its class and space in the frame is popped, with its lane 1 when that fits
too, and the taken heads are written into the frame at the next entries of their source. A frame holds up to four
entries a source, so a flit carries at most four messages of each class, and up to four lines. The take only counts
the space it uses. The slot positions are worked out in the plan cycle from the frame's registered counts, and the
cycle after the plan selects slot contents from the registered plan, so neither the positions nor the slot
multiplexers wait for the take.

Space is counted in half-slots against the flit's 28. A frame that announces a line may count up to 36, because the
data slots of its last line can run up to four slots into the next payload flit.

.. list-table:: Half-slots a message takes
   :header-rows: 1

   * - Message
     - Half-slots
   * - Request, snoop, AXI request
     - 2
   * - Partial write, with its mask in the next slot
     - 4
   * - Response, data header
     - 1
   * - Line, added to its header
     - 8

The plan lays out a frame in a fixed order: the continued data slots of a straddled line, then the full-slot
messages by source (coherent requests, each partial write followed by its mask slot, then snoops, then AXI requests),
then the half-slot messages paired two a slot by source (coherent responses, coherent data, AXI responses, AXI data,
stream data), then the data slots of every announced line in the order of their headers. The upper half of a mask
slot is left empty, so that the layout uses exactly the space the take counted. Each line is staged for one cycle
after its take and then written into one of the frame's four line entries, so the line write enables do not depend on
the take. Reads of the frame see a staged line before it is written.

The take is fitted twice in every cycle, once into the open frame and once into a new frame that starts with the data
slots the open frame leaves over. The flit phase chooses between the two at the end, and the advance and the flush
only gate the result. A source takes what it asks for when that fits behind the sum of what every source ahead of it
in the arbitration order asks for. A source whose head cannot fit even alone is left out of that sum, and it holds
back the later sources of its own protocol, so that they cannot spend its protocol's turn. Whether a head fits alone
is judged against the frame's size before the last take, which is known early, and only the final compare uses the
exact size. The sum of the requests bounds what is taken, so the take is one adder tree deep.

A plan cycle with a grant sends the frame that waits for a grant, else the open frame, which it closes. When the
frame is empty, the plan cycle takes only the lane 0 of the first requester in arbitration order and sends it at once
(the idle fast path). Its head is placed in slot 0, a mask in slot 1 and a line in the four slots after them, so the
message reaches half 0 two cycles after the plan cycle. A message that arrives in the other cycle is taken into the
open frame and planned in the next cycle. A granted plan cycle with nothing to send and credit returns owed produces a
payload flit with no slots.

Arbitration is weighted round robin in three groups: the protocols (coherent, AXI and stream) with
``ARB_WEIGHT_PROTO``, the coherent channels with ``ARB_WEIGHT_COH``, and the three AXI channels with a weight of 1
each. Every member of a group keeps a balance, which every message it sends lowers by one. Members with a positive
balance come first, in the order of the group's rotating pointer, and the others follow in the same order. When no
requesting member of a group has a positive balance, every balance grows by its weight, up to the weight, and the
pointer moves on. A source is ordered by its protocol first and by its channel within the protocol. The weights
count messages and show only when the flit is the bottleneck, because every source that fits is taken. A weight of
0 counts as 1. The balances are charged one cycle after the take, which keeps them off the take path.

No source starves. The first requester in the order keeps its place until it sends, because no refill happens while
it requests with a positive balance, and its head fits in a new frame.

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
   * - Slots a frame counts
     - 14, or 18 when the data slots of its last line run into the next flit
   * - Lines announced in a flit
     - 4
   * - Incomplete lines at the end of a flit
     - 1
   * - Messages the fast path sends in a flit
     - 1
   * - Messages a port channel takes a cycle
     - 2 (REQ, RSP, DAT), 1 (SNP)
   * - Credit return per pool per flit
     - 7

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
