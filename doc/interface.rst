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
units' first cycle out of reset and the first registered ready). ``tl_rdata_ready`` and ``tl_wrsp_ready`` are high
from the fourth edge after ``rst_n`` rises, and ``mc_rdat_ready`` from the sixth. No transfer can arrive at these
ports before the adapter has issued a request. The request ports take transfers also while the link is down, and
what they take waits in the transmit queues until the link is active.

No port accepts a transfer while the adapter is in reset. Every ready and valid output is low during reset.

.. list-table:: Active ports by role
   :header-rows: 1

   * - Role
     - Active ports
   * - Host (``role_home`` = 0)
     - PHY, sideband, coherent requester port (``rq_*``), AXI4 subordinate and manager, stream, APB4 and interrupt
   * - Home (``role_home`` = 1)
     - PHY, sideband, memory-controller port (``mc_*``), tag-line port (``tl_*``), AXI4 subordinate and manager,
       stream, APB4 and interrupt

Ports of the other role are held idle: outputs not valid and ready low.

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

The sideband is reliable and in order, with its own latency and rate. The latency from a transfer on ``sb_tx_*`` to
``sb_rx_valid`` at the peer must be at most 700 cycles, and ``sb_tx_ready`` must be high at least once in every 16
cycles while ``sb_tx_valid`` is high. A retrain that only one die sees takes up to five sideband crossings to
resynchronize. Each die sends 13 messages in the round (SEQ_SYNC, DRAINED, ten CRD_INIT and CRD_DONE), and the
longest chain through both dies holds 14 of them: the retraining die's SEQ_SYNC, the peer's SEQ_SYNC, the retraining
die's DRAINED, the peer's ten CRD_INIT and the retraining die's CRD_DONE. At both limits that is at most 3,724
cycles of sideband time, which leaves the flits and acks on the main band about 370 cycles of the resynchronization
timeout of 4,096 cycles. The sideband carries the messages in the table below, one a transfer, each
``{type[31:28], epoch[27:24], payload[23:0]}``.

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

At the home, ``mc_rdat_ready`` is high from the sixth edge after ``rst_n`` rises until the next reset. The adapter
reserves a line of its 256-line read-data buffer before it issues a read at ``mc_req`` and frees it when the read data
leaves for the link, so read data never waits at ``mc_rdat``, even while its tag result is outstanding. At the full read
rate of 1.43 reads a cycle the buffer covers up to 170 cycles from the cycle ``mc_req`` takes a read to the cycle its
data arrives. A memory controller that answers more slowly sees reads issued more slowly, never a stalled ``mc_rdat``.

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
     - See Tag-line port. Held idle by the host
   * - AXI4 subordinate and manager
     - ``s_axi_*`` and ``m_axi_*``
     - See AXI4 bridge
   * - Stream
     - ``st_in_*`` and ``st_out_*``
     - See Stream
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
through, and which opcodes a memory controller accepts is its own rule. A read can carry a check or a fetch, and a
write a check or a store. Tags gives the outcome of every other pairing.

Snoops, responses and data
~~~~~~~~~~~~~~~~~~~~~~~~~~

A snoop (``qd_csnp_t``) has a 4-bit opcode (``SNP_INV`` 0, ``SNP_SHARED`` 1, ``SNP_CUR`` 2), a 6-bit identifier of
the memory controller's choosing, unique among its outstanding snoops, and a line address. The requester answers
every snoop exactly once: with an SRSP (``RSP_SNP_I`` or ``RSP_SNP_S``) when it returns no data, or with an SDAT
(``DAT_SNP_I`` or ``DAT_SNP_S``) when it returns the line. The snoop's identifier goes in the answer's ``id`` field,
bits 5:0.

A response (``qd_crsp_t``) has a 4-bit opcode (``RSP_CMP`` 0, ``RSP_SNP_I`` 1, ``RSP_SNP_S`` 2), an identifier and a
status. Data (``qd_cdat_t``) has a 4-bit opcode (``DAT_RD_S`` 0, ``DAT_RD_U`` 1, ``DAT_RD_I`` 2, ``DAT_SNP_I`` 3,
``DAT_SNP_S`` 4), an identifier, a status, the line's 16-bit allocation tag and the line.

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
   * - ``ST_TAG_ERR``
     - 4
     - The stored tags of a touched granule were found uncorrectable at the home. Data is zero for a read, and a
       write is not performed

Tags
~~~~

Memory is tagged in 16-byte granules, one 4-bit allocation tag each, so a line has four granules and a 16-bit
allocation tag (granule g in bits 4g+3:4g). The host carries ``ptag``, ``tagop``, ``gmask`` and ``atag`` of every
request to the home unchanged, and the home adapter performs the tag op itself. The memory controller keeps data
only: at ``mc_req`` the fields ``ptag``, ``tagop``, ``gmask`` and ``atag`` are zero, and the ``atag`` of ``mc_rdat``
is ignored. The ``atag`` of ``rq_sdat`` reaches ``mc_sdat`` unchanged.

Tag checking is on when ``TAG_CTRL.enable`` is set. A request performs its tag op only when tag checking is on and
its line lies in the protected range, ``TAG_PROT_BASE`` <= address < ``TAG_PROT_LIMIT``. Every other request behaves
as if its tag op were none. The allocation tags of protected memory live in a carve-out of DRAM, reached through
the tag-line port and cached in a 64 KB tag cache. A tag line holds the 128 tags of 2 KB of protected memory. The tag
line of byte address A is at ``TAG_CARVE_BASE`` + ((A - ``TAG_PROT_BASE``) >> 11) x 64, and the tag of A is nibble
((A - ``TAG_PROT_BASE``) >> 4) mod 128 of it, nibble n in bits 4n+3:4n. The carve-out must lie outside the protected
range.

.. list-table:: Tag ops at the home
   :header-rows: 1

   * - Request
     - Tag op
     - What the home does
     - Completion
   * - Read
     - none
     - Read
     - RDAT ``ST_OK``, ``atag`` zero
   * - Read
     - check
     - Read, and ``ptag`` compared with the tag of every granule in ``gmask``
     - Match: RDAT ``ST_OK``, ``atag`` zero. Mismatch in sync mode: RDAT ``ST_TAG_MISM``, zero data. Mismatch in
       async mode: RDAT ``ST_OK`` with the data
   * - Read
     - fetch
     - Read, and the line's tags returned
     - RDAT ``ST_OK`` with the line's 16-bit allocation tag in ``atag``
   * - ``REQ_WR_LINE``
     - none
     - Write
     - CMP ``ST_OK`` from the memory controller
   * - ``REQ_WR_LINE``
     - check
     - Sync mode: held until checked, then written on a match and suppressed on a mismatch (no memory access).
       Async mode: held until checked, then written on a match or a mismatch
     - Sync mismatch: CMP ``ST_TAG_MISM`` from the adapter. Otherwise CMP ``ST_OK`` from the memory controller
   * - ``REQ_WR_LINE``
     - store
     - Tags of the granules in ``gmask`` set from ``atag``, then the line written
     - CMP ``ST_OK`` from the memory controller
   * - ``REQ_WR_TAGS``
     - store
     - Tags of the granules in ``gmask`` set from ``atag``, no memory access
     - CMP ``ST_OK`` from the adapter
   * - ``REQ_EVICT``
     - none
     - Passed to the memory controller
     - CMP from the memory controller

