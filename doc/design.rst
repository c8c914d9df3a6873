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
     - The units and the wiring between them, with no logic of its own
   * - ``qd_reset``
     - Reset synchronizer, strap capture and the units' reset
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
     - PHY framing, sideband, parameter exchange, resynchronization with the ack hold (``qd_lsm_round``), retrain,
       lane degrade, low-power entry, drain and wake (``qd_lsm_lp``), link reset
   * - ``qd_tagx``
     - Home tag check, 64-entry same-line hazard tracker, read data hold, checker-made completions, fault records
   * - ``qd_tagc``
     - 64 KB tag cache and the tag-line port
   * - ``qd_flt``
     - APB4 registers, error counters, interrupt, tag registers and the fault ring

The primitives in ``rtl/prim`` are the FIFOs (``qd_fifo``, ``qd_fifo_2w``), the RAM-backed receive queue
(``qd_rqueue``), the RAM wrappers (``qd_ram_1p``, ``qd_ram_1p_copy``, ``qd_ram_1r1w``, ``qd_ram_1r1w_copy``), the
SECDED encoder and decoder and the reset synchronizer. The RAM wrappers use flops up to 4,096 bits and tile ASAP7
``fakeram7`` (one-port) or ``fakeregfile`` (1R1W) macros above that. ``rtl/models`` holds the project's own simulation
models of those macros.

A read of ``qd_ram_1p`` (``en`` high, ``we`` low) shows the word at ``rdata`` from the next cycle and holds it until
the next read. A write (``en`` and ``we`` high) and an idle cycle leave ``rdata`` unchanged. ``addr`` must be below
``DEPTH``.

The 1R1W wrapper with copied pins (``qd_ram_1r1w_copy``) drives every macro address, enable and write-data pin
of an array of more than four macros from copy registers that no logic reads, so that no register fans out to a
whole array. A smaller array is built by ``qd_ram_1r1w``. Its ports are those of ``qd_ram_1r1w`` and three more:

.. list-table::
   :header-rows: 1

   * - Port
     - Use
   * - ``rst_n``
     - Resets the enable copies
   * - ``ren_next``
     - A read may follow in the next cycle. Every read at ``ren`` must have been announced here in the cycle
       before, and an announced read need not happen.
   * - ``raddr_next``
     - The address of the announced read, which the read at ``raddr`` must match

Each group of up to 16 macros of a row gets its own copy of the read and write addresses and enables, and each
group of up to 16 rows its own copy of the write data. The copies carry the ``keep`` attribute, so synthesis does
not join them. The write is registered and reaches the macros a cycle late, and a read of the same word in that
cycle is answered from the wrapper's own register of the write. The macros read at every announced read, and when
they read without a read at the port, the wrapper holds its last answer in a register. The read latency, the old
contents returned by a read beside a write to the same word, and the hold of read data until the next read are
therefore those of ``qd_ram_1r1w``, and the bound checker asserts that every read was announced. The receive queue
(``qd_rqueue``) announces a read of each bank at the bank's next head whenever entries may be in the RAM. It
decides its reads from the room of its six-entry output stage before the pop, so the announced address, like the
read itself, does not depend on the pop.

The receive queue takes a pair of writes each cycle (``in_valid``, ``in_data``) into the rows behind its committed
entries, or behind the last pair when ``in_commit`` commits that pair in the same cycle. A write goes into the
output stage only when the RAM holds nothing and nothing is on its way from it, and otherwise into the RAM. In the
next cycle ``in_commit`` either commits the pair, which sets its valid flags, write pointer and count, or drops it,
and the rows are used again. The stage shows a committed entry at once, gated by ``in_commit``, and the RAM rows of
a pair can be read in the cycle of their commit. The queue therefore plans its stage, counts and reads for both
outcomes of the commit as well as for each pop, and the commit and the pop only select. A write that finds no free
row is dropped, and ``overflow`` is raised only when its pair commits. A flush drops the pair too. The tag checker's
read-data queue ties ``in_commit`` high, which makes every write final a cycle later and gives the queue the
behaviour of a plain FIFO.

The one-port wrapper with copied pins (``qd_ram_1p_copy``) does the same for ``fakeram7`` arrays. Its ports are
those of ``qd_ram_1p`` with ``rst_n``, ``ren_next`` and ``raddr_next`` added, used as above. Each group of up to 16
macros of a row gets its own copy of the enable, write enable and address. An announced read takes the macros in the
next cycle, and a write waits in the wrapper's own register until the first cycle for which no read was announced,
which is the next cycle at the earliest. A read of the word that a waiting write is to fill is answered from that
register. The wrapper holds one waiting write, so a second write must not arrive while the first still waits, and
the bound checker asserts this beside the announcement of every read. The read latency and the hold of read data
until the next read are those of ``qd_ram_1p``. The replay buffer uses this wrapper, and the tag checker's payload
RAMs use the 1R1W one.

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
     - CRC stage 2. The decode finishes, and the first two messages of each class are registered for writing
   * - r3
     - ``qd_rply``, ``qd_rxup``, receive queues
     - CRC result of half 1. The accept decision is registered in the unpacker, and the first two messages of each
       class are written into free rows
   * - r4
     - ``qd_rxup``, receive queues
     - The registered accept commits the first two messages and returns the flit's credits. The committed entries
       show at the queue heads, and the next two messages are written
   * - r5
     - Receive queues, ``qd_cport``
     - The next two messages commit, and the first message is at the port

Packer
------

The packer builds each flit in one of two frames. In every advancing cycle it takes from all sources at once: each
source whose lane 0 has credit, room in its class and space in the frame is taken, with its lane 1 when that fits
too, and the taken heads are written into the frame at the next entries of their source. The sources are popped and
the credit unit is debited from registers in the next cycle (see Packer interfaces). A frame holds up to four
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

The plan lays out a frame in a fixed order: the continued data slots of a straddled line, then the full-slot messages
by source (coherent requests, each partial write followed by its mask slot, then snoops, then AXI requests), then the
half-slot messages paired two a slot by source (coherent responses, coherent data, AXI responses, AXI data, stream
data), then the data slots of every announced line in the order of their headers. The upper half of a mask slot is
left empty, so that the layout uses exactly the space the take counted. The payload of a take is written into the
frame in the cycle after the take, when the source shows the taken entries as its two oldest (see Packer interfaces).
The write enables of the heads and masks are decoded in that cycle from a registered copy of the take, the registered
compares of each entry with the frame's count before the take and the registered frame, so nothing stands between the
take and a register. Each of these registers drives at most 64 data pins. The place of each line among the frame's
four line entries is staged at the take, and the line is written there in the payload cycle. The plan of that cycle
already counts the line and reads its key through.

The take is fitted in every cycle into the open frame and into a new frame that starts with the data slots the open
frame leaves over. The new frame is fitted twice, once empty and once behind those slots, and whether the open frame
is over a flit chooses between the two. The flit phase and the grant choose between the open frame and a new frame at
the end, and the advance and the flush only gate the result. A source takes what it asks for when that fits behind the
sum of what every source ahead of it in the arbitration order asks for. A source whose head cannot fit even alone is
left out of that sum, and it holds back the later sources of its own protocol, so that they cannot spend its
protocol's turn. Whether a head fits alone is judged against the frame's size before the last take, which is known
early, and only the final compare uses the exact size. The new frame is fitted as if the open frame held something,
because a lone take of the idle fast path does not use the sums, and whether the open frame is empty only chooses the
lone requests at the end. The sum of the requests bounds what is taken, so the take is one adder tree deep. Each
source works out its request for each of the three places that the registered pop can give its heads, and for each
outcome of the credit flags, so the pop and the flags only select. The sum of the requests ahead of a source is kept
in carry-save form together with the open frame's size, and the fit of a head is one carry chain from that sum and the
room less the head's own cost. The size is kept in four terms: the running size with the take of the first pair of
sources, and the takes of the other three pairs. Each pair's term is prepared for all nine takes that the pair can
make and registered with a copy of the take, which selects one in the next cycle. The data slots that the open frame
leaves over take its size less a flit, rounded up to even. The open frame's counts, its room for one and two more
entries of each source, whether it announces a line and whether it holds anything are kept in the same way, as their
values before the last take and a copy of that take.

A plan cycle with a grant closes the open frame and sends it. A plan cycle without a grant, during a replay or while
the link is not active, leaves the open frame open, so it keeps taking until it holds four entries of each source or
runs out of room, and the first flit after a replay or a retrain leaves as full as the queues allow. When the frame is
empty, the plan cycle takes only the lane 0 of the first requester in arbitration order and sends it at once (the idle
fast path). Its head is placed in slot 0, a mask in slot 1 and a line in the four slots after them, so the message
reaches half 0 two cycles after the plan cycle. At x16 that half is built in the payload cycle, so the lone message is
read straight from the source into it. At x8 the half is built a cycle later, from the frame entries written in the
payload cycle. A message that arrives in the other cycle is taken into the open frame and planned in the next cycle. A
granted plan cycle with nothing to send and credit returns owed produces a payload flit with no slots.

Arbitration is weighted round robin in three groups: the protocols (coherent, AXI and stream) with
``ARB_WEIGHT_PROTO``, the coherent channels with ``ARB_WEIGHT_COH``, and the three AXI channels with a weight of 1
each. Every member of a group keeps a balance. A protocol's balance counts half-slots and is lowered by the cost of
everything it takes, masks and lines included, and a channel's balance counts messages. Members with a positive
balance come first, in the order of the group's rotating pointer, and the others follow in the same order. When no
requesting member of a group has a positive balance, every balance grows by its weight (16 half-slots a unit for a
protocol), up to that amount, and the pointer moves on. A protocol's balance is floored at -16 half-slots and a
channel's at -32 messages. A source is ordered by its protocol first and by its channel within the protocol. A
weight of 0 counts as 1.

The take is charged a cycle later from registers. Its cost is formed in that cycle from a registered copy of the take
and the registered costs of one and two heads, which are known before the take. The order and the hold below are taken
from the registered balances, so the balances stay off the take path. A member can therefore overdraw its balance by
one take, and the overdraft is charged. The floor of -16 half-slots is what bounds the wait of a protocol at weight 1:
it has weight left again after two refills at most.

A protocol that has spent its balance must get only the room that the protocols with weight left cannot use in the
flit. A frame gets two takes, the first in the plan cycle that opens it and the second in the cycle after. While a
protocol with weight left asks for a line, a spent protocol is left out of the first take, because the line of the
other may only fit in the second take. In the second take, and in every take while the plan is not granted, it fits
behind the protocols with weight left as any later source does. The hold keeps a spent protocol of small messages
from filling the half-slots that the lines of the others leave in the first take, which would take its share well
above its weight. Small messages are not held, because their classes fill at two a take
and the protocols with weight left leave room in both takes. The idle fast path is never held.

No source starves. A protocol that has spent its balance has a positive balance again after at most two refills,
and no refill happens while it requests with a positive balance, because the refill waits for every requesting
member to spend. Within a protocol, the first requester in the order keeps its place until it sends in the same
way, and its head fits in a new frame.

