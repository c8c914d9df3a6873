Quantock-D2D interface specification
=====================================

Quantock-D2D is one adapter design that sits on both dies of a package. The strap ``role_home`` selects the role:
low for the host die, high for the home die. The two adapters are joined by a 16-lane PHY that moves 1,024 bits a
cycle in each direction and by a 32-bit sideband channel. Everything a die sends crosses the link in 256-byte flits
that carry a CRC per half and a sequence number, and that are replayed when they are lost.

This document gives what you see at the ports and registers. It is complete enough to write a reference model
from. The shared definitions are in ``rtl/pkg/qd_pkg.sv`` and the names below are those of the package.

Clock, reset and roles
----------------------

There is one clock, ``clk``, at 480 MHz. ``rst_n`` is an active-low asynchronous reset, released through the reset
synchronizer. The strap is captured in the first cycle after the release and must be stable from then on. The units
leave reset one cycle after the strap is captured, and the port readies are registered, so the first rising edge at
which a port can take a transfer is the fifth after ``rst_n`` rises (two synchronizer stages, one strap cycle, the
units' first cycle out of reset and the first registered ready).

No port accepts a transfer while the adapter is in reset. Every ready and valid output is low during reset.

.. list-table:: Active ports by role
   :header-rows: 1

   * - Role
     - Active ports
   * - Host (``role_home`` = 0)
     - PHY, sideband, coherent requester port (``rq_*``), APB4 and interrupt
   * - Home (``role_home`` = 1)
     - PHY, sideband, memory-controller port (``mc_*``), APB4 and interrupt

Ports of the other role are held idle: outputs not valid and ready low. The tag-line port, the AXI4 subordinate and
manager and the stream ports are present in both roles and are held idle in this release (see the README's known
issues).

Reset of one die
~~~~~~~~~~~~~~~~

A reset of one adapter while the other runs resets the link, never the other die. ``rst_n`` also cancels every
outstanding transaction of the agents attached to that adapter's ports (the requester or the memory controller and
the tag-line memory): the integrator must reset them together, or make them drop what is outstanding at this adapter,
before ``rst_n`` is released. Transfers that were waiting at a port when ``rst_n`` fell are never taken.

The running die sees the reset as a peer reset (a PARAM with ``peer_seen`` clear after initialization) and performs a
link reset, described under Errors and link reset.

Two-lane handshakes
-------------------

REQ, RSP and DAT channels carry up to two messages a cycle. Such a channel has ``valid[1:0]``, one ``ready`` and two
payloads. Lane 1 may be valid only when lane 0 is valid, and lane 0 holds the older message. A transfer happens when
``ready`` is high: every valid lane is taken in that cycle. Valid lanes and their payloads must stay stable until they
are taken, and the sender may add lane 1 to a waiting lane 0. Snoop channels carry one message a cycle with
ordinary ``valid`` and ``ready``.

Ports
-----

PHY and sideband
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``phy_tx_data``
     - out
     - 1024
     - Half-flit to transmit. At x8 only bits 511:0 carry data.
   * - ``phy_tx_valid``
     - out
     - 1
     - ``phy_tx_data`` holds a half (x16) or a beat (x8) this cycle
   * - ``phy_rx_data``
     - in
     - 1024
     - Received half (x16) or beat in bits 511:0 (x8)
   * - ``phy_rx_valid``
     - in
     - 1
     - ``phy_rx_data`` is valid this cycle
   * - ``phy_link_up``
     - in
     - 1
     - The PHY is trained. A fall means the PHY retrains on its own
   * - ``phy_width_x8``
     - in
     - 1
     - Lane width while up: 0 for x16, 1 for x8
   * - ``phy_retrain_req``
     - out
     - 1
     - Held high to ask for a retrain until ``phy_retrain_ack``
   * - ``phy_retrain_ack``
     - in
     - 1
     - One-cycle pulse when the requested retrain has started (``phy_link_up`` falls with it or after it)
   * - ``sb_tx_msg``, ``sb_tx_valid``, ``sb_tx_ready``
     - out, out, in
     - 32, 1, 1
     - Sideband message out, valid/ready
   * - ``sb_rx_msg``, ``sb_rx_valid``
     - in, in
     - 32, 1
     - Sideband message in, always accepted