Any other pairing (a read with store, a write with fetch, ``REQ_WR_TAGS`` without store, ``REQ_EVICT`` with a tag
op) is performed as if its tag op were none. It is counted in ``CNT_TAG_BADOP`` when tag checking is on and its line
lies in the protected range, and not otherwise. A ``REQ_WR_TAGS`` that stores no tags (a bad pairing, outside the
protected range or with tag checking off) completes ``ST_OK`` from the adapter with no memory access. The
read opcodes are ``REQ_RD_SHARED``, ``REQ_RD_UNIQUE`` and ``REQ_RD_CUR``; the RDAT opcode is the one the memory
controller returned, or for an adapter-made completion the one given under Errors and link reset.

Every mismatch, in either mode, writes a fault record (see Fault ring) and counts in ``CNT_TAG_MISM``. A damaged
touched granule takes precedence over a mismatch: such a request is neither counted nor recorded as a mismatch. A
sync-mode mismatching write makes no memory access. A check or fetch whose touched granules include a damaged one
(see Damaged tags) completes ``ST_TAG_ERR`` in either mode, with zero data for a read and no memory access for a
write, and writes a fault record with the uncorrectable flag. For a fetch, every granule of the line counts as
touched. A store is never refused for damage: it stores its tags, and the stored granules are no longer damaged.

Damaged tags
~~~~~~~~~~~~

The tag cache keeps its data words, nibble-valid masks and directory entries under SECDED. A single-bit error is
corrected and counted in ``CNT_TAG_CORR``. A double error loses nothing that the carve-out still holds: in a clean
tag line the affected tags are read again from the carve-out. In a dirty tag line the affected granules become
damaged, and every check or fetch that touches one of them completes ``ST_TAG_ERR`` until a new tag is stored to
that granule. Every operation of the tag cache that finds a double error counts once in ``CNT_TAG_UNCORR`` and sets
interrupt bit 11.

The damaged granules are held in the damaged-word table, which lies outside the tag cache's arrays. It holds 16
words of 16 granules each, four for the tag lines of each set bank (tag line numbers that are equal modulo 4). A word
is the 256 bytes of data whose tags share one SECDED word, lines 4k to 4k+3 of a tag line for word k. A word leaves
the table when every granule in it has had a new tag stored. Neither an eviction, a flush nor an invalidate of its
tag line removes a word, and ``rst_n`` empties the table. ``TAG_DAMAGED`` gives the number of words held, and
``TAG_RANGE_STATUS`` gives the number held when the last range operation ended.

.. list-table:: Double errors in the tag cache
   :header-rows: 1

   * - Where
     - Clean tag line
     - Dirty tag line
   * - Data word k of a line
     - The 16 tags of the word are read again from the carve-out when a lookup needs them
     - The valid granules of the word become damaged. Fault record with the tag line and word k
   * - Nibble-valid mask word k of a line (the valid bits of data word k)
     - As for data word k
     - All 16 granules of the word become damaged, because it is not known which were valid. Fault record with the
       tag line and word k
   * - Directory entry of a way
     - The line is dropped and read again from the carve-out when a lookup needs it
     - The line is dropped. Its tag line is not known, so its granules cannot be held as damaged, and checks and
       fetches see the carve-out's older tags for them. Fault record with the set only

A double error is found by an operation that uses the row or the directory entry: a lookup that hits, a fill, a
flush that writes the line back, and the eviction of a dirty line. Every lookup and every step of a range operation
reads the directory entries of its set. A check or fetch that finds a double error in its own pass is answered as a
later one would be: with its damaged granules for a dirty word, even when the table is full, and after a fill from
the carve-out for a clean one. A store in that pass still stores its tags. A directory error makes the lookup run
again after the entry has been rewritten. The entry of a line that waits for a fill, or that an older lookup still
works on, is dropped once that ends.

When a dirty line with damaged granules is flushed or evicted, its damaged granules are filled from the carve-out
and the line is written back, so the carve-out keeps its older tags for them, while the table goes on answering
them as damaged. A check or fetch of a damaged granule whose tag line was evicted still completes ``ST_TAG_ERR``.

When a dirty word is found damaged and its bank's four entries are all in use, interrupt bit 13 is set, the fault
record carries the not-held flag, and the word's granules fall back to the carve-out's older tags. The same happens
to every word but the lowest when one operation finds two or more damaged dirty words of one tag line that the table
does not hold yet, because the table takes one new word an operation. Store new tags to the damaged granules to
empty the table.

Every fault record of the tag cache (``FAULT_INFO2`` bit 4) names the first line that its tag line covers,
``TAG_PROT_BASE`` + tag line number x 2 KB, and lists the damaged words in ``FAULT_INFO2`` bits 15:8, bit k for word
k. A record of a directory entry has bit 5 set, the tag line number's bits above the set zero and all eight words
listed. Its request fields (identifier, pointer tag, allocation tags, opcode, tag op, mode and granules) are zero,
and the uncorrectable flag is set.

Tag order
~~~~~~~~~

Every check or fetch sees the last tag stored to its granule in the home's order, the order in which requests leave
the home's request queue, whether that tag is in the tag cache, in flight or in the carve-out. The home keeps order
per line: a request never passes an earlier request to the same 64-byte line at ``mc_req``, and every tag op takes
effect at its own place in that order, even when a later one reaches the tag cache before it has finished. Requests
to different lines may pass each other. A write with a tag op is issued at ``mc_req`` only after its tags
have been checked or stored, so its completion always follows the tag op.

.. list-table:: Requests that meet
   :header-rows: 1

   * - Case
     - Outcome
   * - A check or fetch after a store to the same granule, the store still in flight
     - The check or fetch waits behind the store and sees the stored tag
   * - A store after a check or fetch of a read to the same line
     - The check or fetch sees the older tag, even when it has to fetch its tag line first. The store does not wait
       for that fetch, so its completion can come before the read data
   * - A check or fetch, then a store to the same granule, then a second check or fetch, while the tag line is
       being fetched
     - The first sees the older tag and the second the stored one
   * - A plain read or write after a held sync-mode checked write to the same line
     - It waits until the write has been checked and issued, or suppressed. A mismatching write is completed
       ``ST_TAG_MISM`` and the later request goes ahead normally
   * - Requests to different lines, one of them held
     - Order is free: the later request may reach ``mc_req`` first
   * - Requests to different lines that share a tag line
     - Order is free, and each sees the tags stored before it to its own granules
   * - A store during a flush of a range that holds its line
     - The store is never lost. It is written to the carve-out by this flush if it reached the tag cache before the
       flush passed its tag line, and otherwise stays dirty in the cache
   * - An invalidate of a range that holds dirty tag lines
     - The dirty lines are dropped without a write-back, so their stores are lost. Use ``ROP_FLUSH_INVALIDATE`` to
       keep them. A check or fetch still in the tag path when the invalidate starts may see either the dropped tag
       or the carve-out's older one
   * - A new range command while one runs
     - Ignored; ``TAG_RANGE_STATUS.busy`` tells you when to write the next one
   * - The tracker's 64 entries all in use
     - The home's request queue stops; nothing is dropped
   * - Every miss buffer of the tag cache busy
     - Lookups that miss wait; nothing is dropped and order per line is kept