The packer counts, per frame and pool, the messages it has debited and not yet sent. A retrain can leave such
messages in the frames while the credit unit loads the peer's CRD_INIT, which counts their entries as free, so the
load takes them off. The debit of a take leaves in ``pk_crd_debit`` in the next cycle and is added to its frame's
count in that cycle. ``pk_crd_held`` shows the two frames' counts and the debit in ``pk_crd_debit``. The frames'
next counts are registered plus each debit that a pool can take, and ``pk_crd_debit`` selects among them, so the
take reaches none of these counts. A frame that is sent in the cycle the debit arrives drops it with the rest of
its count, because those messages leave in it. A take that the idle fast path sends in its own cycle is already
gone, so it is added neither to a frame count nor to ``pk_crd_held``.

Packer interfaces
~~~~~~~~~~~~~~~~~

The packer and the units around it meet in registers, so that no unit's late logic runs into another unit. Every
source (the four coherent transmit queues of ``qd_cport``, the three AXI transmit queues of ``qd_axib`` and the stream
transmit queue of ``qd_strm``) shows the packer the fit fields of its four oldest entries and the payload of its two
oldest, all from flops, and the packer pops it and debits the credit unit from its own registers.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driven by
     - Meaning
   * - ``src_pk_valid[s][3:0]``
     - Source flops, or a valid gate after them for read data at the home
     - Bit ``k`` is set when the ``k``-th oldest entry not yet popped is present and may be sent, before
       ``pk_src_pop`` is applied
   * - ``src_pk_fit[s][3:0]``
     - Source flops
     - The fit fields of those four entries (``qd_txfit_t``: whether it carries a line, and whether a mask slot
       follows it)
   * - ``src_pk_msg[s][1:0]``
     - Source flops
     - The payload of the two oldest entries not yet popped, before ``pk_src_pop`` is applied
   * - ``pk_src_pop[s][1:0]``
     - A packer register, with no logic after it
     - The lanes of source ``s`` that the packer took in the previous cycle (lane 1 only with lane 0)
   * - ``pk_crd_debit[p]``
     - A packer register
     - Credits of pool ``p`` spent by the previous cycle's take
   * - ``crd_pk_avail[p][3:0]``
     - Credit unit registers, selected by ``pk_crd_debit``
     - Bit ``k`` is set when pool ``p`` holds at least ``k + 1`` credits after every debit up to the previous cycle's
   * - ``pk_crd_held[p]``
     - Packer registers, selected by ``pk_crd_debit``
     - Messages of pool ``p`` debited and not yet sent, the debit in ``pk_crd_debit`` included

A source shows its state as it stood before the packer's previous take. The packer keeps that take in its own pop
register and selects each source's two heads among the four entries by it: after a pop of ``n`` lanes the heads are
entries ``n`` and ``n + 1``. Only the fit fields travel on the take's loop, and the pop reaches a few dozen select
inputs in the packer, never the payload. In the same cycle the source applies ``pk_src_pop`` to its pointers and to the
next state of its fit and payload flops, so a message pushed into a source is shown in the next cycle and no source is
masked for a cycle after a take.

The payload moves a cycle after its take. The entries taken in one cycle are the source's two oldest entries in the
next, because the pop has not yet been applied there, so the packer writes lane ``k`` of a take from
``src_pk_msg[s][k]`` of the next cycle under a registered copy of the take, with no select by the pop. A lone message
of the idle fast path is laid out in slot 0 straight from ``src_pk_msg`` in the cycle after its take, which is the
cycle its half is built in. No pop, take or debit flop drives more than about 64 select or enable inputs; the packer
keeps copies instead.

The credit unit stores the count before the previous cycle's debit and the flags for every value of that debit, and
``pk_crd_debit`` selects among them. The packer takes at most two messages of a pool in a cycle, so it reads only the
flags of one and two credits. A CRD_INIT load replaces the stored count with the advertised entries less
``pk_crd_held``. The loaded value is the same for every value of ``pk_crd_debit`` in the load cycle, so a debit that
arrives in that cycle is taken off once, through ``pk_crd_held``, and never again through the count. The take that
the packer makes in the load cycle arrives in ``pk_crd_debit`` a cycle later and is taken off the loaded count.

A source that is flushed by a link reset ignores a pop that arrives after its flush. The packer takes nothing in a
flush cycle, and the pop and debit of a take made in the cycle before a flush still leave in the flush cycle. A take
whose payload cycle is a flush cycle of the packer is discarded with its frame.

Transmit queue
~~~~~~~~~~~~~~

Every source builds its transmit queues from ``qd_txq``. The queue holds its entries in flops and keeps three views
of them in flops of their own, as they stand before the packer's registered pop: the valid bits and fit fields of the
four oldest entries, and the payload of the two oldest. Those flops drive ``out_fit`` and ``out_data`` with no logic
after them, and ``out_valid`` through the gate of a late refusal only, and the source drives its packer ports from
them. A source may convert the
payload on its way out (``dat_txmsg``, for example), because the payload is not on the take's loop.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Meaning
   * - ``WIDTH``
     - Bits of an entry's payload
   * - ``FIT_W``
     - Bits of an entry's fit fields, ``$bits(qd_txfit_t)`` at every source
   * - ``DEPTH``
     - Entries, at least 4. Payload and fit fields together hold at most 4,096 bits.
   * - ``IN_LANES``
     - Lanes the source pushes, 1 or 2. The queue is ready while it holds at most ``DEPTH - IN_LANES`` entries.
   * - ``PATCH_W``
     - Low payload bits that a late patch overwrites, 0 for a queue without patches
   * - ``LATE_CHECK``
     - 1 for a queue whose entries can wait for a late pass flag. At 0 the queue has no wait flops, and its source
       must tie ``in_check`` to 0 and ``late_pass`` to 1. The queue's bound checker asserts that ``in_check`` stays
       0 (``a_plain_no_check``).

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``in_valid[1:0]``, ``in_ready``
     - In, out
     - Push of up to two entries, lane 1 only with lane 0. ``in_ready`` comes from a flop.
   * - ``in_data[1:0]``, ``in_fit[1:0]``
     - In
     - The payload of each pushed entry and its fit fields, which the source computes from what it pushes
   * - ``in_refuse[1:0]``
     - In
     - The entry is pushed but never shown
   * - ``in_check[1:0]``
     - In
     - The pushed entry waits for its lane's pass flag in the next cycle
   * - ``late_refuse[1:0]``
     - In
     - From a source register: refuses the lane pushed in the previous cycle
   * - ``late_pass[1:0]``
     - In
     - The late pass flag of each lane. An entry pushed in the previous cycle with its check set is refused when the
       flag is low, and other entries ignore it.
   * - ``late_patch_valid[1:0]``, ``late_patch[1:0]``
     - In
     - From source registers: overwrite the low ``PATCH_W`` bits of the lane pushed in the previous cycle
   * - ``out_valid[3:0]``, ``out_fit[3:0]``
     - Out
     - Bit ``k`` is set when the ``k``-th oldest entry is held and not refused, before ``out_pop``. The fit fields
       of the same entries.
   * - ``out_data[1:0]``
     - Out
     - The payload of the two oldest entries, before ``out_pop``
   * - ``out_pop[1:0]``
     - In
     - The packer's registered take of the previous cycle, lane 1 only with lane 0
   * - ``count``
     - Out
     - Entries held before ``out_pop``, refused ones included
   * - ``flush``
     - In
     - Empties the queue

In each cycle the queue removes the entries popped and then, when the entry behind them is refused, that entry too,
so a pop of ``n`` lanes removes ``n`` or ``n + 1`` entries. The packer looks at entries ``n`` and ``n + 1`` after a pop
of ``n``, and it cannot take behind a refused entry there, because lane 0 is not shown, so a refused entry is dropped
in the first cycle in which it is the packer's head. It holds a queue entry for a cycle or two and is never popped.
A pop may take only entries that were shown in the cycle before its take.

The pop reaches only a select of four one-hot leave bits, one set prepared for each pop from the views. The leave and
the head selects decoded from it and from the registered count drive the wide selects of the next fit and payload
views. Those selects choose among the views, the entries read at places 2 to 6 behind the head through a one-hot
read pointer, and the pushed lanes. A pushed entry therefore reaches the views in the next cycle when fewer than
four entries are held, and a message pushed into an empty queue can be taken in the cycle after its push.
``in_data`` reaches the entry flops through nothing but the lane select of the registered write pointer, with the
push as the enable. It reaches the head payload flops through two selects, which the registered count and the leave
decide, so at a source whose pushed payload is late both paths are about as long.

A late refusal clears the valid bit of its entry through a gate after the view flops, in the cycle after the push,
which is the first cycle in which the entry is shown, and the entry is dropped like one refused at its push. The
entry is refused when ``late_refuse`` is set, or when it was pushed with ``in_check`` set and ``late_pass`` is low.
The queue registers ``in_check`` beside the views' late marks, so each view has its own wait flop per lane. The
pass flags arrive late in the cycle, so each one meets only these wait flops in its first gate, and that gate is
ANDed last with the rest of the view's valid, which is built from flops alone. The rest carries the ``keep``
attribute, because without it synthesis merges the pass flags into the flop terms. Only the coherent port's data
queue sets ``LATE_CHECK``. The other queues are built without the wait flops and the kept net. A late patch is stored beside its entry and applied to the payload views,
so nothing stands in front of the entry's write.
In the cycle after its push an entry's ``out_data`` does not yet carry its patch. The packer reads the payload of a
take only in the next cycle, so it always reads the patched payload.

A flush empties the queue and sets ``in_ready``. A push in the flush cycle is dropped, and a pop in the cycle after
the flush is ignored, because the entries it took went with the flush. The bound checkers ``qd_txq_chk`` and
``qd_txq_order_chk`` assert these rules and compare every view with a model of the queue built from its ports.
``qd_txq_chk`` also asserts that each wait flop equals its late mark ANDed with the registered check.

Unpacker
--------

The unpacker decodes half 0 as it arrives and half 1 in the next cycle, gathers the data slots into order, and builds
the message lists, line lanes and encoding checks in the cycle after. Header classes carry their first two messages
in cycle r3 and the next two in r4, and line classes carry the pending line and the first new line in r3 and the
next two new lines in r4. A line is carried only when its four data slots are in. A data slot before its own line's
header is a slot with no announced line. The continuation of a straddled line must take exactly the first slots of
the next accepted payload flit. After an encoding error nothing of that flit is committed, and the link reset that
follows flushes the unpacker.

The replay unit's decision, the link state machine's flush and the slot decode end in registers of the unpacker, and
no receive queue waits for them. Every decoded flit writes its first pair of each class in r3, whatever the
decision, into rows that the queue's registered count shows free. The decision is registered in r3, and in r4 the
registered accept commits that pair. An accepted flit writes its second pair in r4, and it commits in r5. A queue
shows a written entry from the cycle of its commit, so the commit costs no cycle of receive latency. A queue takes at
most one pair a cycle, and a pair that is not committed is written over by the next one. The unpacker's outputs to
the queues are listed below.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``up_rx_valid``
     - Lanes of each pool written in this cycle, from flops
   * - ``up_rx_ent``
     - Entries of those lanes, selected after flops by the registered accept of the flit's first cycle
   * - ``up_rx_commit``
     - Lanes of each pool written in the last cycle that commit now, from flops. A commit always takes the whole pair.
   * - ``up_crd_ret_valid``, ``up_crd_ret``
     - The accepted flit's credit returns in r4, from flops
   * - ``up_lsm_bad_encoding``
     - An accepted flit broke an encoding rule, in r4 from a flop