The first valid half after ``phy_link_up`` rises is half 0 of a flit, in both directions. Halves sent while the PHY
is down, or in flight when ``phy_link_up`` falls, are lost. The adapter keeps its transmit sequence running through a
retrain, so after the link comes back the sequence numbers on the wire can jump forward: flits that were lost are
sent again by the replay that resynchronization or a NAK starts. At x16 a flit takes two
consecutive valid cycles (half 0, then half 1); the adapter sends flits back to back while the link is up, idle flits
when it has nothing else. At x8 each half takes two valid beats, bits 511:0 of the half first.

A PHY may also retrain at one die only, and the other die's ``phy_link_up`` then stays high. The PHY must cut and
resume the retraining die's halves on flit boundaries in both directions, so that the die whose link stayed up keeps
its framing.

The sideband is reliable and in order, with its own latency. The latency from a transfer on ``sb_tx_*`` to
``sb_rx_valid`` at the peer must be at most 700 cycles. A retrain that only one die sees takes five sideband
crossings to resynchronize, and the round must finish within the resynchronization timeout of 4,096 cycles. The
sideband carries the messages in the table below, one a transfer, each ``{type[31:28], epoch[27:24],
payload[23:0]}``.

.. list-table:: Sideband messages
   :header-rows: 1

   * - Type
     - Code
     - Payload
   * - PARAM
     - 1
     - bit 0 role, bit 1 ``peer_seen``, bits 5:2 version (1), bit 6 x16 supported, bit 7 x8 supported
   * - SEQ_SYNC
     - 2
     - bits 7:0 the sender's next expected receive sequence number
   * - DRAINED
     - 3
     - none in resynchronization; during a low-power drain, bits 7:0 the sender's next expected receive sequence
       number and bits 11:8 the attempt
   * - CRD_INIT
     - 4
     - bits 3:0 pool, bits 12:4 count of free receive entries
   * - CRD_DONE
     - 5
     - none
   * - LP_REQ, LP_ACK, LP_NAK
     - 6, 7, 8
     - bits 11:8 the attempt (bit 11 the requester's role, bits 10:8 its request number)
   * - ERROR
     - 9
     - bits 3:0 fatal cause (``qd_fatal_e``)

Coherent requester port (host)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Channel
     - Ports
     - Dir
     - Payload
   * - REQ
     - ``rq_req_valid[1:0]``, ``rq_req_ready``, ``rq_req[1:0]``
     - in
     - ``qd_creq_t``
   * - SNP
     - ``rq_snp_valid``, ``rq_snp_ready``, ``rq_snp``
     - out
     - ``qd_csnp_t``
   * - CMP (responses to requests)
     - ``rq_cmp_valid[1:0]``, ``rq_cmp_ready``, ``rq_cmp[1:0]``
     - out
     - ``qd_crsp_t``
   * - SRSP (snoop responses)
     - ``rq_srsp_valid[1:0]``, ``rq_srsp_ready``, ``rq_srsp[1:0]``
     - in
     - ``qd_crsp_t``
   * - RDAT (read data)
     - ``rq_rdat_valid[1:0]``, ``rq_rdat_ready``, ``rq_rdat[1:0]``
     - out
     - ``qd_cdat_t``
   * - SDAT (snoop data)
     - ``rq_sdat_valid[1:0]``, ``rq_sdat_ready``, ``rq_sdat[1:0]``
     - in
     - ``qd_cdat_t``

Memory-controller port (home)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The same channels, turned around: ``mc_req`` (out), ``mc_snp`` (in), ``mc_cmp`` (in, completions from the memory
controller), ``mc_srsp`` (out, snoop responses), ``mc_rdat`` (in, read data), ``mc_sdat`` (out, snoop data), with the
same handshakes and payload types.

Tag-line port, AXI4, stream and APB4
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Group
     - Ports
     - Notes
   * - Tag line (home)
     - ``tl_req_valid``, ``tl_req_ready``, ``tl_req_write``, ``tl_req_addr[47:0]``, ``tl_req_data[511:0]``,
       ``tl_rdata_valid``, ``tl_rdata_ready``, ``tl_rdata[511:0]``, ``tl_wrsp_valid``, ``tl_wrsp_ready``
     - Read data returns in request order. Held idle in this release
   * - AXI4 subordinate
     - ``s_axi_*``: AW, W, B, AR and R with 6-bit IDs, 48-bit addresses, 256-bit data
     - Held idle in this release (ready low, valid low)
   * - AXI4 manager
     - ``m_axi_*``: the same channels turned around
     - Held idle in this release
   * - Stream
     - ``st_in_valid``, ``st_in_ready``, ``st_in_data[511:0]``, ``st_in_last``, ``st_in_bytes[6:0]`` and the same
       ``st_out_*``
     - Held idle in this release
   * - APB4
     - ``apb_psel``, ``apb_penable``, ``apb_pwrite``, ``apb_paddr[11:0]``, ``apb_pwdata[31:0]``, ``apb_pstrb[3:0]``,
       ``apb_pprot[2:0]``, ``apb_prdata[31:0]``, ``apb_pready``, ``apb_pslverr``; ``irq``
     - See Registers

Coherent messages
-----------------

The adapter carries the coherent protocol between a requester on the host die and a memory controller on the home
die. It keeps no coherence state of its own. The memory controller issues snoops, and the requester answers them.

Requests (``qd_creq_t``)
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Width
     - Meaning
   * - ``opcode``
     - 4
     - ``qd_req_op_e``, see below
   * - ``id``
     - 8
     - Requester's transaction identifier. At most one outstanding request uses an identifier, so at most 256
       requests are outstanding
   * - ``laddr``
     - 42
     - Line address (byte address bits 47:6)
   * - ``ptag``
     - 4
     - Pointer tag
   * - ``tagop``
     - 2
     - ``qd_tagop_e``: none, check, fetch or store
   * - ``gmask``
     - 4
     - Granules touched, bit g for bytes 16g to 16g+15
   * - ``mask``
     - 64
     - Byte mask of ``WR_LINE``. All ones is a full write, anything else a partial write. Ignored by other opcodes
   * - ``atag``
     - 16
     - Allocation tags of ``WR_LINE`` and ``WR_TAGS``, granule g in bits 4g+3:4g. Zero for other opcodes
   * - ``data``
     - 512
     - Line of ``WR_LINE``, byte i in bits 8i+7:8i. Ignored by other opcodes

.. list-table:: Request opcodes and their completion
   :header-rows: 1

   * - Opcode
     - Code
     - Meaning
     - Completed by
   * - ``REQ_RD_SHARED``
     - 0
     - Read, shared copy
     - one RDAT, ``DAT_RD_S`` or ``DAT_RD_U``
   * - ``REQ_RD_UNIQUE``
     - 1
     - Read for ownership
     - one RDAT, ``DAT_RD_U``
   * - ``REQ_RD_CUR``
     - 2
     - Read current value, no state kept
     - one RDAT, ``DAT_RD_I``
   * - ``REQ_WR_LINE``
     - 4
     - Write of a line, full or partial by ``mask``
     - one CMP, ``RSP_CMP``
   * - ``REQ_WR_TAGS``
     - 5
     - Tag store without data
     - one CMP, ``RSP_CMP``
   * - ``REQ_EVICT``
     - 6
     - Clean eviction, no data
     - one CMP, ``RSP_CMP``

Every request is completed exactly once, by the one message in the last column. The adapter passes any opcode
through. Which opcodes a memory controller accepts with which tag op is its own rule: the plan allows check and
fetch on reads, and check and store on writes.

Snoops, responses and data
~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop (``qd_csnp_t``) has a 4-bit opcode (``SNP_INV`` 0, ``SNP_SHARED`` 1, ``SNP_CUR`` 2), a 6-bit identifier of
the memory controller's choosing, unique among its outstanding snoops, and a line address. The requester answers
every snoop exactly once: with an SRSP (``RSP_SNP_I`` or ``RSP_SNP_S``) when it returns no data, or with an SDAT
(``DAT_SNP_I`` or ``DAT_SNP_S``) when it returns the line. The snoop's identifier goes in the answer's ``id`` field,
bits 5:0.

A response (``qd_crsp_t``) has opcode, identifier and status. Data (``qd_cdat_t``) has opcode, identifier, status,
the line's 16-bit allocation tag and the line.

.. list-table:: Status codes (``qd_status_e``)
   :header-rows: 1

   * - Status
     - Code
     - Meaning
   * - ``ST_OK``
     - 0
     - Completed
   * - ``ST_ERR``
     - 1
     - Not completed because of a link reset. Data is zero
   * - ``ST_TAG_MISM``
     - 2
     - Tag check failed at the home. Data is zero for a read
   * - ``ST_UNKNOWN``
     - 3
     - Snoop answered by the home adapter after a link reset. The line's state and data at the host are unknown,
       so the memory controller must poison or block the line. Opcode ``RSP_CMP``

Tags
~~~~

The adapter carries ``ptag``, ``tagop``, ``gmask`` and ``atag`` unchanged from the requester to the memory-controller
port, and ``status`` and ``atag`` of every completion unchanged back. In this release the home adapter performs no
tag op itself: the memory controller executes the tag ops (check, fetch, store) and reports ``ST_TAG_MISM``. The tag
check unit and the tag cache are not built yet.

Ordering
~~~~~~~~

Each class is a FIFO through the link. Requests leave ``mc_req`` in the order they entered ``rq_req``, lane 0 before
lane 1. Snoops, completions, read data, snoop responses and snoop data keep their own order within their channel.
No order is kept across channels: a snoop and the read data of the same line can pass each other, and the agents must
allow that. The memory controller must treat ``mc_req`` as ordered per line only; later releases with the tag
checker keep order per line and let requests to other lines pass.

At ``mc_req`` the mask is all ones unless the request is a partial write, the data is zero except for
``REQ_WR_LINE``, and ``atag`` is zero except for ``REQ_WR_LINE`` and ``REQ_WR_TAGS``.

Identifiers are the agents' own. A requester must not reuse a request identifier before its completion has been
taken, and a memory controller must not reuse a snoop identifier before the answer has been taken.

Errors and link reset
~~~~~~~~~~~~~~~~~~~~~

A fatal link error or a peer reset causes a link reset of both adapters (see the design specification for the
causes). Neither die needs a reset. Each adapter does the following:

- Host: every request taken at ``rq_req`` whose completion has not yet been delivered is completed exactly once,
  reads by an RDAT with ``ST_ERR``, zero data and zero ``atag``, other requests by a CMP ``RSP_CMP`` with ``ST_ERR``.
  Completions already received from the home are delivered normally. Snoops already delivered at ``rq_snp`` may still
  be answered at ``rq_srsp`` and ``rq_sdat``, and those answers are taken and discarded.
- Home: every snoop taken at ``mc_snp`` that has no answer yet is answered exactly once by an SRSP ``RSP_CMP`` with
  ``ST_UNKNOWN``, never as invalid. Requests already received are still issued at ``mc_req``, and the completions the
  memory controller returns for them are taken and discarded. A new request whose identifier is still in flight at
  the memory controller from before the link reset waits until that old completion has been taken.
- Messages in the transmit queues, the replay buffer and partly received lines are discarded. A write whose request
  or line was lost this way is not issued at ``mc_req``; its requester has its ``ST_ERR`` completion.

An error RDAT carries ``DAT_RD_S`` for ``REQ_RD_SHARED``, ``DAT_RD_U`` for ``REQ_RD_UNIQUE`` and ``DAT_RD_I`` for
``REQ_RD_CUR``. The home delivers the snoop answers it had already received before the link reset, and answers only
the remaining open snoops with ``ST_UNKNOWN``, with bits 7:6 of the identifier zero. The home tracks snoops by
identifier bits 5:0; bits 7:6 of an answer's identifier pass through unchanged.

Afterwards the link initializes again and new traffic flows. Completions and answers after the link reset belong to
requests and snoops taken after it.

Flit format
-----------

A flit is 256 bytes in two halves of 128 bytes. Byte i of a half is bits 8i+7:8i of the 1,024-bit half.

.. list-table:: Flit layout
   :header-rows: 1

   * - Bytes
     - Half
     - Content
   * - 0 to 7
     - 0
     - Header
   * - 8 to 119
     - 0
     - Slots 0 to 6, slot s at bits 64+128s+127:64+128s
   * - 120 to 123
     - 0
     - Tag slot part A: 4-bit allocation tag of slot s (0 to 6) at bits 4s+3:4s of the part, bits 31:28 zero
   * - 124 to 127
     - 0
     - CRC-32 of bytes 0 to 123
   * - 0 to 111
     - 1
     - Slots 7 to 13, slot s at bits 128(s-7)+127:128(s-7)
   * - 112 to 123
     - 1
     - Tag slot part B: tag of slot s (7 to 13) at bits 4(s-7)+3:4(s-7) of the part, bits 95:28 zero
   * - 124 to 127
     - 1
     - CRC-32 of bytes 0 to 123

The CRC is IEEE CRC-32 in zlib's convention (``crc32()``: reflected, initial value and final XOR all ones) over bytes
0 to 123 of the half, stored with its least significant byte in byte 124.

.. list-table:: Header (``qd_hdr_t``, bits 63:0 of half 0)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``stream``
     - 0 idle, 1 payload, 2 and 3 reserved (a CRC-good flit with a reserved code is a fatal encoding error)
   * - 9:2
     - ``seq``
     - Sequence number of a payload flit; zero in idle flits
   * - 17:10
     - ``ack``
     - Sequence number of the last payload flit accepted in order
   * - 18
     - ``nak``
     - Resend from ``ack`` + 1
   * - 32:19
     - ``slot_map``
     - Bit s set when slot s is a data slot
   * - 62:33
     - ``crd``
     - Credit returns, 3 bits a pool, pool p at bits 33+3p+2:33+3p
   * - 63
     - reserved
     - Zero

Idle flits carry ``ack`` and ``nak`` only: every other field and every slot is zero. Only payload flits are sequenced
and carry slots and credit returns. A payload flit may hold no message at all when it only returns credits.

Slots and messages
~~~~~~~~~~~~~~~~~~

A slot that is not a data slot holds one full-slot message, or two half-slot messages in bits 63:0 and 127:64. Bits
3:0 of a slot, and of each half-slot, hold the message kind (``qd_kind_e``). A full-slot kind in bits 3:0 takes the
whole slot. Otherwise each half is decoded on its own, and kind 0 marks an empty half.

.. list-table:: Message kinds
   :header-rows: 1

   * - Kind
     - Code
     - Size
     - Pools debited
     - Line follows
   * - ``MK_C_REQ``
     - 1
     - slot
     - C_REQ
     - no
   * - ``MK_C_WREQ``
     - 2
     - slot
     - C_REQ and C_WD
     - yes
   * - ``MK_C_SNP``
     - 3
     - slot
     - C_SNP
     - no
   * - ``MK_A_RREQ``, ``MK_A_WREQ``
     - 4, 5
     - slot
     - A_REQ (and A_WD)
     - no, yes
   * - ``MK_C_RSP``
     - 8
     - half
     - C_RSP
     - no
   * - ``MK_C_DAT``
     - 9
     - half
     - C_DAT
     - yes
   * - ``MK_A_RSP``, ``MK_A_DAT``, ``MK_S_DAT``
     - 10, 11, 12
     - half
     - A_RSP, A_DAT, S_DAT
     - no, yes, yes

Codes 6, 7, 13, 14 and 15 are invalid. The AXI and stream kinds are reserved for the AXI bridge and the stream unit,
which are not built in this release, so the adapter never sends them and treats them as an encoding error.

A request (``MK_C_REQ``, ``MK_C_WREQ``) is ``qd_slot_req_t``: kind 3:0, opcode 7:4, id 15:8, line address 57:16,
pointer tag 61:58, tag op 63:62, granule mask 67:64, partial 68, allocation tag 84:69 (``REQ_WR_TAGS`` only, zero
otherwise), the rest zero. A snoop is ``qd_slot_snp_t``: kind 3:0, opcode 7:4, id 13:8, line address 57:16, the rest
zero. A response or a data header is ``qd_hslot_rsp_t``: kind 3:0, opcode 7:4, id 15:8, status 18:16, the rest zero.

Lines. Every message with a line announces one line of four data slots, which carry bytes 16g to 16g+15 of the line
in data slot g. Data slots are assigned to announced lines in announcement order (slot order, bits 63:0 before
bits 127:64). The tag slot gives the allocation tag of each data slot, so a line's 16-bit tag is spread over its four
data slots. A line may straddle into the next payload flit: at the end of a flit at most one line is incomplete, and
the next payload flit begins with its remaining data slots. Idle flits and replays do not change this, because only
payload flits carry slots and they are accepted in sequence order.

Partial writes. A ``MK_C_WREQ`` with partial set is followed by its byte mask in bits 63:0 of the next slot, which
must be a non-data slot of the same flit. Bits 127:64 of that slot may hold a half-slot message. The mask half has no
kind field.

Limits. A flit holds at most four messages of any one class (counting each line-bearing request once in C_REQ).

Encoding errors. A CRC-good, in-sequence payload flit that breaks any rule above (invalid kind, data slot with no
announced line, a missing straddle continuation, a mask slot that is a data slot or outside the flit, more than one
incomplete line, more than four messages of a class, a non-zero idle flit field) is a fatal encoding error.

Credits
~~~~~~~

Every pool counts receive entries at the die that takes the class. A sender may send a message only with a credit in
each pool it debits. The receiver returns one credit for every entry it frees, coalesced in the header's 3-bit
counts. The counts advertised at initialization are:

.. list-table:: Receive entries advertised
   :header-rows: 1

   * - Pool
     - Host
     - Home
   * - C_REQ
     - 0
     - 256
   * - C_WD
     - 0
     - 256
   * - C_SNP
     - 64
     - 0
   * - C_RSP
     - 256
     - 64
   * - C_DAT
     - 256
     - 64
   * - A_REQ, A_WD, A_RSP, A_DAT, S_DAT
     - 0
     - 0

A receiver that gets a message with no entry for it, or a return that takes a pool above the peer's count in this
table, raises a fatal credit overflow. The count advertised after a retrain is only the free entries, and the returns
for the entries in use follow it, so the table's count and not the last advertised one is the limit.

Latency
-------

The transmit latency is counted from the cycle in which a message is taken at a port (cycle 0) to the first cycle in
which half 0 of the flit that carries it is valid at ``phy_tx_data``. The receive latency is counted from the cycle in
which the last half of the flit that carries a message is valid at ``phy_rx_data`` (cycle 0) to the first cycle in
which the message is valid at its port. Both are measured with an idle link at x16.

.. list-table:: Latency targets
   :header-rows: 1

   * - Path
     - Target
   * - Port to PHY transmit, over both flit phases and every message kind
     - at most 6 cycles
   * - Last received half to port
     - at most 8 cycles

Low power
---------

Software asks for low power through ``LP_CTRL`` bit 0, or the adapter asks by itself after ``LP_IDLE`` quiet cycles.
The adapter then sends LP_REQ. A peer whose request ports saw a request within the last 64 cycles answers LP_NAK,
and the outcome is refused. Otherwise the peer answers LP_ACK and both dies drain.

During the drain the request ports are closed: ``rq_req_ready`` (host), ``mc_snp_ready`` (home) and the readies of
the AXI4 subordinate's request channels and of the stream input are held low. Every other channel keeps running, so
every outstanding request is answered, every snoop is completed and every credit returns. When both dies have
nothing left to send, acknowledge, return, consume or answer, they stop transmitting at a flit boundary, and
``phy_tx_valid`` stays low until the exit. The PHY link stays up.

The drain is abandoned and the ports reopen when the drain timer (``LP_DRAIN``) expires, when a valid request waits
at a closed port, or when a retrain or a link reset comes first. In low power, a valid request at any request port, a
write of ``LP_CTRL`` bit 1 on either die, or the peer's abandon message wakes the adapter, which asks the PHY for a
retrain. The link then comes back through resynchronization, and the request waiting at the port is taken once the
port reopens. No transfer is lost, and the waiting request is taken exactly once. Each outcome is recorded in
``LP_STATUS`` and sets ``IRQ_STATUS`` bit 5.

Registers
---------

The registers are 32 bits wide on APB4 at ``clk``. Accesses complete with ``apb_pready`` high in the access phase
(no wait states). An access to an unmapped address completes with ``apb_pslverr``. Byte strobes are honoured for
read-write registers. Counters saturate at all ones and clear when written with any value.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 31:16 0x0D2D, 15:8 version 1, 0 role
   * - 0x004
     - ``LINK_CTRL``
     - RW
     - 0 software retrain (write one, self-clearing), 1 software link reset (write one, self-clearing)
   * - 0x008
     - ``LINK_STATUS``
     - RO
     - 3:0 link state (``qd_lstate_e``), 4 link up, 5 width x8, 11:8 epoch, 15:12 last fatal cause
       (``qd_fatal_e``; 7 is a peer of the same role or another version)
   * - 0x00C
     - ``REPLAY_TIMEOUT``
     - RW
     - 15:0 replay timer in cycles, reset 256
   * - 0x010
     - ``RETRAIN_LIMIT``
     - RW
     - 3:0 failed retrains in a row that make a fatal error, reset 4
   * - 0x014
     - ``ARB_WEIGHT_PROTO``
     - RW
     - 3:0 coherent, 7:4 AXI, 11:8 stream; reset 4, 2, 2
   * - 0x018
     - ``ARB_WEIGHT_COH``
     - RW
     - 3:0 REQ, 7:4 SNP, 11:8 RSP, 15:12 DAT; reset 2, 1, 2, 4
   * - 0x020
     - ``LP_CTRL``
     - WO
     - 0 request low power, 1 wake (write one, self-clearing)
   * - 0x024
     - ``LP_IDLE``
     - RW
     - 15:0 quiet cycles after which the adapter asks for low power by itself, 0 for never; reset 0
   * - 0x028
     - ``LP_DRAIN``
     - RW
     - 15:0 drain timer in cycles; reset 4096
   * - 0x02C
     - ``LP_STATUS``
     - RO
     - 2:0 outcome of the last attempt (``qd_lp_result_e``: 0 none, 1 entered, 2 refused, 3 drain timer, 4 request at
       a closed port, 5 abandoned by the peer, a retrain or a link reset, 6 woken), 8 draining, 9 in low power
   * - 0x040
     - ``CNT_CRC_ERR_H0``
     - RC
     - CRC errors in half 0
   * - 0x044
     - ``CNT_CRC_ERR_H1``
     - RC
     - CRC errors in half 1
   * - 0x048
     - ``CNT_NAK_SENT``
     - RC
     - NAKs sent
   * - 0x04C
     - ``CNT_NAK_RCVD``
     - RC
     - NAKs received
   * - 0x050
     - ``CNT_REPLAY``
     - RC
     - Replays started
   * - 0x054
     - ``CNT_TIMER``
     - RC
     - Replay timer expiries
   * - 0x058
     - ``CNT_RETRAIN``
     - RC
     - Retrains
   * - 0x05C
     - ``CNT_LINK_RESET``
     - RC
     - Link resets
   * - 0x060
     - ``CNT_PROTO_ERR``
     - RC
     - Encoding errors and credit overflows
   * - 0x064
     - ``CNT_RB_CORR``
     - RC
     - Corrected replay-buffer errors
   * - 0x080
     - ``IRQ_STATUS``
     - W1C
     - 0 fatal link error, 1 link reset done, 2 retrain, 3 corrected replay-buffer error, 4 link up, 5 new
       low-power outcome in ``LP_STATUS``
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - Same bits; ``irq`` is high while any enabled status bit is set. Reset 0

The C header ``sw/qd_regs.h`` gives the same map for software.