Tag-line port
~~~~~~~~~~~~~

The home reaches the tag carve-out through the tag-line port. Each request moves one 64-byte tag line. Reads return
``tl_rdata`` in request order, and every write returns one ``tl_wrsp`` pulse, in request order. The adapter writes
whole tag lines only and never reads a line from the carve-out while its own write of that line waits for its
response. Every address is 64-byte aligned and lies in the carve-out.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``tl_req_valid``, ``tl_req_ready``
     - out, in
     - 1, 1
     - Request handshake
   * - ``tl_req_write``
     - out
     - 1
     - 1 for a write, 0 for a read
   * - ``tl_req_addr``
     - out
     - 48
     - Byte address of the tag line
   * - ``tl_req_data``
     - out
     - 512
     - Tag line of a write, nibble n in bits 4n+3:4n; zero for a read
   * - ``tl_rdata_valid``, ``tl_rdata_ready``, ``tl_rdata``
     - in, out, in
     - 1, 1, 512
     - Read data, in read request order
   * - ``tl_wrsp_valid``, ``tl_wrsp_ready``
     - in, out
     - 1, 1
     - Write response, in write request order

The host holds the port idle. At the home, ``tl_rdata_ready`` and ``tl_wrsp_ready`` are high from the fourth edge after
``rst_n`` rises until the next reset. Read data must arrive at least one cycle after the cycle in which its request is
accepted, because the adapter records the destination of each read one cycle after it chooses the request. The tag-line
port never waits on an ``mc_*`` handshake, and ``mc_rdat`` never waits on the tag-line port, so one memory controller
may serve both ports in any order.

Reset of the tag path
~~~~~~~~~~~~~~~~~~~~~

A link reset never resets the tag checker or the tag cache, and loses no dirty tag: requests already received at the
home finish their tag ops, and their completions are discarded as described under Errors and link reset. ``rst_n``
of the home adapter clears the tag cache and empties the damaged-word table, so dirty tags that were not flushed are
lost and damaged granules read the carve-out's older tags afterwards. You must flush the tag cache before you reset a
home adapter. ``rst_n`` also cancels the tag-line reads outstanding at the tag-line memory (see
Reset of one die). The tag registers return to their reset values, so tag checking is off after ``rst_n``.

Ordering
~~~~~~~~

Each class is a FIFO through the link. Requests reach the home's request queue in the order they entered ``rq_req``,
lane 0 before lane 1, and that is the home's order. Snoops, completions, read data, snoop responses and snoop data
keep their own order within their channel.
No order is kept across channels: a snoop and the read data of the same line can pass each other, and the agents must
allow that. At ``mc_req`` order is kept per line and is free across lines (see Tag order), and the memory
controller must not rely on more.

At ``mc_req`` the mask is all ones unless the request is a partial write, and the data is zero except for
``REQ_WR_LINE``.

Identifiers are the agents' own. A requester must not reuse a request identifier before its completion has been
taken, and a memory controller must not reuse a snoop identifier before the answer has been taken.

Errors and link reset
~~~~~~~~~~~~~~~~~~~~~

A fatal link error or a peer reset causes a link reset of both adapters (see the Link states specification, section
Link reset, for the causes). Neither die needs a reset. The link reset starts two cycles after the access phase of
the ``LINK_CTRL`` write, or after the cycle in which ``sb_rx_valid`` brings the ERROR or the PARAM that causes it.
For the other causes, a fault found in a received flit among them, the cycle is free. From then on the adapter
completes a flit whose half 0 it has sent with that flit's own half 1 and sends only idle flits, and it counts no CRC
error and reports no encoding error in the halves it receives, until its next round of resynchronization starts. A half
received in the four cycles before the start may or may not be counted or reported.
Each adapter does the following:

- Host: every request taken at ``rq_req`` whose completion has not yet been delivered is completed exactly once,
  reads by an RDAT with ``ST_ERR``, zero data and zero ``atag``, other requests by a CMP ``RSP_CMP`` with ``ST_ERR``.
  Completions already received from the home are delivered normally. Snoops already delivered at ``rq_snp`` may still
  be answered at ``rq_srsp`` and ``rq_sdat``, and those answers are taken and discarded. Of the snoops received and
  not yet delivered, the one that ``rq_snp`` already offers stays valid until it is taken, and its answer is
  discarded too. The others are discarded without being offered.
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
requests and snoops taken after it. A transfer taken at a request port after the cycle in which the link reset starts
is kept and sent once the link is active again. The W beats of a burst taken before the link reset and the rest of a
stream packet that the link reset cut are the exceptions, as given under Link reset and reset of one die and under
Stream.

AXI4 bridge
-----------

Both dies have an AXI4 subordinate port (``s_axi_*``) and an AXI4 manager port (``m_axi_*``) in both roles. A burst
taken at the subordinate port of one die is split into line requests, each holding the beats of the burst that fall
in one 64-byte line. They cross the link and are issued as transactions at the manager port of the other die with the
burst's own size, burst type and attributes, and the responses come back the same way and are rebuilt into R beats and
one B a burst. Both ports have 256-bit data, 6-bit IDs and 48-bit byte addresses. The user signals are not present.

.. list-table:: AXI4 ports (``s_axi_*`` as listed, ``m_axi_*`` the same names with every direction turned around)
   :header-rows: 1

   * - Channel
     - Ports
     - Dir at ``s_axi``
   * - AW
     - ``awvalid``, ``awready``, ``awid[5:0]``, ``awaddr[47:0]``, ``awlen[7:0]``, ``awsize[2:0]``, ``awburst[1:0]``,
       ``awlock``, ``awcache[3:0]``, ``awprot[2:0]``, ``awqos[3:0]``, ``awregion[3:0]``
     - in (``awready`` out)
   * - W
     - ``wvalid``, ``wready``, ``wdata[255:0]``, ``wstrb[31:0]``, ``wlast``
     - in (``wready`` out)
   * - B
     - ``bvalid``, ``bready``, ``bid[5:0]``, ``bresp[1:0]``
     - out (``bready`` in)
   * - AR
     - ``arvalid``, ``arready``, ``arid[5:0]``, ``araddr[47:0]``, ``arlen[7:0]``, ``arsize[2:0]``, ``arburst[1:0]``,
       ``arlock``, ``arcache[3:0]``, ``arprot[2:0]``, ``arqos[3:0]``, ``arregion[3:0]``
     - in (``arready`` out)
   * - R
     - ``rvalid``, ``rready``, ``rid[5:0]``, ``rdata[255:0]``, ``rresp[1:0]``, ``rlast``
     - out (``rready`` in)