A flush, link reset or retrain in r4 does not stop the commits of a flit that was accepted in r3, so its second
pair still commits in r5. A flit whose CRC fails, or that is a duplicate, leaves its pair written but never
committed, and its credits are not returned. The trackers of the coherent port count an entry at its commit, from
fields of the written entry that they keep for a cycle. The coherent port's link reset window covers the cycle of
the pulse and the one after, which are the last cycles in which an accepted flit commits. An entry that commits in
the cycle after the pulse shows in that cycle, so at the home it joins the flags of old requests and lines in that
cycle as well as the old counts.

A receive queue's free count (``free``) gives the rows left free after this cycle's commit, so that a credit
snapshot in that cycle does not advertise them. The home's trackers, which count the commits of the cycle as
arrivals, add them back.

Replay unit
-----------

The replay unit owns the flit phase. It offers the packer a plan cycle every second cycle at x16, with a grant while
the link is active and the replay buffer has room for one more flit, counting granted flits in flight. A granted flit
is always stored and sent, if need be as part of a replay that started meanwhile.

The replay buffer is one one-port RAM of 128 rows of 16 words of 64 bits with 8 SECDED check bits each. A new flit's
halves are written in cycle s3. A replay reads the RAM two cycles ahead, and the corrected data is registered, so the
transmit choice in cycle s3 is a three-way multiplexer of registers. Because the RAM has one port, a replay cannot
use the flit slot right after a granted one and starts one flit later.

The RAM sits in the one-port wrapper with copied pins. The replay unit announces each replay read a cycle ahead, from
the next state of its flit phase, slots and send position. At x8 the cycle after an advance has no advance, so the
macros read there too and the wrapper keeps the port's read data. A new half reaches the macros a cycle after s3. When
a replay starts two slots after a granted flit, its first read meets the write of that flit's half 1, so the write
waits until the replay's reads end, and a replay of that flit takes half 1 from the waiting write. A half with an
uncorrectable error is sent as all ones, so the peer sees a reserved stream code or invalid slot kinds and never
accepts it, and the link resets.


The receive side accepts a flit when both halves' CRCs are good, it is a payload flit and its sequence number is the
next expected one. A good duplicate is dropped without a NAK. A bad CRC or a sequence gap opens an error episode: the
next transmitted flit carries the NAK, and the episode stays open until the expected flit arrives. Ack and NAK are
taken only from flits whose half 0 is good. The replay timer counts clock cycles without ack progress while flits are
unacknowledged. Four replays without ack progress ask the link state machine for a retrain. A SEQ_SYNC frees the flits
before the peer's next expected number and replays the rest.

A link reset (``lsm_rp_flush``) stops the transmitter at a flit boundary. A flit whose half 0 has gone to the CRC
stage, new or replayed, is completed with its own half 1, and the flits after it are idle. The receive side judges
nothing while the flush is high. It accepts no flit, counts no CRC error, reports no reserved stream code, takes no ack
or NAK and owes no NAK. A die reset with its link up therefore ignores the halves it receives until its retrain gives
them a flit boundary.

Coherent ports
--------------

The host side keeps a table of 256 outstanding requests, set when a request is taken at ``rq_req`` and cleared when
its completion is delivered. On a link reset it completes every request that has no completion in a receive queue,
two a cycle, picking one even and one odd identifier from the table. It tracks snoops delivered at ``rq_snp`` and
discards their answers after a link reset. The home side pairs each write request with its line from the line queue,
two requests a cycle, keeps a stale bit per request identifier for requests in flight at the memory controller
across a link reset, and tracks the 64 snoop identifiers to answer the open ones after a link reset.

Completions and read data from the tag checker reach the response and data transmit queues through no more than a
select after the pins, and each one is pushed in the cycle it is taken. Its stale bit is looked up by identifier
beside the queue's write and registered. In the next cycle, which is the first in which the queue can show the
entry, the queue refuses a stale entry and, in the data queue, a read line whose registered pass flag from the tag
checker refuses it. The refusal gates the entry's valid toward the packer, and the refused entry is dropped when it
reaches the queue head. The home drives the data queue's ``late_refuse`` from its take and stale flops, and
``mc_rdat_pass`` goes straight to ``late_pass``. In the home role every line pushed into the data queue is a read
line, so ``in_check`` is set on both lanes. The host's own lines do not wait for the pass flag.
In the same cycle the data queue writes the tag checker's zero flag, status and tags into the
low bits of each line pushed in the cycle before, and a set zero flag clears the line's data as the queue reads it
into its head payload flops. The packer reads a line's payload a cycle after its take, so the line it sends always
carries them. A read line is done at the memory controller only once it passes, because a
refused line is sent again later from the tag checker's buffer, and its identifier stays in flight or stale until
then. The transmit latency of completions and read data is unchanged.

The port closes its own request port in low power. While ``lsm_cp_closed`` is high it holds ``rq_req_ready`` and
``mc_snp_ready`` low and hides ``rq_req_valid`` and ``mc_snp_valid`` from the host and home sides, so nothing is
taken. The freed and free receive entries of each coherent pool (``cp_crd_free``, ``cp_crd_avail``), the overflow
flag and the idle flag leave flops. The idle flag is high when no request or snoop of the die waits for its answer,
the four transmit queues are empty, every coherent pool of the role is at its full size and no coherent output port
shows a message. The home's request pair toward the tag checker (``mc_req_valid``, ``mc_req``) is not registered,
because the receive latency at the home is counted to ``mc_req``.

AXI bridge
----------

``qd_axib`` holds the subordinate bridge (``qd_axib_rd`` for AR and R, ``qd_axib_wr`` for AW, W and B, each with a
burst table ``qd_axib_tab``), the manager bridge (``qd_axib_mgr``) and the AXI queues. ``qd_axib_pkg`` holds the
beat arithmetic that all three share. Every burst is walked in runs: a run is the beats of one burst that go into one
line request (the beats in one line, or up to 64 bytes of FIXED beats), and one function gives, from the current
address, size, burst type, wrap window and beats left, the length of the run, its shape and stop, and the address
after it. The attributes are held beside the walk and copied into every line request. Only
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
       a line buffer, by address or, for FIXED, into the beat's packed position. The beat that ends a run pushes the
       line request with itself merged in and the end marker set
   * - Link to R
     - The A_DAT queue head looks up the head burst of its ID and loads a run register with its one or two beats.
       R beats leave the run register one a cycle, and the next message loads in the cycle of the last beat
   * - Link to B
     - The A_RSP queue head looks up the head burst of its ID and counts the response. The last one pushes the B
       queue
   * - Link to ``m_axi``
     - The A_REQ queue head passes a decode stage, where a write's stop is found from its end marker. The decoded
       request then loads the AR register, or the AW register and the W beat generator together with the A_WD queue
       head. The generator sends one W beat a cycle and takes the next write in the cycle of its last beat
   * - ``m_axi`` to link
     - B is pushed into the A_RSP transmit queue at its handshake. An R beat that opens a pair is written into a
       per-ID half-line RAM (64 x 256 bits) and into a register, and a per-ID flag records the open pair. The beat
       that closes the pair, or a last beat with no open pair, pushes the message. A closing beat whose ID matches
       the register is pushed at once, otherwise the first beat is read from the RAM and pushed a cycle later

Per-ID order is kept by two burst tables of 64 entries, one for reads and one for writes, both built from
``qd_axib_tab``. An entry holds the burst's ID and a wait count, the number of older open bursts of the same ID when
it was taken. The entry with wait 0 is the head of its ID. A response compares its ID against all 64 entries to find
that head, which selects the entry one-hot, and every entry's next run is computed ahead of that selection. Whether
the response is taken at all is decided from a per-ID flag, set while the head of the ID is a supported burst, so
the pop of the receive queue does not wait for the compare. No list is walked, and bursts of other IDs never wait.

The entry index is reserved at the address handshake and the entry is filled in the next cycle from a per-ID count
of open bursts, so nothing on the way to the wait count starts at the port. Freeing an entry lowers the wait counts
of the other entries of its ID, and the per-ID count, one cycle late, so the next burst of the ID becomes its head
two cycles after the free, and a response that finds no head in between waits for it. The late decrement makes the
fill depend on where the free falls:

.. list-table:: Free and fill of the same ID
   :header-rows: 1

   * - Free of the head, relative to the fill
     - Wait count of the new entry
   * - Two or more cycles before
     - The per-ID count, which already excludes the freed burst
   * - One cycle before
     - The per-ID count less one, because the late decrement passes the new entry by
   * - In the same cycle or later
     - The per-ID count, and the late decrement then lowers the new entry with the others

A freed entry is reserved again at the earliest in the cycle after the free, so no new burst waits on a freed
entry. ``dv/unit/axib`` checks these cases against a model of the table at every offset between the free and the
handshake.

The table also keeps the open count that closes the address channel at 64. A write burst is open until its B is
queued, which is the free of its entry. A read burst leaves the table when its last run is loaded into the run
register, but stays open until the first beat of that run is taken, so a stalled ``s_axi_rready`` keeps it counted.
A read entry keeps the walk state of its next run and the beats of that run not yet answered, because a run's data
comes in messages of two beats. The length of the next run is copied into a register every cycle, so the choice of
a message and the free of the entry start from flops. An entry whose walk state moved in the last cycle therefore
waits one cycle before it takes a message, which costs a cycle only after a run of one beat. A write entry counts the line requests sent and answered, has
a flag set by the walker once the last W beat is taken, and keeps the largest response.

An unsupported burst, and an exclusive write that makes more than one line request, gets an entry with its local
flag set and sends nothing. The entry also keeps the answer, SLVERR or OKAY. When it reaches the head of its ID, an
error run (SLVERR, all remaining beats) is made for it, a read by the R side and a write by the B side once the
walker has taken its W beats. The same error runs answer every open burst after a link reset, once the receive queue
of that side is empty. From the link reset, AR stays closed until the read table has no open burst, and AW until the
write table has none. The two sides reopen apart, so a master that feeds an old write's W beats from a new read
makes progress. The walker and splitter send nothing for the old bursts, so no stale response can arrive.

The manager counts its outstanding reads and writes. After a link reset it flushes its A_REQ and A_WD receive queues,
finishes the transactions it holds, drops their responses and issues nothing new until both counts reach zero.

While ``lsm_ax_closed`` is high the bridge holds ``s_axi_awready`` and ``s_axi_arready`` low and hides AW and AR
from its subordinate side. W beats of bursts already taken keep flowing, so a drain can finish. The freed and free
entries of the four AXI pools, the overflow flag and the idle flag leave flops. The idle flag is high when neither
burst table has an open burst, the three transmit queues are empty, every AXI pool holds its 128 entries free and
no AXI output (``s_axi_bvalid``, ``s_axi_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``) is
high.

Stream unit
-----------

``qd_strm`` turns every input beat into one ``MK_S_DAT`` message in a four-entry transmit queue in the handshake
cycle. The receive queue holds 256 lines, and its head drives ``st_out`` directly. The unit remembers whether the
last beat pushed into the receive queue ended a packet. When a link reset leaves a packet open, the first beat pushed
after it carries a cut flag, and the output sends the abort beat in front of that beat. If the queue runs empty
before any beat follows, the abort beat is sent at once. Because the mark travels in the queue, every cut packet is
ended, however many link resets come while the output is stalled. The unit follows the beats committed into the
queue, and it judges whether a link reset left a packet open a cycle after the reset, because an accepted flit's
last beats commit in that cycle. A beat written while a committed beat takes the mark does not carry it again, and an
abort taken for an older cut at the queue head leaves a newer pending cut in place for the beat written in the same
cycle. On the input side, a link reset in the middle of a packet sets a flag that drops the input beats up to the
packet's last beat.

While ``lsm_st_closed`` is high the unit holds ``st_in_ready`` low and takes no beat. Its freed and free receive
entries leave flops, and so does its idle flag (``st_lsm_idle``), which is high when the transmit queue and the
receive queue are empty and ``st_out_valid`` is low.

Link layer
----------

The link states, the resynchronization round, retrain and link reset are described in the Link states
specification, and the replay, ack and resynchronization rules in the Link replay specification. Both were checked
against the Murphi models in ``dv/model``, which ``make model`` runs.

``qd_lsm_phy`` sends and receives halves only while the link is up on a known flit boundary, that is, after a rise
of ``phy_link_up`` since reset. A link that is already up when ``rst_n`` is released has no known boundary, and the
peer may still be waiting for the half 1 of a flit that the reset cut. The die therefore sends and receives nothing
until its link has fallen and risen again, which the retrain it asks for after parameter exchange brings. Until then
only the x8 cadence of ``lsm_tx_adv``, the status in ``LINK_STATUS`` and that retrain request follow
``phy_link_up``.

``CNT_NAK_SENT`` is counted where a half leaves the die. ``qd_lsm_phy`` raises an event for the NAK bit of every
half 0 whose last beat it hands to the PHY while ``phy_link_up`` is high, and ``qd_lsm`` registers it for
``qd_flt``. The replay unit places the owed NAK in the next half 0 that leaves its last stage, also in the first
cycle of a link reset's flush, whose flit is still completed. A NAK placed in a half that the PHY then drops, while
the link is down or as it falls, is not counted.

``qd_lsm`` forms the quiet flag of low power and the flag of a request waiting at a closed port from the ports
below, and it joins the overflow flags of the port units with its own credit overflow. Every flag from another
unit leaves a flop there, except the tag checker's request valid flags, which are a gate after its slot flops.