Bursts at the subordinate port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Bursts accepted
   :header-rows: 1

   * - AxBURST
     - Beats (AxLEN + 1)
     - AxSIZE
     - Address
   * - FIXED (0)
     - 1 to 256
     - 0 to 5 (1 to 32 bytes)
     - Any
   * - INCR (1)
     - 1 to 256
     - 0 to 5
     - Any, with the last byte in the same 4 KB page as AxADDR
   * - WRAP (2)
     - 2, 4, 8 or 16
     - 0 to 5
     - Aligned to the size

A burst outside this table (AxBURST 3, AxSIZE 6 or 7, a WRAP burst of another length or with an unaligned address, an
INCR burst that crosses a 4 KB boundary) is unsupported. It is taken, sends nothing over the link and is answered
with SLVERR: a read by AxLEN + 1 R beats with zero data, a write by one B after its AxLEN + 1 W beats have been taken.
It keeps its place in the order of its ID.

Beat addresses follow the AXI4 rules. The first beat is at AxADDR. A later beat is at the next size-aligned address
(INCR), at the same address (FIXED), or at the next size-aligned address inside the wrap window of
(AxLEN + 1) x 2^AxSIZE bytes, aligned to its own size (WRAP). A beat touches the bytes from its address to the end of
its size-aligned container, all within one 64-byte line, on the byte lanes given by those addresses modulo 32.

The beats of a burst are grouped into line requests in beat order:

- An INCR burst makes one line request for each line it touches.
- A WRAP burst whose window fits in one line (at most 64 bytes) makes one line request that holds the whole burst.
- A WRAP burst whose window is larger than a line makes one line request for each run of beats in one line. Such a
  burst that does not start at a line boundary visits its first line twice and sends two requests for it.
- A FIXED burst is packed by beat number, not by address. Each line request holds the next 64 / 2^AxSIZE beats, or
  the beats that are left (16 beats of 4 bytes make one request, 16 beats of 32 bytes make eight).

No line request crosses a line, so none crosses 4 KB. A burst is split only at 64-byte boundaries and its beats are
never widened, merged with another burst or given extra beats.

A write line request carries a 64-byte line and a 64-bit byte mask. For an INCR or WRAP request, byte i of the line
is byte i of the line in memory. For a FIXED request, beat k of the request (counting from 0) occupies line bytes
k x 2^AxSIZE to (k + 1) x 2^AxSIZE - 1, and byte j of that range holds byte lane (AxADDR aligned to the size, modulo
32) + j of the beat. A mask bit is set when a beat of the request touches that byte and has the strobe of its lane
set. Strobes of lanes that a beat does not touch are ignored, and data bytes whose mask bit is clear are zero. A beat
whose strobes are all clear is still sent, and so is a request whose mask is zero. The subordinate takes W beats only
for a burst whose AW it has taken, in AW order, and counts AxLEN + 1 beats without checking WLAST.

Each R beat carries as RDATA the data beat that the far subordinate returned for it, on every lane unchanged, and its
RRESP. RLAST is high on the last beat of the burst.

.. list-table:: Responses at the subordinate port
   :header-rows: 1

   * - Response
     - Value
   * - RRESP of a beat
     - The RRESP of that beat at the far manager port. SLVERR with zero RDATA for an unsupported burst and for a beat
       that a link reset ended
   * - BRESP of a burst
     - The largest RESP code among the BRESPs of its line requests (OKAY 0, EXOKAY 1, SLVERR 2, DECERR 3). OKAY for
       an exclusive write that is not performed (see Attributes and exclusive access). SLVERR for an unsupported
       burst and for a burst that a link reset ended

Attributes and exclusive access
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION of a burst cross the link with each of its line requests and are driven
unchanged with every transaction made from it at the far manager port. The bridge does not act on AxCACHE, AxPROT,
AxQOS or AxREGION.

The bridge handles every burst as non-modifiable, whatever its AxCACHE[1]. It never widens, merges or reorders beats
and never reads or writes a byte outside the burst, so a bridge in front of device registers and FIFOs is safe. The
one departure from the AXI4 rule for non-modifiable transactions is that a burst that touches more than one line is
split at 64-byte boundaries into several transactions, as the list in Bursts at the subordinate port gives. For a
WRAP burst this means that a burst whose window fits in a line stays one WRAP transaction with its own address and
length, and a burst whose window is larger than a line becomes INCR transactions, one for each run of beats in one
line, issued in beat order. A FIXED burst of more than 64 bytes becomes several FIXED transactions at the same
address.

An exclusive access (AxLOCK 1) that makes exactly one line request is passed through as one transaction with AxLOCK
1, and the far subordinate's response, EXOKAY included, is returned to the requester unchanged. Any other exclusive
access is treated as follows:

.. list-table:: Exclusive accesses that touch more than one line request
   :header-rows: 1

   * - Access
     - Outcome
   * - Write
     - Sends nothing over the link and is not performed. The bridge takes its AxLEN + 1 W beats and answers one B with
       OKAY, which the protocol defines as an exclusive failure
   * - Read
     - Is performed as a normal read (AxLOCK 0 on every transaction at the far manager port) and returns its data.
       Every beat carries the RRESP of the far subordinate, OKAY when the read succeeds, so the requester sees an
       exclusive failure

An unsupported burst is answered with SLVERR whether or not it is exclusive.

Transactions at the manager port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every line request is issued as one transaction with the request's ID, its AxSIZE, its attributes and only its own
beats. AxADDR is the address of the request's first beat (AxADDR of the burst for the first request, the line start
or the run start for later ones, the burst's address for every request of a FIXED burst).

.. list-table:: Transaction made from a line request
   :header-rows: 1

   * - Burst
     - AxBURST at ``m_axi``
     - AxLEN at ``m_axi``
   * - INCR
     - INCR
     - The beats of the burst in that line, less one
   * - WRAP, window at most 64 bytes
     - WRAP
     - AxLEN of the burst
   * - WRAP, window larger than 64 bytes
     - INCR
     - The beats of the run, less one
   * - FIXED
     - FIXED
     - The beats packed in the request, less one

The W beats of a write carry, for each beat, the data and strobes of the bytes that the beat touches, taken from the
line request as given above. WSTRB is zero on every lane the beat does not touch. WDATA on those lanes is not
specified. A read returns its beats unchanged to the requester, as given under Bursts at the subordinate port, and a
write's BRESP is its line request's response.

Transactions are issued in the order in which their line requests crossed the link, reads and writes in one order,
at most one a cycle. The W beats of a write may be valid before its AW handshake, and W beats follow AW order. R beats
of different IDs may interleave at ``m_axi``. Backpressure on every channel is held without loss: a transaction waits
at AR, AW or W until it is taken, and ``m_axi_rready`` and ``m_axi_bready`` fall while the response queues toward the
link are full.

A request with narrow beats (AxSIZE below 5) needs more link bandwidth than the bytes it moves, because the R data
crosses the link two beats to a message. The ports take and give one R and one W beat a cycle for every size, with
one exception: when a line request holds a single R beat, the next beat of the same burst can leave ``s_axi_r`` two
cycles after it at the earliest.

Ordering
~~~~~~~~

- The R beats of the bursts of one ID come in AR order, and the B responses of one ID in AW order.
- Across IDs the order is free. R beats of bursts with different IDs may interleave, but only between pairs of beats:
  beats 2m and 2m + 1 of one transaction at the far manager port are always consecutive at ``s_axi_r``.
- Reads and writes are not ordered against each other, even with the same ID and address. A manager that needs a
  read to see its write must wait for the write's B.
- Line requests cross the link in one order, read requests in AR order and write requests in the order of the W beat
  that ends each line request, and the far manager port issues them in that order. Two accesses of one ID therefore
  reach the far port in order.

.. list-table:: Outstanding limits
   :header-rows: 1

   * - Limit
     - Value
   * - Open read bursts at ``s_axi``, from the AR handshake until the handshake of the first R beat of the
       burst's last read-data message, or of the SLVERR beats that end it
     - 64 (AR waits while 64 are open)
   * - Open write bursts at ``s_axi``, from the AW handshake until the B is queued
     - 64 (AW waits while 64 are open). AW can also wait while earlier bursts wait for their W beats
   * - Read transactions outstanding at ``m_axi``
     - 256
   * - Write transactions outstanding at ``m_axi``
     - 256

Link reset and reset of one die
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the subordinate port, after a link reset, AR is not taken until no read burst taken before the link reset is
open, and AW is not taken until no write burst taken before it is open. The two channels reopen independently, so a
master may hold the W beats of an older write until a new read has been answered. A burst whose AR or AW handshake
falls in the cycle in which the link reset starts counts as taken before the link reset: it sends nothing and is
answered like the other bursts that the link reset ended.

Every read-data message and write response that had been received before the link reset is delivered normally. Every
other outstanding R beat is answered with SLVERR and zero data, and every outstanding write is answered by one B with
SLVERR once all its W beats have been taken, since W beats are still taken. An exclusive write that the bridge does
not perform is still answered OKAY. Per-ID order still holds, so for each ID a first part of the outstanding beats
and bursts is answered normally and the rest with SLVERR. No line request of a burst taken before the link reset is
sent after it.

At the manager port, line requests that were received and not yet issued are discarded. Transactions already valid
at ``m_axi`` complete normally, with all their W beats, and their responses are taken and discarded. No new
transaction is issued until all of them have completed. A write answered with SLVERR at the subordinate may
therefore have been performed at the far side, and a read answered with SLVERR may have been performed there too.
An exclusive read of that kind may have set a reservation in the far subordinate's monitor.

A link reset sends nothing that clears a reservation at the far subordinate. An exclusive pair split by a link reset
is therefore not failed by the bridge: the far subordinate decides the exclusive write that follows, and it may
answer EXOKAY, also after the requester saw SLVERR on the exclusive read. An EXOKAY always comes from the far
subordinate. Of the exclusive writes outstanding at a link reset, only one whose response was received before it
can be answered EXOKAY. Any other outstanding exclusive write that was sent over the link is answered SLVERR,
although the far side may have performed it, and one that the bridge does not perform is answered OKAY as above.

A reset of one die resets the link for the other, which then acts as above. Nothing is taken at the ports of the die
in reset.

Stream
------

Each die has a stream input (``st_in_*``) and a stream output (``st_out_*``) in both roles. Packets taken at the
input of one die come out at the output of the other, one 64-byte beat a cycle each way when the link is otherwise
idle.

.. list-table:: Stream ports
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``st_in_valid``, ``st_in_ready``
     - in, out
     - 1, 1
     - Beat handshake
   * - ``st_in_data``
     - in
     - 512
     - Byte i in bits 8i+7:8i
   * - ``st_in_last``
     - in
     - 1
     - Last beat of a packet
   * - ``st_in_bytes``
     - in
     - 7
     - Bytes in the last beat, 1 to 64, in bytes 0 to count - 1. Read only on a last beat
   * - ``st_out_valid``, ``st_out_ready``, ``st_out_data``, ``st_out_last``, ``st_out_bytes``
     - out, in, out, out, out
     - 1, 1, 512, 1, 7
     - The same at the output

A packet is one or more beats and ends with a last beat. Every beat that is not last carries 64 bytes and is
delivered with ``st_out_bytes`` 64. A last beat is delivered with its count, except that a count of 0 or above 64 is
delivered as 64. All 512 data bits of every beat are delivered unchanged, including bytes past the count. Beats and
packets keep their order. Each beat crosses the link as one ``MK_S_DAT`` message with its line.

A link reset discards the beats in the transmit path, so a packet is delivered whole, cut short, or not at all. A
packet that the output had started and cannot finish is ended by one extra beat with ``st_out_last`` high,
``st_out_bytes`` 0 and zero data. A count of 0 appears nowhere else. When a link reset comes while the input is in
the middle of a packet, the input takes and discards the rest of that packet up to and including its last beat, so
that no fragment is delivered as a packet. Beats are taken at the input while the link is down until the transmit
queue is full.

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
     - Tag slot part A: 4-bit allocation tag of slot s (0 to 6) at bits 4s+3:4s of the part, bits 31:28 zero. The
       nibble of a slot that is not a data slot is zero, and receivers ignore it
   * - 124 to 127
     - 0
     - CRC-32 of bytes 0 to 123
   * - 0 to 111
     - 1
     - Slots 7 to 13, slot s at bits 128(s-7)+127:128(s-7)
   * - 112 to 123
     - 1
     - Tag slot part B: tag of slot s (7 to 13) at bits 4(s-7)+3:4(s-7) of the part, bits 95:28 zero. The nibble of
       a slot that is not a data slot is zero, and receivers ignore it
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

Idle flits carry ``ack`` and ``nak`` only: every other field and every slot is zero. A receiver ignores every field of
an idle flit but ``ack`` and ``nak``. Only payload flits are sequenced and carry slots and credit returns. A payload
flit may hold no message at all when it only returns credits.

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

Codes 6, 7, 13, 14 and 15 are invalid.