.. list-table:: Low-power and overflow ports of ``qd_lsm``
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``cp_lsm_idle``, ``ax_lsm_idle``, ``st_lsm_idle``
     - In
     - Registered idle flags of the coherent port, the AXI bridge and the stream unit
   * - ``rp_lsm_acked``
     - In
     - Every flit in the replay buffer is acknowledged
   * - ``crd_lsm_ret_pending``
     - In
     - The credit unit owes returns to the peer (the packer's ``crd_pk_ret_pending``)
   * - ``tx_lsm_req_valid``
     - In
     - The tag checker's ``mc_req_valid``
   * - ``cp_lsm_overflow``, ``ax_lsm_overflow``, ``st_lsm_overflow``
     - In
     - Registered receive queue overflow flags, fatal like a credit overflow
   * - ``rq_req_valid``, ``mc_snp_valid``, ``s_axi_awvalid``, ``s_axi_arvalid``, ``st_in_valid``
     - In
     - Request pins. The coherent pin of the die's role, or any of the others, is a request waiting at a port
   * - ``lsm_cp_closed``
     - Out
     - Registered. High in the drain and in low power, and the port units close their request ports with it

The die is quiet when the three idle flags and ``rp_lsm_acked`` are high, ``crd_lsm_ret_pending`` is low and the
tag checker shows no request. The idle flags leave
their units a register after the receive queues' counts, and a committed flit can reach those counts a cycle after
the receive sequence number moves, so the drain pairs its quiet flag with the sequence number of two cycles
earlier (Link states specification, Low power).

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

The port units register the entries they free in a cycle and the free entries of each pool before these reach the
credit unit (``cp_crd_free``, ``cp_crd_avail`` from ``qd_cport``, ``ax_crd_*`` from ``qd_axib`` and ``st_crd_*``
from ``qd_strm``, each pool wired from the unit that holds its queue). Both take the same cycle, so at the CRD_INIT
snapshot the free count leaves out exactly the entries freed in the cycle before, which the snapshot puts in the
owed returns. An entry pushed in the cycle before the snapshot would be advertised as free. No push comes then,
because a die takes the snapshot only after the peer's DRAINED of the round, and the peer sends it only once this
die has acknowledged every flit that the peer sent. The flag of owed returns (``crd_pk_ret_pending``) is registered from the next
owed counts, so it equals them with no cycle of delay.

The packer's debit arrives from its register in the cycle after the take, and the credit unit applies it in that
cycle, so the take never reaches the credit adder. The stored count does not include that pending debit yet. The
count is also stored less one and less two, and flags of one to six credits are stored beside it, so the pending
debit only selects the next count and the four flags shown to the packer (``crd_pk_avail``). The flags show the
count net of every debit, so no message is sent without credit and the packer never overdraws a pool, even when it
takes from a pool in consecutive cycles. A CRD_INIT load replaces the stored count with the advertised entries less
the packer's held count, which includes the pending debit, so that debit is taken off once. Credits are conserved,
because every debit reaches the stored count once, through the adder or through the load.

The entries freed at the ports are registered before they are added to the owed returns, so the owed counts start
from flops and a freed entry is offered a cycle later. The pending flag also shows the registered frees.

Every flit the packer plans after a grant from the replay unit is sequenced and stored, even when the link leaves
the active state in the meantime, so the credit returns in its header are part of the replay that completes before
DRAINED. Messages that the packer has debited but not yet planned are taken off the next credit load (see Packer).

Reset unit
----------

``qd_reset`` holds the reset synchronizer and the strap register, and gives every other unit its reset and role.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``clk``
     - In
     - Clock
   * - ``rst_n``
     - In
     - Reset of the adapter, asynchronous, active low
   * - ``role_home``
     - In
     - Strap, 1 for the home
   * - ``rst_n_unit``
     - Out
     - Reset of every other unit, active low
   * - ``role``
     - Out
     - Registered strap, ``ROLE_HOST`` while in reset

``rst_n`` clears both synchronizer stages at once, and the synchronized reset rises at the second rising edge of
``clk`` after ``rst_n`` rises. At the third edge the strap register takes ``role_home`` and the units' reset is
released, so the other units see their first edge out of reset at the fourth, with the role already fixed. The
units' reset is the synchronized reset joined by a gate with the strap register's done flag, so it asserts together
with the synchronized reset as soon as ``rst_n`` falls.

Reset of one die
----------------

``rst_n`` resets the whole adapter. The die that stays up sees a PARAM with ``peer_seen`` clear after
initialization and performs a link reset: it completes its own outstanding requests with ``ST_ERR``, answers its open
snoops with ``ST_UNKNOWN``, discards its transmit queues, replay buffer and reassembly state, and initializes again.
Requests it has already received still go to its memory controller, and their completions are discarded.

Register block
--------------

``qd_flt`` decodes APB4 in the access phase and answers without wait states. A flag set at the first edge out of
reset opens the port. ``apb_pready`` is ``apb_psel`` gated by that flag, one gate from the pin, so it is low in
reset and at that first edge. The access decode takes the same flag, so a register write, a write-one-to-clear, a
counter clear or a ``FAULT_POP`` happens only in the cycle in which the access completes. With the reset
synchronizer and the strap cycle of ``qd_reset``, the first access completes at the fifth rising edge after
``rst_n`` rises. ``qd_flt_tag`` holds the tag registers, their counters and the fault ring (``qd_flt_ring``) and
takes its writes from the same decode.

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
   * - Open AXI bursts at the subordinate
     - 64 reads, 64 writes
   * - Outstanding ``m_axi`` transactions
     - 256 reads, 256 writes

Rules for the tag units
-----------------------

The following rules bind the tag checker and the tag cache, and their tests must cover each:

- Every request that is held or waiting in the tag checker holds a hazard-tracker entry, plain requests included. A
  later request to the same line never passes it.
- A read frees its entry once ``mc_req`` has taken it and, for a check or fetch, once its lookup has been accepted by
  the tag cache or has its result, whichever comes first. A request that makes no memory access frees its entry when
  its completion is queued.
- A write with check or store, and a ``REQ_WR_TAGS`` store, hold their entries until their lookup results arrive.
- Every lookup carries a ticket from a pool of 128 that the tag checker keeps apart from the tracker entries. A
  ticket is reused only after its result has arrived.
- The tag cache accepts a check or fetch when it parks the lookup on the miss buffer of its line with the nibbles it
  found valid recorded. From then on it answers the lookup from those nibbles and the raw fill, never from the merged
  line. A lookup answered without waiting is accepted by its result. A store, and a lookup parked for a resource,
  is never accepted early.
- The tag checker sends the tag cache at most one lookup of any one 64-byte line that is neither accepted nor
  answered. Accepted lookups of a line and a later lookup of it can be in the cache together, and lookups of
  different lines of one tag line can be too. The cache answers each at its own place in the order.
- A tag line with a fill outstanding stays in its way, and is neither evicted, flushed nor written back, until the
  fill has returned and merged.
- The tag line of address A is at carve-out base + ((A - protected base) >> 11) x 64, and the carve-out lies outside
  the protected range.
- A reset of the home adapter cancels the tag-line reads outstanding at the tag-line memory, so that old read data
  never fills a new miss.

Tag path
--------

On the home die ``qd_tagx`` sits between the memory-controller side of ``qd_cport`` and the ``mc_req``, ``mc_cmp``
and ``mc_rdat`` ports; the snoop channels bypass it. ``qd_tagc`` serves its lookups and owns the tag-line port.
``qd_flt`` holds the tag registers and the fault ring. All three are reset by ``rst_n`` only and never by a link
reset. At the host, the checker passes nothing, because the host's memory-controller side is idle, and the tag
cache stays empty.

.. list-table:: Interfaces of the tag path
   :header-rows: 1

   * - Signals
     - From, to
     - Meaning
   * - ``cp_tx_req_valid[1:0]``, ``tx_cp_req_ready``, ``cp_tx_req[1:0]``
     - ``qd_cport``, ``qd_tagx``
     - Requests in the home's order, the two-lane handshake of the ports
   * - ``tx_cp_cmp_valid[1:0]``, ``cp_tx_cmp_ready``, ``tx_cp_cmp[1:0]``
     - ``qd_tagx``, ``qd_cport``
     - Completions, from the memory controller or made by the checker
   * - ``tx_cp_rdat_valid[1:0]``, ``cp_tx_rdat_ready``, ``tx_cp_rdat[1:0]``
     - ``qd_tagx``, ``qd_cport``
     - Read data with its tag result applied
   * - ``tx_tc_look_valid[1:0]``, ``tc_tx_look_ready``, ``tx_tc_look[1:0]``
     - ``qd_tagx``, ``qd_tagc``
     - Lookups (``qd_tlook_t``), two a cycle with the two-lane handshake. A store lookup carries its tags in
       ``stag`` and its granules in ``gmask``
   * - ``tc_tx_acc_valid[1:0]``, ``tc_tx_acc[1:0]``
     - ``qd_tagc``, ``qd_tagx``
     - Acceptance of a check or fetch that waits for a tag-line fill, by ticket, lane 0 first, always taken. At most
       one a lookup, and none for a lookup whose result leaves without waiting
   * - ``tc_tx_done_valid[1:0]``, ``tc_tx_done[1:0]``
     - ``qd_tagc``, ``qd_tagx``
     - One result (``qd_tdone_t``) for every lookup, by ticket, in any order across lines, always taken. ``atag``
       holds the line's four tags as ordered at the lookup and ``uncorr`` its damaged granules. A store's result
       means that every later lookup sees the store
   * - ``flt_tag_cfg``
     - ``qd_flt``, both
     - ``qd_tag_cfg_t`` from ``TAG_CTRL`` and the range registers
   * - ``flt_tc_rop_valid``, ``flt_tc_rop``, ``tc_flt_rop_busy``
     - ``qd_flt``, ``qd_tagc``
     - Range operation start pulse (``qd_tag_rop_t``), sent only while not busy
   * - ``tx_flt_fault_valid[1:0]``, ``tx_flt_fault[1:0]``
     - ``qd_tagx``, ``qd_flt``
     - Fault records (``qd_fault_t``), lane 0 first, always taken
   * - ``tx_flt_evt``, ``tc_flt_evt``
     - ``qd_tagx``, ``qd_tagc``, ``qd_flt``
     - Counter and interrupt events (``qd_tx_evt_t``, ``qd_tc_evt_t``). The tag cache's events also carry its fault
       records, one a cycle, and the number of words in the damaged-word table

The types are in ``rtl/pkg/qd_tag_pkg.sv``. A lookup names its tag line by number, (line address - protected base)
>> 5, and the 64-byte line inside it by ``chunk``, so the tag cache adds the carve-out base only when it builds a
tag-line address.

Tag checker
~~~~~~~~~~~

``qd_tagx`` takes up to two requests a cycle from ``qd_cport`` and gives every one a hazard-tracker entry in the cycle
it is taken. The tracker has 64 entries in two banks of 32, even and odd entry numbers. Lane 0 is written into one
bank and lane 1 into the other, and the bank that lane 0 takes alternates whenever a single request arrives. The free
row of each bank is chosen a cycle ahead from the entries that are neither held nor being allocated, so an entry freed
in a cycle can be allocated again two cycles later. Each bank is searched both with and without the row it offers, and
the take selects one result, so the request valid from ``qd_cport`` does not feed the search. The request ready is
registered and is high only while each bank has such a free row, so a full tracker stops the home's request queue and
nothing is dropped. The line address, identifier and lookup fields of an entry are flops. The fields that ``mc_req``
needs (opcode, identifier, line address, byte mask and line) are written into a 1R1W RAM per bank, so the held write
data stays out of flops. A bank's RAM takes ten macros, so it is the 1R1W wrapper with copied pins.

Same-line order is kept by a chain per line. Each entry carries a tail flag and a predecessor number. A new request
compares its line address with the tail entries only, 64 compares a lane, and lane 1 also compares with lane 0. A hit
makes the new entry wait on that predecessor and takes the tail flag from it. The compares read flops and the request
as it leaves ``qd_cport``, so they fit the cycle and no RAM is searched. When an entry is freed, its number is
registered and broadcast, and its successor stops waiting in the next cycle, which keeps the predecessor select off
the paths that free an entry. A tail that is freed in the cycle in which a new request matches it does not hold that
request. This case is found from the tail's own duty flags and from the entries that the memory slots and the
completion picks of that cycle name, not from the vector of freed entries, which comes too late. An entry that is not
waiting is the head of its line, and only a head may look up its tags, go to ``mc_req`` or complete. Requests to
different lines never wait on each other.

.. list-table:: Entry contents at allocation
   :header-rows: 1

   * - Request
     - Lookup
     - Memory access
     - Completion made by the checker
   * - Plain request (tag checking off, outside the protected range, tag op none or one that does not fit)
     - no
     - yes
     - no
   * - ``REQ_WR_TAGS`` that performs no store
     - no
     - no
     - ``ST_OK``
   * - Read with check or fetch
     - yes
     - yes, once the lookup has been sent
     - no
   * - ``REQ_WR_LINE`` with check or store
     - yes
     - yes, once the lookup result allows it
     - ``ST_TAG_MISM`` or ``ST_TAG_ERR`` in place of the access
   * - ``REQ_WR_TAGS`` with store
     - yes
     - no
     - ``ST_OK`` or ``ST_TAG_ERR``

An entry is freed in the cycle in which its last duty ends. For a read that is the later of the ``mc_req``
transfer and, with a tag op, the acceptance or result of its lookup. For a checked write or a store it is the later
of the lookup result and the ``mc_req`` transfer or the queued completion. A checked read therefore reaches the
memory controller before its tag result, and a later request to its line goes ahead as soon as the tag cache has
fixed the read's place in the lookup order, which takes a few cycles even when the tag line has to be fetched.

Every lookup takes a ticket when it is picked. The 128 tickets are kept in a free vector, and the lowest and the
highest free ticket are chosen a cycle ahead for the picks of the two banks, so a bank's lookup is picked only while
two tickets are free. The two offered tickets are left out of the next choice whether or not they are taken, and a
taken ticket leaves the free vector a cycle later, so the late take never reaches the vector. A ticket table of 128
flop rows holds the identifier, the entry and a bound flag of each ticket. A row is filled from the pick register a
cycle after the pick, before the lookup can reach the tag cache. The flag is cleared when the lookup of a read is
accepted or answered, so an acceptance or result reaches the entry only while the entry still belongs to the lookup.
The ticket returns to the pool with its result.

The fields that the compare and the fault record need (line address, opcode, tag op, pointer tag, granules, check,
fetch and mode) are written by identifier when a tagged request is taken, so nothing about a read stays in its entry
once the entry is freed. They are kept in four 1R1W RAMs of 256 rows: each bank writes its own pair, and each result
lane reads one RAM of each pair, checks both, and the entry's bank picks one outcome. The write is registered and
reaches the RAMs a cycle after the take, long before the lookup can return. A requester does not reuse an identifier
before its completion has been taken, so a row holds its request until the result has been compared.

Pipeline
^^^^^^^^

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t0
     - Request taken, class and range decoded, chain compare, entry and payload RAM written, ``CNT_TAG_BADOP``
       event
   * - t1
     - Heads picked for lookup (one even, one odd entry, round robin) into the pick registers, with their line
       address and tag fields. The ``mc_req`` pick register of each bank reads the payload RAM
   * - t2
     - Request valid at ``mc_req`` from the RAM output. Tag-line number computed from the pick registers and the
       lookup register loaded
   * - t3
     - Lookup valid at the tag cache
   * - ta
     - Acceptance taken from the tag cache and registered
   * - ta + 1
     - Ticket table read, a read's entry marked as accepted
   * - tn
     - Lookup result taken from the tag cache and registered. Either lane may carry a result alone
   * - tn + 1
     - Ticket table read, ticket freed, a read's entry marked as answered, fields read by identifier, a write's
       entry decoded
   * - tn + 2
     - Result compared, a write's entry updated, read result stored by identifier, fault record and mismatch event
       registered

Each bank has one output slot at ``mc_req``, the read port of its RAM. A slot is reloaded only when it is empty or
``mc_req`` takes it, so the payload stays stable while it waits. A read is picked for a slot only while the read data
buffer has a line for it (see Read data). The slots hold different lines, so their lane order
is free.

The pick for a slot is registered, because the payload RAM must know its read a cycle ahead. Each bank searches its
heads for the next cycle both with and without the registered pick, and the slot's load only selects one result, so
the late ``mc_req`` ready never reaches the search. A request taken without a wait and without a lookup is offered to
the pick register in the cycle it is taken when no older head asks, so the idle path adds two cycles between
``qd_cport`` and ``mc_req``. A registered read pick is loaded only while the read data buffer still has a line for it.
A checked read reaches its slot two cycles after its lookup has been picked, and a checked write or a store two cycles
after its result has been compared. The pick registers move into the lookup register whenever it is empty or taken,
and they are loaded whenever they are empty or move on, so a stalled tag cache holds at most four picked lookups. The
protected base is registered before the subtraction, so a change of ``PROT_BASE`` reaches the lookups a cycle later.


The lookup result holds the four tags of the line and its damaged granules. A touched granule (every granule for a
fetch, the ``gmask`` granules otherwise) that is damaged gives ``ST_TAG_ERR``. Otherwise a check compares the
pointer tag with the tag of every ``gmask`` granule. The mode is the one in force when the request was taken.

Read data
^^^^^^^^^

The read result of every identifier is kept in three tables of 256 entries: a known flag, a 2-bit status (OK,
mismatch, damaged) and the 16-bit tag returned by a fetch. A plain read is known when it is taken, and a checked read
when its result is compared. Read data from ``mc_rdat`` keeps its order. When nothing older waits, a line goes
straight on to ``qd_cport`` in its arrival cycle through a select, with no lookup in its way, so plain reads add no
cycle. Beside that write the checker looks up the line's known flag, status and tag by identifier, with the
updates of the same cycle, and registers them. In the next cycle it gives ``qd_cport`` these flops for each line
taken in the previous cycle:

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``tx_cp_rdat_pass``
     - The line may be sent. Lane 1 passes only behind a passing lane 0, so a refused line is never overtaken.
   * - ``tx_cp_rdat_status``
     - The status to send: the tag result when it failed, otherwise the status from ``mc_rdat``
   * - ``tx_cp_rdat_atag``
     - The tags returned by a fetch, zero for every other read
   * - ``tx_cp_rdat_zero``
     - The data is replaced with zero, because of a mismatch in sync mode or a damaged granule

``qd_cport`` applies them to the entries pushed in the previous cycle, and the pass flag gates the entry's valid
toward the packer in the cycle the entry is first shown, so no line is taken before its check allows and the flag
costs no cycle. A refused entry is dropped at the head of the DAT queue, and the line is sent again later from the
checker's buffer.

Every line taken from ``mc_rdat`` waits one cycle in a two-line skid register. A line that went straight on leaves
it when its registered pass flag is set. The lines that are held (refused, not taken by ``qd_cport``, or arrived
behind older lines) are offered again from the skid register when their result is already known, and otherwise
enter a 256-line queue in two 1R1W RAM banks of 128. The queue's oldest lines wait in a four-line head register, and
the first two of them leave when their results are known. The skid register keeps the pass decision away from the
queue's counters and from the write into ``qd_cport``. It also carries the known flag of each line, taken from the
table with the updates of the cycle of arrival applied, so the table is not indexed again from the skid register.
A refused line is therefore never known in the cycle after its arrival, and it is sent again at the earliest two
cycles after it was refused. The head register carries known flags in the same way, so no table lookup reaches the
queue's pops. It is refilled, up to two lines a cycle, only into the slots that were free at the start of the cycle,
so the ready of ``qd_cport`` does not reach the pops either. Lines that the skid register showed and could not send
move into the head register when nothing older waits, so they stay shown. A line sent from the skid or head
register always passes, and its status, tag and zero flag are looked up from its flops and registered in the same
way as for an arrival. The ``atag`` of ``mc_rdat`` is not used.

Every read reserves a line when it is loaded into its ``mc_req`` slot, and the line is released when its data
leaves for ``qd_cport`` and passes. The count of reserved lines is kept from loads and departures registered a cycle or two
late, so the late picks and readies stay off the sum, and a registered flag allows the slots to be loaded while the
count is at most 250. The six lines left over cover the loads of the three cycles that the count has not yet seen.
The queue can therefore always take what arrives, and ``mc_rdat`` is ready in every cycle out of reset. The queue is
as deep as the requester's 256 identifiers and as the macro rows allow (128 rows a bank). At 1.43 reads a cycle, 250
lines cover 174 cycles from the slot load to the departure, of which the slot and the late count take a few, which
leaves the 170 cycles of memory latency that the specification states.

Because read data keeps its order, a read whose lookup waits for a tag-line fill holds back the read data behind
it. All reads of a tag line get their results when its fill returns, so at the test latencies the queue then holds
the reads of about 50 cycles, about 72 lines, well inside the 256. The lookup of every read at ``mc_req`` has already
been sent, so the wait always ends.

Completions
^^^^^^^^^^^

Completions made by the checker (``REQ_WR_TAGS``, a suppressed sync-mode write and a write or store with a damaged
granule) are picked from the heads, two a cycle, into an 8-entry queue of ``RSP_CMP`` messages. This queue and
``mc_cmp`` are merged into the completion channel of ``qd_cport``. A waiting source keeps the channel until it is
taken, and otherwise the two alternate. ``mc_cmp`` adds no cycle when the checker has nothing to send.

Faults
^^^^^^

A mismatch (in either mode) or a damaged touched granule makes one fault record, registered in the cycle after the
compare, two a cycle on ``tx_flt_fault``. Records leave in the order of the results, so the record of a read that
waits for a tag-line fill can follow those of later requests to its line, whose results came first. The tag cache sends its own records in ``tc_flt_evt``, one a cycle, with the
tag line number, which ``qd_flt`` turns into a line address in a register stage. ``qd_flt`` writes the records into
the fault ring in lane order, the tag checker's two lanes first. The ring holds 64 records in four 1R1W banks of 16,
record n in bank n mod 4, so three records a cycle can be written. The oldest record is read continuously from its
bank and shown through the ``FAULT_*`` registers. A record that finds the ring full is counted in
``FAULT_OVERFLOW``. A pop of an empty ring is ignored, also in a cycle with new records. ``CNT_TAG_BADOP`` counts
requests that have checking on and lie in the protected range, and whose tag op does not fit their opcode.

Reset
^^^^^

``rst_n`` clears the tracker, the ticket pool, the result tables, the read data queue and its reservations, and the
completion queue. A link reset does not
reach the checker: the requests it holds finish, and ``qd_cport`` drops the completions and read data of requests
from before the link reset. A new request with the identifier of an old one is taken only after the old completion
has passed through the checker, so the result tables never hold two requests of one identifier.

Tag cache
~~~~~~~~~

``qd_tagc`` holds 1,024 tag lines of 512 bits in 128 sets of 8 ways. The set of a tag line is ``tline[6:0]`` and
its directory tag is ``tline[36:7]``. The sets are spread over four banks by ``tline[1:0]``, and each bank has its
own copy of the lookup pipeline, its own directory, mask and data arrays, and its own forwarding registers. Two
lookups a cycle go ahead when they fall in different banks, or when they name the same tag line, in which case they
share one pass through the pipeline. A lookup that does not finish in the pipeline waits in a table of 128
entries (``TAG_TICKETS``), indexed by ticket. A check or fetch that waits for its line's fill is accepted and later
answered from the fill, and a lookup that waits for a resource goes through the pipeline again. The cache takes
the role and, on the host, ignores range operations and holds the tag-line port idle.

Arrays
^^^^^^

Every bank keeps set 4s+b (b the bank) at row s of its directory and at rows 8s+w (w the way) of its mask and data
arrays. The arrays are 1R1W RAMs (``qd_ram_1r1w``), which tile ``fakeregfile_64x64``
macros. Every array word carries the check bits of ``qd_secded_enc`` for its own data width.

.. list-table:: Arrays of one bank
   :header-rows: 1

   * - Array
     - Rows
     - Row
     - Macros
   * - Directory
     - 32, one a set
     - Eight 37-bit entries, way w in bits 37w+36:37w: its 30-bit tag in the low bits and 7 check bits above it
     - Five ``fakeregfile_64x64`` side by side
   * - Mask
     - 256, one a line
     - Nibble-valid mask, bit n for nibble n, in bits 127:0. Mask word k (bits 16k+15:16k, the valid bits of data
       word k) has its 6 check bits in bits 128+6k+5:128+6k
     - Four rows of three ``fakeregfile_64x64``
   * - Data
     - 256, one a line
     - Eight SECDED words: data word k in bits 64k+63:64k, its eight check bits in bits 512+8k+7:512+8k
     - Four rows of nine ``fakeregfile_64x64``, kept as three RAMs of four, four and one macro columns

The line valid bits, dirty bits and the replacement state are flops, so ``rst_n`` empties the cache at once and
the RAMs need no reset.

The address, enable and write-data pins of every macro are driven by registers that only the macros read, and no
such register drives more than 16 macro pins. The check bits of the mask and data rows are the exception (see
below). Each register is loaded from the same next state as the pipeline register that it copies, and the pipeline's
own registers go on serving the compares, the forwarding and the replacement logic. The data rows are split into
three RAMs (bits 255:0, 511:256 and 575:512), so that an address register of a RAM four macros deep meets at most 16
macros. The registers carry the keep attribute, because synthesis joins equal registers otherwise. The RAM wrapper
decodes the macro row from the top two address bits, so the enables of the mask and data macros pass one gate after
their registers.

.. list-table:: Macro pin registers of one bank
   :header-rows: 1

   * - Registers
     - Loaded from
     - Macro pins
   * - ``dir_ren_t1``, ``dir_raddr_t1``
     - The dispatched operation, as ``busy_t1`` and the set of ``op_t1``
     - Read enable and address of the five directory macros
   * - ``dir_wen_q``, ``dir_waddr_q``, ``dir_wdata_q``
     - The repair of t3, or else the allocation of t2
     - Write enable, address and data of the five directory macros, one macro a data bit
   * - ``read_en_t3``, ``read_addr_t3`` of each data RAM and of the mask RAM
     - The way and set decided in t2
     - Read enable and address of 16, 16, 4 and 12 macros
   * - ``write_en_t5``, ``write_addr_t5`` of each data RAM and of the mask RAM
     - The row written by t4
     - Write enable and address of 16, 16, 4 and 12 macros
   * - ``data_wdata_t5``, ``mask_wdata_t5``
     - The merged rows of t4, without their check bits
     - Write data of the tag and valid bits, four macros a bit

Because the directory's write data come from registers, an allocation builds its directory row in t2, from the
entries as read with the allocations of t3 and t4 forwarded and the new entry in the way that a miss would take,
and the row is written in t3 as before. A repair is decoded and encoded in t3 and written in t4. A lookup right
behind a repair runs again, since the repair holds the write port in the cycle of that lookup's allocation, and
each of the three operations behind a repair skips its own repair of the same set.

The check bits of a written mask and data row are encoded in t5 from the row registers of the pipeline
(``row_data_t5``, ``row_mask_t5``), which hold the same row as the write-data registers, and they drive the
write-data pins of the check columns through the encoders, four macros a bit. They are not encoded in t4, because
there the encoders would follow the decode and the merge in the same cycle, which is too long for the clock.

Data word k of a line holds nibbles 16k to 16k+15, that is chunks 4k to 4k+3. Bit p of a row lies in bit p mod 64
of macro column p/64. Each macro array ``mem_q`` is marked public in the simulation model, so a C++ testbench can
flip its bits. Below the ``qd_tagc`` instance the macros are:

.. list-table:: Macros of bank b
   :header-rows: 1

   * - Array
     - Macro
     - Address of set s, way w
   * - Directory
     - ``g_bank[b].u_bank.u_dir.u_ram.g_macro.g_row[0].g_col[c].u_macro``
     - s/4
   * - Mask
     - ``g_bank[b].u_bank.u_rows.u_mask.g_macro.g_row[r/64].g_col[c].u_macro``
     - r mod 64, with r = 8(s/4) + w
   * - Data
     - ``g_bank[b].u_bank.u_rows.g_data[c/4].u_ram.g_macro.g_row[r/64].g_col[c mod 4].u_macro``
     - r mod 64, with r = 8(s/4) + w

Here b = s mod 4 and c is the macro column of the bit. For example, to flip bit i (0 to 29) of the tag of way w of
set s, you flip bit (37w+i) mod 64 of ``mem_q[s/4]`` in directory column (37w+i)/64 of bank s mod 4. For a check
bit j (0 to 6) the row bit is 37w+30+j. To flip valid bit n of the mask of way w, you flip bit n mod 64 of mask
column n/64 at address r mod 64, and mask check bit j of word k lies at row bit 128+6k+j, in column 2. To damage
data word k, you flip bits of data column k, and its check bits in column 8. Two flipped bits of one word make a
double error and one makes a single error.

Lookup pipeline
^^^^^^^^^^^^^^^

Lookups enter a two-lane input FIFO of eight entries. ``tc_tx_look_ready`` is high while the FIFO has room for two.
Each entry also carries a flag that is set when its tag line is that of the lookup queued just before it, so the
dispatcher reads from the FIFO whether its two oldest lookups share a line.
Every stage below is one cycle, and signals carry the stage as the suffix ``_t0`` to ``_t6``.

.. list-table:: Bank pipeline
   :header-rows: 1

   * - Stage
     - Work
   * - t0
     - Dispatch. Each bank takes at most one operation, and at most two lookups are dispatched in all
   * - t1
     - Directory read of the set. The ways of the set held by miss buffers are looked up
   * - t2
     - Tag compare with the allocations of t3 and t4 forwarded, hit or victim way, write-back entry taken
   * - t3
     - Directory write of an allocation, valid and replacement update of the decision of t2. Mask and data read of
       the hit or victim line
   * - t4
     - SECDED decode, forwarding of the rows written in t5 and t6, merge, and the outcome of every lookup. The
       line's miss buffer is looked up. Directory write of a repair
   * - t5
     - Check bits encoded, mask and data write. Dirty bits, miss buffer allocated, line copied into the write-back
       buffer, fill and walker outcomes
   * - t6
     - Written row held for forwarding. Lookups leave: results, acceptances and parks in the waiting table

The dispatcher chooses in this order: a fill, then lookups from the waiting table, then the two oldest lookups of
the input FIFO, then the range walker. A fill always finds its bank free, because nothing else outranks it. The
input FIFO is taken in order, so when the oldest lookup finds its bank taken, the other waits too. Two input lookups
in one bank with different tag lines take two cycles. Results leave in the cycle after t6, lane 0 first.

Each bank (``qd_tagc_bank``) holds the line state and the replacement trees, chooses the way and the action in t2,
and runs t1 to t3. Its directory (``qd_tagc_bank_dir``) holds the directory RAM and its pin registers, compares the
tags in t2, builds the row that an allocation writes, and repairs the entries found in error in t3. Its row pipeline
(``qd_tagc_bank_row``) runs the work of t4 to t6 on the row read in t3, and keeps the damaged-word table of the bank.
The mask and data RAMs and their pin registers are in ``qd_tagc_rows``.

The data read and its write are two stages apart, and a read of a row that is being written returns the old contents.
A later operation on the same row therefore takes the row from the registers of t5 or t6 instead of the array, the
younger of the two when both match. In the same way the tags allocated in t3 and t4, and the valid bit set or cleared
in t3, are forwarded to the compare in t2. The valid and dirty bits that t2 uses are read in t1, with the valid
update of t3 and the dirty write of t5 of that cycle applied, so no set number of t2 selects flops ahead of the way
choice. A lookup, a store included, thus costs one pass and one array cycle. The way chosen in t2 is registered both
as a number, which addresses the arrays in t3, and one-hot, which the forwarding into t2 and the valid update use, so
the way choice feeds no decoder on its way back into t2.

A way that an operation in t3, t4, t5 or t6 of its bank works on is pinned, and is never chosen as a victim or
acted on by the walker. Pinning keeps a line in place from its compare to the end of its write, so that a miss
buffer, a dirty bit or a copy into the write-back buffer made in t5 belongs to the line that was compared. The held
ways are looked up in t1, so a miss buffer allocated in the next cycle is covered by the pin of its lookup in t6.

Lookups
^^^^^^^

.. list-table:: Outcome of a lookup in t4
   :header-rows: 1

   * - Case
     - Outcome
   * - Check or fetch, every nibble of the chunk valid or damaged
     - Result with the chunk's tags, and ``uncorr`` set with zero tags for the damaged granules
   * - Check or fetch, a nibble of the chunk invalid
     - Waits on the miss buffer of the line, which is allocated if the line has none
   * - Check or fetch that misses
     - Allocates a way with an empty mask, then waits on a new miss buffer, with the granules that the damaged-word
       table holds recorded as damaged
   * - Store that hits
     - Nibbles of ``gmask`` written and made valid, line dirty, result. The stored granules leave the damaged-word
       table
   * - Store that misses
     - Allocates a way without a fill, with only the stored nibbles valid, line dirty, result

A store's result leaves after its row write, so every lookup dispatched after it takes the new row from the array
or the forwarding registers. At most two lookups are dispatched a cycle and the pipeline has a fixed length, so at
most two results come out a cycle and no result queue is needed.

Lookups of one chunk arrive in the home's order, and the checker sends a new lookup of a chunk only when the
older one has been accepted or has its result. A lookup that goes through the pipeline again therefore still finds
its chunk as it was when it arrived. What the cache must keep is the line as a whole: the forwarding, the pinning
and the merge on fill make sure that no store to another chunk of the same line is lost while a lookup waits.

A lookup that cannot finish is parked in the waiting table in t6, at the entry of its ticket, with one of the
reasons below. The two lanes of t6 are picked from the banks' outcomes in t5 and registered, and the table takes
both lanes in t5 as well. It decodes each ticket into two one-hot halves of 8 and 16 flags, so an entry finds its
park with one gate, and it decides in t5 which parks the fill of their cycle answers (see below).

.. list-table:: Waiting reasons
   :header-rows: 1

   * - Reason
     - Accepted
     - Leaves the table
   * - Check or fetch with a miss buffer for its line, found or new, and a nibble of its chunk invalid
     - yes
     - With its answer from the fill (see below), never through the pipeline
   * - Every miss buffer busy, or no victim because ways are held by miss buffers, or a dirty victim with the
       write-back buffer full
     - no
     - Runs again when a miss buffer or a write-back entry is freed. A free between the lookup's t1 and its park
       counts, so the lookup never waits for an event that has passed
   * - No victim because ways are pinned, the write-back turn is with another bank, or another bank took the only
       new miss buffer of the cycle
     - no
     - Runs again at once

Entries that may run again are picked, the lowest and the highest ready ticket, into a pair of registers that the
dispatcher reads. A register that the dispatcher takes is reloaded in the next cycle, so each register offers a
lookup every second cycle at most. The park fields that a run needs (store, tag line, chunk, granules and stored
tags) are kept in 1R1W RAMs, one for each park lane and pick register, and the pick registers are their read data.
The bank of every entry is also kept in flops and loaded into a register beside each pick, like the lane flag, so
the dispatcher chooses the banks from flops and takes only the park fields from the RAMs.

Acceptance
^^^^^^^^^^

A check or fetch that parks on a miss buffer is accepted. In the same t6 it records, at the entry of its ticket,
the nibbles of its chunk that were valid in its pass, their tags and the damaged flags of its granules, and
``tc_tx_acc_valid`` and ``tc_tx_acc`` carry its ticket to the checker in the cycle after t6. The two acceptance
lanes are filled from lane 0, like the results. A store is never accepted, because its result is its acceptance,
and neither is a lookup parked for a resource, which runs the pipeline again and is accepted or answered in a later
pass. A lookup whose result leaves without waiting gets no acceptance pulse.

Once a lookup is accepted its place in the order is fixed. It never goes through the pipeline again, because a
second pass could see a store that came after it. Its answer is built from what it recorded and the raw fill data,
never from the merged line: each granule of its chunk takes the recorded tag when the nibble was valid, and
otherwise the nibble of the tag line as it was read from the carve-out or copied from the write-back buffer. A
damaged granule answers ``uncorr`` set and a zero tag. The later lookups of the same chunk are answered from the
line as it is, where stored nibbles win at the merge. The raw fill holds no tag stored after the accepted lookup,
because the line stays in its way with its fill outstanding (see Miss buffers), so no write-back of it can reach
the carve-out before the fill has been read.

When a fill passes t5, every entry that waits on its miss buffer, and every lookup that parks on it in that cycle,
takes its answer into its own entry, so a fill never waits for the lookups it answers and the miss buffer is freed
at once. The banks give the fill a cycle ahead, and the table registers it and its miss buffer itself, so the
compare with every entry starts at flops. A lookup that parks on the fill's miss buffer in the same cycle has its
answer built a cycle ahead, from its lane of t5 and its chunk of the fill in t4, which reaches t5 in the cycle of
the park. The answered entries are picked two a cycle into a pair of answer registers, and their results leave in the
result lanes that t6 leaves free, so a result from the pipeline is never delayed. The wait for a lane is bounded
(see Bounded waits). Sequential checked reads miss once a tag line and leave nearly every lookup of the line waiting
on that miss, so answering them from the fill keeps the lookup rate.

Replacement
^^^^^^^^^^^

Each set keeps a 7-bit tree pseudo-LRU, updated in t3 for every hit and allocation. The victim is the first
invalid way that is neither pinned nor held by a miss buffer, else the way the tree points to if it may be taken,
else the lowest way that may be taken. A dirty victim needs a write-back entry. Only the bank that has the turn
may take one in t2, and only while two entries are free beyond those taken in t3 to t5, so at most one line enters
the write-back buffer a cycle and the turn can be computed from flops. When the bank may not take one, a clean way
is taken if there is one, and otherwise the lookup runs again. The turn moves on every cycle, but a bank that was
refused for want of it keeps it for up to 15 cycles. Without that hold a lookup that runs again every eight cycles
could keep step with the four-cycle rotation and be refused forever.

The new tree of a set is held in a register in t3 and written into the set's flops in t4. The tree that t2 uses is
read in t1 and the one that t3 updates is taken in t2, each with the updates of the operations ahead of it applied,
so the victim choice is the same as if the tree had been written in t3. The trees are not written straight from
t3, because the way and set of t3 would then drive all 32 trees of the bank, and a tree is not read by the set index
in t2 or t3, because that read is too slow.

Miss buffers
^^^^^^^^^^^^

Each of the 16 miss buffers holds one tag line and its set and way. A line with a miss buffer is held: it stays
in its way and is neither evicted, flushed nor written back until its fill has returned and merged. It is never a
victim, and the range walker waits for it. A miss buffer reads its tag line, unless the write-back buffer holds the
line, in which case it takes the line from the youngest entry for it once that entry is complete, or reads the
carve-out once that entry's write has had its response. Such a copy gives way to read data on the tag-line port, and
no new tag-line read is chosen while it waits. The fill data goes into the fill register and is dispatched in the
next cycle. The fill pass reads the row, keeps every valid nibble, takes the fill for every other nibble, writes the row with a full mask and answers the waiting lookups from the raw fill. A miss buffer is
freed when its fill has been merged. A lookup finds the miss buffer of its line in t4, and takes
the one that the operation ahead of it in the bank found or was given in t5, which the look-up in t4 could not
see. Only one miss buffer is allocated a cycle, by the lowest bank that needs one in t5.

Write-back buffer
^^^^^^^^^^^^^^^^^

The write-back buffer has four entries of one tag line with a nibble-valid mask. It is filled in order, written to
the carve-out in order and freed in order, one entry for each ``tl_wrsp``. A line enters it when a dirty line is
evicted or the range walker flushes a line. Nibbles of a word with a double error enter as invalid. An entry whose mask is full
is written at once, without a read. Any other entry is completed first: from the youngest older entry of the same
tag line when there is one, once that entry is complete, or from a read of the carve-out, after which its valid
nibbles are kept and the rest taken from the read. Because an older entry of the same line is always written
before a younger one, and a read of a line waits for every older entry of it, the cache never reads a tag line
while its own write of it waits for its response.

Tag-line requests come from the miss buffers, the write-back buffer's completion reads and its writes, one a cycle
through a request register. Writes go first, then completion reads, then miss buffer reads, lowest first. A FIFO
records the source of every read, and read data always goes to the oldest. The source enters the FIFO a cycle after
the request is chosen, so read data must come at least one cycle after its request is accepted.

Range walker
^^^^^^^^^^^^

The walker registers the command and turns it into tag line numbers over the next two cycles, from (base - protected
base) x 32 to (limit - protected base) x 32, each clamped at zero. The low halves are subtracted in the first cycle
and the high halves with the borrow in the second. It then steps through the sets in order and, inside a set, through
the valid ways (for a flush, the valid dirty ways) that it has not yet visited, choosing from the flops. A set with
nothing to visit takes one cycle. For every other way it dispatches one operation and waits for its outcome in t5.
The operation compares the way's tag with the range in t2. A line in the range that is pinned, held by a miss buffer,
or dirty without a write-back turn makes the walker try the way again. Otherwise an invalidate or flush-invalidate
clears its valid bit in t3, and in t5 a flush or flush-invalidate copies a dirty line into the write-back buffer and
every action clears the dirty bit. ``tc_flt_rop_busy`` stays high until the walk is done and every write-back it made
has had its response, and then ``range_done`` pulses. It is a flop of its own, set when the walker leaves idle and
cleared when it returns. The lines that are in the write-back buffer when the command is taken are marked as the
walk's own, so done also waits for them. Without that, a partial line evicted just before the command could still
wait for its completion read at done, and a reset or a new carve-out base at that point would lose or misplace it.
Every line that enters the write-back buffer from the cycle of the command until the walk has visited the last set is
marked too. This covers an eviction decided by a lookup that was already in the pipeline at the command, whose line
reaches the buffer up to five cycles later, and an eviction of a line of the range before the walk reaches its set.
Marking stops when the walk ends, so traffic cannot hold done back.

A store counts as reached when its result has left. A flush visits a set's ways with the dirty bits of the cycle in
which it samples the set, so every store whose result left by then is written back. A later store to a line already
visited leaves the line dirty.

SECDED
^^^^^^

The directory row of a set is checked in t2, beside the tag compare, and only the entries of valid ways that are not
forwarded from t3 or t4 count. An error does not change the decision of t2, which would lengthen its paths. Instead,
in t3 the operation (a lookup or a walker step) takes none of its actions, writes the corrected row and runs again.
An entry with a double error is dropped by clearing its valid bit, unless its way is pinned or held by a miss buffer,
in which case nothing is written and the operation runs again later. A dirty line dropped this way makes a fault
record with its set only. The two operations right behind read the row before the rewrite and find the same errors,
so an operation whose set was repaired by one of them just runs again, without a second rewrite, count or record.

In t4 the eight data words and the eight mask words of the row are decoded. A single-bit error is corrected, and the
row is written back, which scrubs it. A double error in data word k or mask word k of a line that the operation uses
(a lookup that hits, a fill, a flush copy, or a dirty victim) makes the 16 nibbles of the word invalid in
the written row, so the row is always written with a good code and never holds a damaged word. In a clean line that
is all, and the next lookup that needs the nibbles fetches them. In a dirty line the nibbles that were valid (all 16
for a mask word) also enter the damaged-word table. A lookup of the same pass sees them as damaged. The forwarded rows
of t5 and t6 are never decoded again, so each double error is found once.

Damaged-word table
^^^^^^^^^^^^^^^^^^

Each bank has its own part of the table (``qd_tagc_dmg``), four entries in flops, each holding a tag line, a word
number and a 16-bit mask of damaged granules. In t4 the table gives the damaged nibbles of the operation's tag line,
from its entries and from the update of the operation in t5, which is written at the end of that cycle. A lookup's
chunk counts as present when each of its nibbles is valid or damaged, and its result marks the damaged granules in
``uncorr`` with zero tags. A lookup that waits for a fill records its damaged granules as present, and a miss
records those that the table holds, so its answer from the raw fill keeps them.

The update of an operation is registered in t5 and written at the end of t5. Stored nibbles are cleared from every
entry of their tag line first, and an entry whose mask becomes zero is freed. New damaged words then join the entry
of the same word, or the lowest new word takes the lowest free entry. The table takes one new word a cycle, so that
the choice stays a priority encoder, and every other new word is not held and raises the table-full event, as a word
that finds no free entry does. The count of words held follows a cycle late. The table plans each update in t4,
against the entries as the update of t5 leaves them: which entries hold its tag lines, which of its words are new
and which free entry comes first. The new words depend on the decode of t4, so the lowest of them is picked in t5,
from their register. It compares the tag line of t3 with the entries in the same way, so neither t4 nor t5
compares a tag line. For an eviction the table is updated for the victim's tag line, and the stores of the
allocating lookup clear nibbles of its own tag line.

Every operation that finds a double error makes one report in t5: the tag line (or the set for a directory entry),
the damaged words, whether the line was dirty and whether any word was not held. The reports of the four banks enter
one report queue of 64 (``qd_tagc_rpt``), up to four a cycle. The oldest report leaves in ``tc_flt_evt`` in every
cycle in which the fault unit's ready is high, and the fault ring keeps it high. Every report counts in
``CNT_TAG_UNCORR``, and a report of a dirty line becomes a fault record.

While the queue holds more than 24 reports, no lookup or walker step is dispatched. The hold comes from a flop
loaded with the next count. The 40 entries above the hold level take one report from each operation that can
still make one: the lookups and walker steps in t1 to t5 (20), the four dispatched in the cycle that passes the
level, and the fill of each of the 16 miss buffers. Fills are never held, because the tag-line port takes read
data in every cycle, but no new miss buffer is allocated without a lookup. So the queue never overflows, however
long its reader waits, and a bound checker asserts it.

Stalls and bypasses
^^^^^^^^^^^^^^^^^^^

Nothing in a bank pipeline stalls. A lookup that meets a full resource, or follows a directory repair, leaves the
pipeline for the waiting table, and the input FIFO takes no new lookups while it lacks room for two. The dispatcher leaves out every lookup for one
cycle when an answer has waited eight cycles for a result lane (see Bounded waits). The bypasses are the row forwarding from t5
and t6 to t4, the tag and valid forwarding from t3 and t4 to t2, the dirty flops, which are written at the end of
t5 and read in t1 with that write applied, and a miss that takes its fill from the write-back buffer.

Bounded waits
^^^^^^^^^^^^^

No waiting lookup or write-back copy waits without a bound. The bounds below hold whatever the traffic, and the
unit testbench checks their worst cases.

.. list-table:: Bounds
   :header-rows: 1

   * - Wait
     - Bound
   * - Answer in an answer register, for a result lane
     - Leaves on ``tc_tx_done`` at most 15 cycles after it was loaded
   * - The k-th answer of a fill, with no other answers pending
     - On ``tc_tx_done`` at most 9 + 15 x ceil(k / 2) cycles after the fill's read data were taken at ``tl_rdata``
       (or after a copy took the fill register)
   * - Any answer from a fill
     - On ``tc_tx_done`` at most 1,000 cycles after the fill was merged
   * - Copy from the write-back buffer for a miss buffer
     - Takes the fill register after at most 20 more beats of ``tl_rdata``, in the first cycle without read data
       once the reads already chosen have returned

An answer register counts the cycles it waits. When one of them has waited eight cycles, the dispatcher sends no
lookup in the next cycle, so six cycles later t6 leaves both result lanes free and both registers leave. Answers are
picked in batches: the answered entries of one batch are picked, the lowest and the highest ticket at a time, before
any entry answered later, and a new batch is taken when the old one has been picked. Two batches hold at most the
128 tickets, so an answer waits for at most 64 pairs. A copy from the write-back buffer gives way to tag-line read
data, which cannot be held back, and the request register chooses no new read while a copy waits. At most 20 reads
can be outstanding, one for each other miss buffer and each write-back entry.

Reset
^^^^^

``rst_n`` clears every valid and dirty bit, the miss buffers, the write-back buffer, the waiting table, the input
FIFO, the walker, the damaged-word table and the report queue, so dirty tags are lost. Reads outstanding at the tag-line memory must be cancelled with it.

Model check
^^^^^^^^^^^

``dv/model/qd_tagc.m`` models one bank with one set of two ways, three tag lines of two chunks with two 1-bit
granules each, two miss buffers, a write-back buffer of one entry, and a tag-line memory that serves reads and
writes from two separate queues at any time. The stages t1 to t6 move together in one clock rule with the
forwarding, pinning, held ways and merge rules above, and ghost tags hold the last value stored to every granule.
The checker keeps at most two lookups outstanding and at most one of a chunk that the cache has not accepted, so a
check or fetch accepted on a miss buffer can be followed by a store and another lookup of its own granule. The model
checks that every check sees the last tag stored to its granule before it, that the newest tag of every granule can
be found in the cache, the write-back buffer, a write in flight or the carve-out whenever the pipeline is empty,
that a flush writes back every store that reached the cache, that a line with a fill outstanding is never evicted,
flushed or written back, that no miss buffer holds an invalid line, that no read passes a write of its own line, and
that no state is stuck with lookups waiting. ``make model`` runs ``dv/model/qd_tagc.sh`` in three configurations,
with these outcomes. The run times of this release are given in the README.

.. list-table:: Model runs
   :header-rows: 1

   * - Configuration
     - Outcome
     - States
   * - Four lookups, accepted lookups answered from the merged line, as before acceptance (``merged``)
     - Counterexample, as required
     - 22,197 explored
   * - Four lookups, accepted lookups answered from their recorded nibbles and the raw fill (``lookups``)
     - Pass
     - 4,619,097
   * - Two lookups with flushes and flush-invalidates, with the proof that every lookup can always get its result
       and every walk can end (``walk``)
     - Pass
     - 1,230,628

The counterexample is the case of the design review: a fetch misses and is accepted on a new miss buffer, a store
to the same granule hits the allocated line, the fill merges with the stored nibble winning, and the fetch is
answered with the stored tag instead of the older one from the carve-out. The script fails unless that assertion is
the one that fails. The unit testbench runs the same sequence (fetch_store_fetch_on_fill).

The model finds the miss buffer in t5 rather than in t4, answers waiting lookups as the fill passes t5 rather than
from answer registers, and it leaves out the second lane, the banks, SECDED, the waiting table's reasons and wake
window, the result lanes and their bound, the replacement tree (it keeps the last way used), the write-back turn,
write-back completion from an older entry, which needs two entries, plain invalidates, whose lost stores the ghost
would have to follow, and the tag-line address. The cache never looks at a tag value, so only one granule is stored
with both values and every other store writes zero. Lines, chunks and granules are symmetric, so a lost or stale tag
of any granule has a twin run in which the watched granule plays its part. A store writes one granule. The checker
sends a bounded number of lookups in all.

The writer had to decide when an accepted lookup's place in the order is taken. The model takes its expected tags
when it parks, which equals its arrival because the checker sends no other lookup of its chunk before the
acceptance, and it records the chunk's valid nibbles from the row of its own t4, with the writes of t5 and t6
forwarded. A lookup that parks in the cycle in which its fill passes t5 is answered by that fill, and a lookup
dispatched after the fill reads the merged row. The fill-held rule is checked as an assertion at every eviction,
flush and write-back rather than by a run without it, because without it a miss buffer would merge into a way that
another line has taken, which the design never allows.

The walker acts only on a way that is neither pinned nor held. Otherwise a walker operation behind a lookup that
has just allocated a line could drop that line before the lookup allocates its miss buffer in t5, and leave a miss
buffer on an invalid way.