A request (``MK_C_REQ``, ``MK_C_WREQ``) is ``qd_slot_req_t``: kind 3:0, opcode 7:4, id 15:8, line address 57:16,
pointer tag 61:58, tag op 63:62, granule mask 67:64, partial 68, allocation tag 84:69 (``REQ_WR_TAGS`` only, zero
otherwise), the rest zero. A snoop is ``qd_slot_snp_t``: kind 3:0, opcode 7:4, id 13:8, line address 57:16, the rest
zero. A response or a data header is ``qd_hslot_rsp_t``: kind 3:0, opcode 7:4, id 15:8, status 18:16, the rest zero.

An AXI line request (``MK_A_RREQ``, ``MK_A_WREQ``) is ``qd_slot_areq_t``. Its bits 63:0 are the same for reads and
writes, and bits 127:64 differ:

.. list-table:: AXI line request (``qd_slot_areq_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``kind``
     - ``MK_A_RREQ`` or ``MK_A_WREQ``
   * - 9:4
     - ``id``
     - AXI ID
   * - 51:10
     - ``laddr``
     - Line address (address bits 47:6)
   * - 57:52
     - ``offset``
     - Address bits 5:0 of the request's first beat, so ``{laddr, offset}`` is AxADDR at the far manager port
   * - 60:58
     - ``size``
     - AxSIZE
   * - 63:61
     - ``shape``
     - Burst type and extent of the request's beats, in the next table
   * - 79:64
     - ``attr`` (read)
     - AxLOCK 64, AxCACHE 68:65, AxPROT 71:69, AxQOS 75:72, AxREGION 79:76
   * - 85:80
     - ``stop`` (read)
     - End offset of a shape that ends early, zero otherwise
   * - 127:86
     - reserved (read)
     - Zero
   * - 127:64
     - ``mask`` (write)
     - Byte mask, bit i for byte i of the line, with the end marker of a shape that ends early

.. list-table:: Request shapes
   :header-rows: 1

   * - ``shape``
     - AxBURST at the far port
     - Beats
   * - 0
     - FIXED
     - Packed beats that end early: stop / 2^size beats
   * - 1
     - FIXED
     - 64 / 2^size packed beats
   * - 2
     - INCR
     - From ``offset`` to a stop that ends early: (stop - 1) / 2^size - offset / 2^size + 1 beats
   * - 3
     - INCR
     - From ``offset`` to the end of the line: 64 / 2^size - offset / 2^size beats
   * - 4 to 7
     - WRAP
     - 2, 4, 8 or 16 beats, the whole burst

The stop of a shape that ends early (0 and 2) is the line offset just past the last byte of the request's last beat,
1 to 63 (FIXED: the beats times 2^size). A read carries it in ``stop``. A write carries it as a marker: mask bit
``stop`` is set, every mask bit above it is clear, and data byte ``stop`` is zero. A shape that ends at the line end
(1 and 3) and a WRAP shape have no marker, and the mask of a write then holds strobes only. The far manager clears
the marker before it drives WSTRB, because WSTRB is limited to the lanes each beat touches.

A ``MK_A_WREQ`` carries its attributes in the 16-bit allocation tag of its line, whose nibble 4g+3:4g the tag slot
holds for data slot g. The tag has the layout of ``qd_axattr_t``: AxLOCK in bit 0, AxCACHE in bits 4:1, AxPROT in
bits 7:5, AxQOS in bits 11:8 and AxREGION in bits 15:12. The write form therefore uses all 128 bits of its slot and the 16
tag bits of its line, and it never has a mask extension. ``AREQ_FITS`` in ``qd_pkg`` tells whether both forms fit,
and the bridge's checker asserts it.

An AXI write response (``MK_A_RSP``) is ``qd_hslot_arsp_t``: kind 3:0, AXI ID 9:4, BRESP 11:10, the rest zero. A
read-data message (``MK_A_DAT``) has the same header with RRESP of its first beat in 11:10, RRESP of its second beat in
13:12 and bit 14 set when it carries two beats, the rest zero. Its line holds the first beat in bytes 0 to 31 and the
second in bytes 32 to 63 (zero when there is one). The far manager pairs the R beats of each transaction in order
(beats 0 and 1, 2 and 3, and so on) and sends a last odd beat alone. A stream header (``MK_S_DAT``) is
``qd_hslot_sdat_t``: kind 3:0, last 4, byte count 11:5, the rest zero. The lines that follow ``MK_A_DAT`` and
``MK_S_DAT`` carry zero allocation tags, and receivers ignore them.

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
incomplete line, more than four messages of a class) is a fatal encoding error. Whether the other messages of such a
flit are delivered is free.

Credits
~~~~~~~

Every pool counts receive entries at the die that takes the class. A sender may send a message only with a credit in
each pool it debits. The receiver returns one credit for every entry it frees, coalesced in the header's 3-bit
counts. The pool number is the one that CRD_INIT and the header's ``crd`` field use. The counts advertised at
initialization are:

.. list-table:: Receive entries advertised
   :header-rows: 1

   * - Pool
     - Number
     - Host
     - Home
   * - C_REQ
     - 0
     - 0
     - 256
   * - C_WD
     - 1
     - 0
     - 256
   * - C_SNP
     - 2
     - 64
     - 0
   * - C_RSP
     - 3
     - 256
     - 64
   * - C_DAT
     - 4
     - 256
     - 64
   * - A_REQ
     - 5
     - 128
     - 128
   * - A_WD
     - 6
     - 128
     - 128
   * - A_RSP
     - 7
     - 128
     - 128
   * - A_DAT
     - 8
     - 128
     - 128
   * - S_DAT
     - 9
     - 256
     - 256

A receiver that gets a message with no entry for it, or a return that takes a pool above the peer's count in this
table, raises a fatal credit overflow. The count advertised after a retrain is only the free entries, and the returns
for the entries in use follow it, so the table's count and not the last advertised one is the limit.

Arbitration
~~~~~~~~~~~

When several protocols have messages waiting, the transmitting die shares the flit's space among the coherent, AXI
and stream protocols by the weights in ``ARB_WEIGHT_PROTO``. Space is counted in half-slots, 28 to a flit, and a
message costs the half-slots below, its mask and line included. Inside the coherent protocol, ``ARB_WEIGHT_COH``
shares the protocol's messages among its four channels one message at a time, and the three AXI channels have equal
shares. A weight of 0 counts as 1.

.. list-table:: Half-slots charged for a message
   :header-rows: 1

   * - Message
     - Half-slots
   * - Request, snoop or AXI line request
     - 2
   * - Response, data header, AXI response or data header, stream header
     - 1
   * - Byte mask of a partial coherent write
     - 2 more
   * - Line
     - 8 more

A protocol is backlogged when a message of it waits at the packer with credit in its pools and its class has fewer
than four messages in the flit being built. Each protocol holds a balance of half-slots, and every half-slot it sends
is taken off that balance. A protocol with a positive balance has weight left. The packer follows these rules:

- The protocols with weight left are served first, in a round-robin order.
- A protocol that has spent its balance gets only the space of a flit that the protocols with weight left cannot
  use, because they are not backlogged, their class is full or their next message does not fit in the room left.
  While a protocol with weight left has a line waiting, a spent protocol gets at most two messages of a class into
  a flit, so it can leave room that it would otherwise fill.
- When no backlogged protocol has weight left, every balance grows by 16 half-slots for each unit of its weight, up
  to that amount, and the round-robin order moves on by one protocol.
- A balance never falls below -16 half-slots.

With every protocol backlogged, a protocol's share of the half-slots sent is its weight divided by the sum of the
three weights. Over at least 1,000 flits with every class backlogged, each share must lie within 0.10 of that value
at the reset weights (4, 2, 2), at coherent 1 beside AXI and stream 2, and at coherent 1 beside AXI and stream 15.
A protocol gets more than its share only from space that the others cannot use. It gets less when its own classes
cannot fill the share within four messages of a class a flit. For example, a home whose coherent traffic is only
snoops and completions can send at most 12 coherent half-slots a flit, and the rest of its share goes to the other
protocols.

A backlogged protocol that has just spent its balance has weight left again after at most two refills, and no
refill follows while it is backlogged with weight left, so it is served before the third refill. With every class
backlogged, a protocol of weight 1 beside two protocols of weight 15 must get a message into at least one flit in
every 64.

Latency
-------

The transmit latency is counted from the cycle in which a message is taken at a port (cycle 0) to the first cycle in
which half 0 of the flit that carries it is valid at ``phy_tx_data``. The receive latency is counted from the cycle in
which the last half of the flit that carries a message is valid at ``phy_rx_data`` (cycle 0) to the first cycle in
which the message is valid at its port. Both are measured with an idle link at x16.

On the AXI ports a line request is taken with the AR handshake of its burst's first line, or with the W beat that
ends the line request, and a response with the R beat that ends its pair or the B handshake at ``m_axi``. A message
is valid at its port when the first R beat it carries, the B of a one-request write burst, or the AR or AW of its
transaction at ``m_axi`` is valid. A stream beat is taken and delivered with its own handshake.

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
The adapter then sends LP_REQ. The peer answers LP_NAK when a request was valid at one of its request ports within the
last 64 cycles, or when it entered the active state within the last 64 cycles, and LP_ACK otherwise. After an
LP_NAK the outcome is refused, and after an LP_ACK both dies drain.

During the drain the request ports are closed: ``rq_req_ready`` (host), ``mc_snp_ready`` (home) and the readies of
the AXI4 subordinate's request channels and of the stream input are held low. Every other channel keeps running, so
every outstanding request is answered, every snoop is completed and every credit returns. When both dies have
nothing left to send, acknowledge, return, consume or answer, they stop transmitting at a flit boundary, and
``phy_tx_valid`` stays low until the exit. The PHY link stays up.

The drain is abandoned and the ports reopen when the drain timer (``LP_DRAIN``) expires, when a valid request waits at
a closed port, or when a retrain or a link reset comes first. In low power, a valid request at any request port, a
write of ``LP_CTRL`` bit 1 on either die, or the peer's abandon message wakes the adapter, which asks the PHY for a
retrain. The PHY may retrain both dies or only the waking one. In the second case the other die, whose link stays up,
leaves low power when the waking die's SEQ_SYNC arrives on the sideband and joins its round. The link then comes back
through resynchronization, and the request waiting at the port is taken once the port reopens. No transfer is lost,
and the waiting request is taken exactly once. Each outcome is recorded in ``LP_STATUS`` and sets ``IRQ_STATUS`` bit
5.

A request that a retrain of either die or a link reset cuts before its answer records no outcome. The die that did
not wake the link records 6 as well, when its own link falls or when it joins the waking die's round. An LP_NAK that
arrives as the die enters low power finds it either draining (outcome 5) or in low power (it wakes, outcome 6), and
which is free. A DRAINED queued in the cycle a drain is abandoned can still be sent, and the peer drops it.

Registers
---------

The registers are 32 bits wide on APB4 at ``clk``. ``apb_pready`` is low in reset and through the fourth edge after
``rst_n`` rises, so an access completes at the fifth edge at the earliest. From then on every access completes with
``apb_pready`` high in its access phase (no wait states). An access to an unmapped address completes with
``apb_pslverr``. A write to an RO register is ignored and completes without ``apb_pslverr``. WO registers read as
zero. Byte strobes are honoured for read-write registers and apply to W1C bits as well. Counters saturate at all
ones, and a write clears a counter whatever its data and strobes. Write bits outside the fields as zero; what they
read is not defined.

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
       (``qd_fatal_e``). Cause 7 (``FATAL_CONFIG``) is a PARAM from a peer of the same role or another version, and
       it stays until the next link reset
   * - 0x00C
     - ``REPLAY_TIMEOUT``
     - RW
     - 15:0 replay timer in cycles, reset 256. Set it above the round trip of a flit and its ack. Below that, timer
       replays come before the ack, and when four of them come before it they ask for a retrain. A round in which
       that happens before the link is active counts against ``RETRAIN_LIMIT``
   * - 0x010
     - ``RETRAIN_LIMIT``
     - RW
     - 3:0 failed retrains in a row that make a fatal error, reset 4
   * - 0x014
     - ``ARB_WEIGHT_PROTO``
     - RW
     - 3:0 coherent, 7:4 AXI, 11:8 stream, shares of the flit's half-slots (see Arbitration); reset 4, 2, 2
   * - 0x018
     - ``ARB_WEIGHT_COH``
     - RW
     - 3:0 REQ, 7:4 SNP, 11:8 RSP, 15:12 DAT, shares of the coherent messages; reset 2, 1, 2, 4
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
     - NAK bits of every half 0 whose last beat is sent while ``phy_link_up`` is high, the half 0 completed at the
       start of a link reset included
   * - 0x04C
     - ``CNT_NAK_RCVD``
     - RC
     - NAK bits of every received half 0 with a good CRC, stale ones included, except from a reset or a link reset
       until the next round starts
   * - 0x050
     - ``CNT_REPLAY``
     - RC
     - Replays started, also one that a link reset cancels or a retrain drops before its first half is sent, and each
       restart of a running replay. A NAK or SEQ_SYNC that ends a running replay with nothing left unacknowledged is
       not counted.
   * - 0x054
     - ``CNT_TIMER``
     - RC
     - Replay timer expiries
   * - 0x058
     - ``CNT_RETRAIN``
     - RC
     - Falls of ``phy_link_up`` in resynchronization, the active state, the low-power drain or low power, the fall
       that a wake causes included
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
     - 0 fatal link error, set by every link reset whose cause is not 0 (a configuration error, cause 7, sets no bit), 1
       link reset done, 2 retrain (as counted in ``CNT_RETRAIN``), 3 corrected replay-buffer error, 4 link up (the
       active state entered from resynchronization), 5 new low-power outcome in ``LP_STATUS``, 8 fault record written,
       9 fault record lost, 10 corrected tag error, 11 uncorrectable tag error, 12 range operation done, 13 damaged
       word not held (the damaged-word table was full)
   * - 0x084
     - ``IRQ_ENABLE``
     - RW
     - Same bits; ``irq`` is high while any enabled status bit is set. Reset 0
   * - 0x100
     - ``TAG_CTRL``
     - RW
     - 0 enable tag checking, 1 sync mode (0 is async). Reset 0. Change the mode only while no tagged request is
       in flight; a request takes the mode in force when it leaves the home's request queue
   * - 0x104
     - ``TAG_PROT_BASE``
     - RW
     - 31:0 byte address bits 47:16 of the first protected byte. Reset 0
   * - 0x108
     - ``TAG_PROT_LIMIT``
     - RW
     - 31:0 byte address bits 47:16 of the first byte after the protected range. Reset 0
   * - 0x10C
     - ``TAG_CARVE_BASE``
     - RW
     - 31:0 byte address bits 47:16 of the tag carve-out. Reset 0. Change the three range registers only while tag
       checking is off and the tag cache holds no valid line (after ``ROP_FLUSH_INVALIDATE`` of the whole range)
   * - 0x110
     - ``TAG_RANGE_BASE``
     - RW
     - 31:0 byte address bits 47:16 of the first byte of a range operation. Reset 0
   * - 0x114
     - ``TAG_RANGE_LIMIT``
     - RW
     - 31:0 byte address bits 47:16 of the first byte after the range. Reset 0
   * - 0x118
     - ``TAG_RANGE_CMD``
     - WO
     - 1:0 write 1 (``ROP_FLUSH``) to write back every dirty tag line of the range and keep it clean, 2
       (``ROP_INVALIDATE``) to drop every tag line of the range, dirty ones without a write-back, 3
       (``ROP_FLUSH_INVALIDATE``) to write back and drop. Ignored while busy. Reads as zero
   * - 0x11C
     - ``TAG_RANGE_STATUS``
     - RO
     - 0 busy, 1 done (set when an operation ends, cleared by the next command), 12:8 words in the damaged-word
       table when the last operation ended (0 to 16). An operation ends when every write-back it made, every
       write-back that was waiting when it started, and every write-back that entered the tag cache's write-back
       buffer before its walk was done (an eviction by a request already in the tag path included), has had its
       ``tl_wrsp``
   * - 0x120
     - ``FAULT_COUNT``
     - RO
     - 6:0 records held in the fault ring, 0 to 64
   * - 0x124
     - ``FAULT_OVERFLOW``
     - RC
     - Fault records lost because the ring was full
   * - 0x128
     - ``FAULT_ADDR_LO``
     - RO
     - Oldest record: 31:6 line address bits 31:6, 3:0 mismatching or damaged granules. Zero when the ring is empty
   * - 0x12C
     - ``FAULT_ADDR_HI``
     - RO
     - Oldest record: 15:0 line address bits 47:32
   * - 0x130
     - ``FAULT_INFO``
     - RO
     - Oldest record: 7:0 request identifier, 11:8 pointer tag, 27:12 the line's allocation tags as read, 31:28 request
       opcode
   * - 0x134
     - ``FAULT_INFO2``
     - RO
     - Oldest record: 1:0 tag op, 2 sync mode, 3 uncorrectable, 4 record of the tag cache, 5 only the set of the tag
       line is known, 6 not held because the damaged-word table was full, 15:8 damaged words (see Damaged tags)
   * - 0x138
     - ``FAULT_POP``
     - WO
     - Any write removes the oldest record. Ignored when the ring is empty, also in the cycle in which a record
       arrives
   * - 0x140
     - ``CNT_TAG_MISM``
     - RC
     - Tag mismatches, both modes
   * - 0x144
     - ``CNT_TAG_CORR``
     - RC
     - Operations of the tag cache that corrected single-bit errors in what they read, one per operation
   * - 0x148
     - ``CNT_TAG_UNCORR``
     - RC
     - Operations of the tag cache that found double errors in what they read, one per operation, clean and dirty
       lines alike
   * - 0x14C
     - ``CNT_TAG_BADOP``
     - RC
     - Requests whose tag op does not fit their opcode
   * - 0x150
     - ``CNT_TL_READ``
     - RC
     - Tag-line reads issued
   * - 0x154
     - ``CNT_TL_WRITE``
     - RC
     - Tag-line writes issued
   * - 0x158
     - ``TAG_DAMAGED``
     - RO
     - 4:0 words held in the damaged-word table (0 to 16)

Fault ring
~~~~~~~~~~

The home keeps the last tag faults in a ring of 64 records. A record is written for every request that mismatches, in
either mode, for every request that meets a damaged tag, and for every operation of the tag cache that finds a double
error in a dirty tag line (see Damaged tags). A request writes at most one record. Records enter in the order the
faults are found, which is free across lines and also within a line. A checked read whose tag line is being fetched
finds its fault when the fetch returns, after the records of later requests to its line that did not wait (see Tag
order). A record of the tag cache enters at least six cycles after its operation, and later when other reports of
the tag cache wait ahead of it, so its order against the records of requests that meet the same damage is free. Up
to three records enter in one cycle, in this order: the tag checker's two lanes, then the tag cache. The tag cache
never drops a record on its way to the ring. It holds new lookups and range operation steps while its report queue
fills, so a burst of double errors slows tag checks instead of losing records.

The oldest record is read through ``FAULT_ADDR_LO``, ``FAULT_ADDR_HI``, ``FAULT_INFO`` and ``FAULT_INFO2`` and removed
by a write to ``FAULT_POP``. When the ring is full a new record is dropped and counted in ``FAULT_OVERFLOW``, and
interrupt bit 9 is set. Records that arrive in the cycle of a ``FAULT_POP`` write find the ring as it was before the
pop:

.. list-table:: Records in the cycle of a ``FAULT_POP`` write
   :header-rows: 1

   * - Ring before the cycle
     - Outcome
   * - Empty
     - The pop is ignored and every arriving record is kept, so ``FAULT_COUNT`` reads the number of records that
       arrived
   * - Full
     - Every arriving record is dropped and counted, and the pop removes the oldest record, so the ring holds 63
   * - n records, n between 1 and 63
     - The first 64 - n arriving records are kept, in the order above, the others are dropped, and the pop removes the
       oldest record

The allocation tags of a request's record are the four tags of the line as the tag cache held them, with the nibble of
a damaged granule zero. The tag registers and the fault ring exist at the host too, where they have no effect and the
ring stays empty.

The C header ``sw/qd_regs.h`` gives the same map for software.
