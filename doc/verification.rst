Quantock-D2D verification plan
==============================

The design is verified at two levels. Each unit with state that the top level reaches only rarely has a testbench of
its own in ``dv/unit``, and the two-die testbench in ``dv/top`` joins a host and a home instance through a PHY model
with bit flips, lane degrade, retrains and sideband delay, beside memory-controller, tag-line, AXI memory and stream
models. A transaction-level reference model, written from the interface specification, predicts every completion,
read line, tag result, fault record, AXI beat and response, far AXI transaction (address, length, size, burst type,
attributes and W beats) and stream byte, and zlib's CRC-32 checks every transmitted half. The AXI memory model has an
exclusive monitor that a test can tell to fail, and counter pages whose bytes count up at every read, so that a byte
read twice or a beat lost shows in the data. Bound checkers in ``dv/chk`` carry the assertions of the handshakes, queues and invariants, and
run in every test.

Only the reset goes in ``disable iff``. Any other condition that turns a property off, such as a flush, an error
flag, the role or the stop flag of a checker after a deliberate fault, is tested in the antecedent, where both
simulators read its sampled value, with ``$past`` where the property needs the value from an earlier edge. When it
runs a SystemVerilog testbench, the simulator evaluates ``disable iff`` on current values, as the standard requires.
Verilator, and the simulator's build of a C++ harness, use the values before the clock edge. A condition in
``disable iff`` that changes at the same edge as the values the property reads would therefore let a property fire
in one simulator alone. In ``fatal_credit_overflow``, for example, a clear resets the credit loop checker's flag of
the overflowed pool at the same edge as its counts, and ``a_crd_outstanding`` tests that flag in its antecedent.

Every test runs on a fixed seed and starts from random register and RAM contents. You run the whole plan with
``make test``. A test that fails because of a design fault that is not yet fixed stays in the lists and is named,
with its reason, as a known issue. Known issues are listed by test, never by folder. The top-level tests are listed
by name in ``dv/top/known_issues.txt``. In a unit folder every run of a testbench is a test of its own (such as
``seed1``, ``overflow`` or ``simulator``), and ``dv/known_issues.txt`` lists it as its folder, its name and the
reason, for example ``unit/tagxc simulator`` followed by the reason. Each run prints a ``RESULT`` line with its folder
and name. ``make test`` fails on any failed test that is not listed, and on a listed line that names no test its
folder ran. A listed test that passes is reported as removable, so that you can delete its line.

You can build the two-die testbench with the address and undefined-behaviour sanitizers with
``make -C dv/top test SANITIZE=1``, which builds into a folder of its own. The tests run several times slower.

Requirements and their tests
----------------------------

The table names the top-level tests of ``dv/top`` (``name:seed`` in its ``Makefile``) that cover each requirement.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requirement
     - Tests
   * - Every message delivered exactly once, in per-channel order, across replays and retrains
     - ``random_coherent``, ``errors``, ``errors_heavy``, ``errors_long``, ``retrain``, ``retrain_nested``,
       ``axi_mixed_errors``, ``axi_degrade``, ``take_retrain_x16``, ``take_retrain_x8``, ``rx_commit_window_x16``,
       ``rx_commit_window_x8``
   * - Every check or fetch sees the last tag stored to its granule
     - ``tag_random_sync``, ``tag_random_async``, ``tag_random_evict``, ``tag_fetch_then_store``,
       ``tag_range_ops``, ``tag_fill_held_line``, ``tag_shared_dram``, ``tag_range_writebacks``
   * - A store after a check or fetch of a read to the same line does not wait for its fill, and a later check sees
       the stored tag
     - ``tag_fetch_then_store``
   * - One memory controller serves the tag-line port and the memory-controller port in arrival order, in both modes,
       with no deadlock
     - ``tag_shared_dram``
   * - A range operation is done only after every write-back of its range has its response, also one started by a
       lookup already in the tag path
     - ``tag_range_writebacks``
   * - Credits are conserved
     - ``retrain_credits``, ``degrade_retrain_credits``, ``fatal_credit``, ``credit_edges``, ``crdinit_take``,
       ``rx_commit_window_x16``, ``rx_commit_window_x8``, and the credit checker in every test
   * - The corrupted flit holds the only ack for a full replay buffer
     - ``full_buffer_ack``, ``full_buffer_timer``
   * - A NAK arrives across sequence wrap
     - ``seq_wrap``
   * - Every replay is counted when a NAK against the die's newest flit is taken around the cycle in which a
       granted flit is stored
     - ``nak_at_grant``
   * - A NAK in the half 0 that a die completes as its link reset starts is counted
     - ``nak_count_link_reset_x16``, ``nak_count_link_reset_x8``
   * - A NAK placed in a half 0 that the PHY never carries, around a fall of ``phy_link_up``, is not counted
     - ``nak_count_link_fall_x16``, ``nak_count_link_fall_x8``
   * - A partial tag store hits a line whose fill and victim write-back are both pending
     - ``tag_partial_store_fill_victim``
   * - A sync-mode mismatching write has a same-line read queued behind it
     - ``tag_sync_mismatch_read_behind``
   * - A sync-mode mismatching read sends no data over the link, also when its data reaches the home before its tag
       line, and an async one returns its data and writes its fault record
     - ``tag_checked_miss_sync``, ``tag_checked_miss_async``
   * - A retrain arrives during lane degrade with credits outstanding
     - ``degrade_retrain_credits``, ``degrade_retrain_in_resync``
   * - AXI bursts of every type, size and length, 4 KB boundary, narrow and unaligned, sparse and empty strobes
     - ``axi_directed``, ``axi_random``, ``axi_burst_edges``
   * - AXI attributes (AxLOCK, AxCACHE, AxPROT, AxQOS, AxREGION) unchanged on every far transaction of every burst
       type
     - ``axi_attributes``, ``axi_random``, ``axi_random_stall``
   * - Device accesses: 1-, 2- and 4-byte transfers issued as one beat of that size at that address, FIXED bursts
       packed by beat number with every beat delivered
     - ``axi_device``, ``axi_directed``
   * - Non-modifiable INCR and WRAP bursts split only at line boundaries, with the original size and no extra beats
     - ``axi_non_modifiable``, ``axi_burst_edges``
   * - Exclusive access: EXOKAY through the far manager, a pair failed by the far monitor or by another write, and
       OKAY with memory unchanged for an exclusive burst larger than a line
     - ``axi_exclusive``, ``axi_random``, ``axi_random_stall``
   * - Exclusive pairs with a link reset or a retrain between the read and the write, and during each
     - ``axi_exclusive_link_reset``, ``axi_exclusive_retrain``
   * - 64 AXI IDs in flight, per-ID order
     - ``axi_ids``, ``axi_random_stall``
   * - AXI and stream from both dies mixed with coherent traffic, with errors, retrains and degrade
     - ``axi_mixed``, ``axi_mixed_errors``, ``axi_degrade``, ``stream_random``
   * - Arbitration: with every class backlogged, each protocol's share of the half-slots sent within 0.10 of its
       weight's share at the weights 4, 2, 2, at 1, 2, 2 and at 1, 15, 15, a weight-1 protocol in at least one flit
       of every 64, and the space that a coherent protocol of weight 15 cannot fill with snoops and completions taken
       by AXI and stream
     - ``targets_axi_share``
   * - Link reset and reset of either die with traffic outstanding
     - ``link_reset``, ``reset_host``, ``reset_home``, ``axi_link_reset``, ``axi_reset_host``, ``axi_reset_home``,
       ``axi_reset_reopen``, ``axi_reset_on_take``, ``stream_reset``, ``tag_reset_home``, ``tag_link_reset_stores``, ``lp_reset``,
       ``take_reset_x16``, ``take_reset_x8``, ``rx_commit_window_x16``, ``rx_commit_window_x8``,
       ``link_reset_mid_flit_x16``, ``link_reset_mid_flit_x8``, ``link_reset_new_flit_x8``, ``reset_mid_flit``,
       ``reset_link_up_rx_x16``, ``reset_link_up_rx_x8``
   * - A transfer at each port in the first cycle after each reset
     - ``first_cycle``, ``axi_first_cycle``, ``axi_first_cycle_out``, ``tag_first_cycle``, ``apb_reset_access``
   * - Low power entry, drain and wake, with coherent, AXI and stream traffic outstanding
     - ``lp_entry_exit``, ``lp_both``, ``lp_peer_streams``, ``lp_port_at_drain_end``, ``lp_port_at_drain_start``,
       ``lp_drain_faults``, ``lp_wake_one_sided``, ``lp_axi``, ``lp_nak_at_quiet``
   * - Sideband at its stated latency and rate limits
     - ``retrain_slow_sideband``, ``late_seq_sync``, ``resync_sideband_limits``, ``resync_sideband_limits_x8``
   * - Replay-buffer SECDED, corrected and uncorrectable
     - ``rb_corrected``, ``rb_uncorrectable``
   * - Tag cache SECDED, fault ring and its overflow
     - ``tag_ecc_single``, ``tag_ecc_double``, ``tag_fault_overflow``, ``counters``
   * - SECDED on the tag cache's directory and masks, single and double errors, clean and dirty lines
     - ``tag_ecc_meta``
   * - Damaged-word table: damaged granules answered ``ST_TAG_ERR`` until a new tag is stored, after flushes and
       invalidates too, its count in range done and ``TAG_DAMAGED``, the interrupt and the tag cache's fault records
     - ``tag_ecc_double``, ``tag_damaged_store``, ``tag_damaged_flush``
   * - Fatal link errors
     - ``fatal_encoding``, ``fatal_credit``, ``fatal_retrain``, ``fatal_retrain_oneway``, ``fatal_peer``

Exclusive access across link events
-----------------------------------

``axi_exclusive_retrain`` and ``axi_exclusive_link_reset`` run one exclusive read and write pair of one line from
each die at each of seven points: between the read and the write, just after the AR is taken, while the far memory
holds the read, while the requester holds back the R beats it has received, just after the write's W beats are
taken, while the far memory holds the write's B, and while the requester holds back the B it has received. The far
memory's monitor decides every exclusive outcome, so the expected response of the write follows what the far manager
port issued. A plain read after each pair must return the written data exactly when the far memory performed the
write.

.. list-table::
   :header-rows: 1

   * - Case
     - Read
     - Write
   * - Retrain at any of the seven points
     - EXOKAY
     - EXOKAY, performed once
   * - Link reset between the read and the write
     - EXOKAY
     - EXOKAY, because the far monitor keeps its reservation
   * - Link reset during the read, which the far port never issued
     - SLVERR
     - OKAY, not performed
   * - Link reset during the read, which the far port issued
     - SLVERR, or EXOKAY when its data was received before the link reset
     - EXOKAY
   * - Link reset while the received R beats are held back
     - EXOKAY
     - EXOKAY
   * - Link reset during the write, before the far memory answered it
     - EXOKAY
     - SLVERR, performed when the far port issued it
   * - Link reset during the write, after the far memory answered it
     - EXOKAY
     - SLVERR, or EXOKAY when the B was received before the link reset
   * - Link reset while the received B is held back
     - EXOKAY
     - EXOKAY, performed

A write answered EXOKAY must have been performed by the far memory after it issued the exclusive read, and neither
transaction may be issued at the far port after the link comes back.

``axi_reset_on_take`` offers a new AR in every cycle, and then a new one-beat write, while a software link reset
starts and the far memory holds every response until after it. The bursts taken before the link reset are still open
when it starts, so the channel must not take a burst in the next cycle. Every burst taken from the register write to
the first cycle without a handshake, including the one taken in the start cycle, must therefore end with SLVERR and
must not be issued at the far port once the link is back. No port shows the start cycle itself, so the test cannot
tell in which of those cycles the link reset started.

Credits at their edges and takes against link events
-----------------------------------------------------

The packer pops its sources and debits the credit unit from registers a cycle after each take, and it reads credit
as flags for at least one to four credits. Six top-level tests drive these interfaces at their edges. They count the
credits of every pool as the ports show them, starting from the peer's CRD_INIT in the cycle the sideband delivers
it. The messages of each new flit that the die sends are taken off, and the returns of each new flit that it receives
are added from the cycle in which its half 0 can first arrive. A die's own count can only be lower, so the tests fail
when this count falls below zero (a message sent without credit) or rises above the pool size, and when a drained run
does not leave every pool at its full size. The credit and receive queue checkers run as in every test.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it drives and checks
   * - ``credit_edges``
     - At x16, every source of both dies is fed while the consumers of a set of pools are held, until each of those
       pools has stayed at zero credits for 400 cycles. The consumers are then opened one to three
       cycles at a time, so that the senders take with 1 to 4 credits left in consecutive cycles, and released. Four
       rounds stall every AXI and stream pool and every response pool. The home holds more requests than the host's
       256 identifiers and the host more snoops than the home's 64, so a last round holds the consumers of C_REQ,
       C_WD and C_SNP through a software link reset. The requests already at the home keep their entries and a snoop
       waiting at ``rq_snp`` stays there, so fresh identifiers then stall these pools too. The log gives the messages
       each pool sent with 4, 3, 2 and 1 credits left. Every pool must stall at least once, and the only link reset
       is the one asked for.
   * - ``crdinit_take``
     - 27 retrains with every receive queue empty, so that every CRD_INIT must advertise the whole pool. The sideband
       delivers the CRD_INIT of each pool in a cycle of its own, 40 cycles apart, and one message of each pool is
       taken at its port from 4 cycles before to 4 cycles after that delivery, one offset a retrain. Some retrain
       thus lands a take in each pool's load cycle whatever the depth of the pipelines. Each retrain lands the pools
       of one of three groups, whose messages fit one flit, and then fills them with their consumers held until each
       stalls, or until its sender has no identifier left. The credit checker's cover points ``c_load_debit_c_req``
       to ``c_load_debit_s_dat`` count a debit that arrives in the load cycle of each pool.
   * - ``take_reset_x16``, ``take_reset_x8``
     - Sixteen link resets under traffic in every class of both dies. One die sends a flit with an invalid slot kind
       and a good CRC, the peer finds the encoding error, and its ERROR reaches the first die 0 to 7 cycles from
       half 0 of one of its flits, on each die in turn. Every request cut by a link reset must be completed once, with
       an error where the interface specification says, nothing may be delivered twice, every protocol must carry
       traffic again, and the causes and counters of both dies must match.
   * - ``take_retrain_x16``, ``take_retrain_x8``
     - Sixteen PHY retrains under the same traffic, each dropping the link 0 to 7 cycles from half 0 of a flit of each
       die in turn. Every message must be delivered once and in order, with no link reset.

Link events in the receive commit window
----------------------------------------

A receiving die writes the entries of a flit into its receive queues in cycle r3, before it knows the accept, and
makes them visible from the registered accept in r4. No port shows these cycles, so ``rx_commit_window_x16`` and
``rx_commit_window_x8`` count from the cycle in which the last half of a payload flit is at the receiving die's PHY
input. Every class of both dies is backlogged (coherent requests, snoops with and without data, AXI and stream), and
the PHY latency is 60 cycles. Each test runs 16 events of each kind below, on the two dies in turn.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Event
     - How it lands
   * - Software link reset
     - The access phase of the ``LINK_CTRL`` write falls 2 cycles before to 5 cycles after the last half.
   * - Fatal link reset
     - The receiving die sends a flit with an invalid slot kind and a good CRC, and the peer's ERROR is delivered to
       it 1 cycle before to 6 cycles after the last half of the last payload flit that the peer sent.
   * - PHY retrain
     - The link drops 1 cycle before to 6 cycles after the last half.
   * - CRC error
     - One new payload flit arrives with 1 or 3 flipped bits in half 1, in the CRC word of half 1, in half 0 or in
       both halves, and no other flit is touched. The corrupted halves must be seen bad and the sender must replay.

Nothing may be delivered that was not sent or twice, so an entry of a flit that was never accepted shows as a
duplicate after the replay. Every message must be delivered once across the replays and retrains, and a link reset
must end messages as the interface specification says. Every protocol must carry traffic again after each event,
and the credits counted at the ports must stay within the pools and come home in full once the traffic drains.

Resets that cut a flit
----------------------

A link reset, or a reset of one die with its link left up, can come between the two halves of a flit. The flit must
then leave whole, and a die released with its link up must send and receive nothing until its link has fallen and
risen again. Seven top-level tests place these cuts. The ``LINK_CTRL`` tests count from the first beat of a flit at
the sending die's PHY output.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it drives and checks
   * - ``link_reset_mid_flit_x16``, ``link_reset_mid_flit_x8``
     - Every class of both dies is backlogged, and the sideband takes 100 to 300 cycles, so the peer is still active
       when the ERROR reaches it. One new flit of a die gets 1 to 3 flipped bits in half 0 or half 1 under its old
       CRC, and the peer's NAK starts a replay. The access phase of a ``LINK_CTRL`` link reset on that die is then
       placed 24 down to 0 cycles after the first flit of the replay starts, on the two dies in turn, with up to four
       attempts an offset. Offsets below 2 (below 3 at x8) fall before the replay shows at the PHY, so they are
       placed from the NAK with the delay to the replay measured at the larger offsets. Every offset must land in a
       replayed flit. A flit sent again with the sequence number and half 0 of an earlier one, both halves good on
       the wire, must carry the half 1 first sent with it (ack, NAK and CRC aside), and at least one such flit must
       be compared.
   * - ``link_reset_new_flit_x8``
     - The same traffic and link resets without a corrupted flit. The access phase is placed at each of the four
       cycles of a new flit, three times each in up to six attempts.
   * - ``reset_mid_flit``
     - The reset die streams packets to its peer. Each die in turn is reset in the cycle after it sent half 0 of a
       new payload flit, so its half 1 is never sent, with the PHY left up and the sideband at 100 to 300 cycles.
       Every hold from 3 to 12 cycles is run on both dies (20 resets). The die must send no half in the first cycle
       of its reset, and the peer must not acknowledge the cut flit before the PHY falls, unless its number is 255,
       which is also the ack after a link reset. The peer must show cause 5 and count one link reset, the reset die
       none, and neither may count a protocol error or send an ERROR. The peer's stream output must have delivered
       beats since just before the reset when it is checked, 600 cycles after the link is back. The log counts the
       resets after which the die sent again before its peer's ack fell back to 255.
   * - ``apb_reset_access``
     - Each die in turn is reset for 4 to 8 cycles, and an ``LP_IDLE`` write is driven with its setup phase at edge
       0 (``apb_psel`` high in reset and ``apb_penable`` at the release) to edge 6 after ``rst_n`` rises, 14 cases
       in all. ``apb_pready`` must stay low in reset and before the fifth edge, the write must complete at the fifth
       edge or in its own access phase if that is later, and the value must read back. A write of 0 then clears it,
       so that the idle timer never asks for low power.
   * - ``reset_link_up_rx_x16``, ``reset_link_up_rx_x8``
     - Both dies stream packets, at x8 after a lane degrade. Each die in turn is reset just after the last beat of a
       flit of its own, with the PHY left up, and released when a chosen half (x16) or beat (x8) of the peer's
       flits is at its receive port. Every place in the flit is chosen on both dies, twice at x16 and once at x8,
       so each test makes 8 resets. ``LINK_STATUS`` of the reset die is read at the fifth edge after the release.
       Payload of the peer must arrive in the 60 cycles after every release, and no damaged half may be on the
       wire. Neither die may count a CRC or protocol error or send an ERROR. The peer must count one link reset and
       show cause 5 and ``IRQ_STATUS`` bit 1. The reset die must count none, keep the cause it showed at the fifth
       edge, and have ``IRQ_STATUS`` bits 0 and 1 clear.

After every link reset of the three ``LINK_CTRL`` tests, the writing die must show cause 0 and its peer cause 6, and
every protocol must carry traffic again. At the end ``CNT_LINK_RESET`` must equal the number of link resets on both
dies and ``CNT_PROTO_ERR`` must be zero. The credits counted at the ports must stay within the pools and come home in
full once the traffic drains.

The testbenches of the replay unit and the link state machine cut flits too. In every scenario of ``dv/unit/rply`` the
bench checks each flit that leaves the CRC stage. It must be idle, exactly as the packer formed it under one sequence
number, or all ones (a replayed half that failed its check), and its halves must leave at consecutive advances. A half
0 that leaves after two flush cycles must carry ack 255 and no NAK, and one that left s4 in the cycle after a flush
cycle must carry no NAK. After a flush cycle the receive sequence number must be zero, and no CRC error, NAK received,
replay, timer expiry or retrain request event and no bad stream may follow. A flit may leave again only after a
replay event decided in or after the advance in which its last sending was planned.
You run one scenario alone with ``make -C dv/unit/rply run "RUN_ARGS=+verilator+rand+reset+2 +seed=1 +only=NAME"``.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Testbench
     - Scenario
     - What it drives and checks
   * - ``dv/unit/rply``
     - ``flush_cut_replay_x16``, ``flush_cut_replay_x8``
     - The flush of side 0 rises alone with the link up, as in a link reset that this die enters. One new half 0 of
       side 0 is corrupted, and the flush rises 6 to 13 cycles (12 to 27 at x8) after the replay event that the NAK
       causes, one offset a round. A link reset of both sides follows 40 cycles later. Every round must run, and at
       least 4 flits (8 at x8) must have the flush high between their halves.
   * - ``dv/unit/rply``
     - ``flush_cut_new_x16``, ``flush_cut_new_x8``
     - The same with new traffic only, the flush rising 0 to 7 cycles (0 to 15 at x8) after the first calm cycle of
       each round. At least 4 flits must be cut at x8, and no number is required at x16.
   * - ``dv/unit/rply``
     - ``rx_flush_x16_framed``, ``rx_flush_x16_misframed``, ``rx_flush_x8_framed``, ``rx_flush_x8_misframed``
     - The flush of side 1 rises alone at cycle 1000 while side 0 streams to it, as after a reset of side 1 with the
       link left up, and a link reset of both sides follows at cycle 1500. The misframed scenarios invert the half 1
       flag of every half that side 1 receives under the flush, and one bit is flipped in 5% of the halves in
       ``rx_flush_x16_framed`` and in 50% at x8. The event counts, bad streams, NAKs on the wire and accepts of side
       1 must not change from cycle 1002 to 1600. More than 300 halves (100 at x8) must arrive under the flush, with
       reserved stream codes among them when misframed and damaged halves when damaged.
   * - ``dv/unit/lsm``
     - ``reset_mid_flit_x16``, ``reset_mid_flit_x8``
     - Die A is reset for 3 to 12 cycles in the cycle after the last beat of a half 0, with its link up, both
       receive checks on and the sideband at 100 cycles. Die A must send and receive nothing until its link falls
       and rises, and its first transfer after the rise must be the first beat of a half 0. Die B must see one peer
       reset, a retrain must be requested, the link must come back at the same width, and die B must receive more
       than 500 halves from die A in the next 2,000 cycles.

NAKs placed and counted
-----------------------

The replay unit places its owed NAK in the next half 0 that leaves s4, also in the first cycle of a flush, whose flit
is still completed and sent. ``CNT_NAK_SENT`` counts the NAK bit of every half 0 whose last beat goes to the PHY while
``phy_link_up`` is high, so a half handed over while the link is down, or cut between its beats by the fall, is not
counted. The replay unit's testbench counts the NAKs that each side places from the half 0s that leave its CRC stage,
and the link state machine's testbench checks the count against its PHY model.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Testbench
     - Scenario
     - What it drives and checks
   * - ``dv/unit/rply``
     - ``nak_at_flush_x16``, ``nak_at_flush_x8``
     - One half 1 of side 0 is corrupted, so side 1 owes a NAK from the third cycle after it takes that half. The
       flush of side 1 rises alone from one cycle before then to 2 cycles after it (4 at x8), one offset a round,
       and a link reset of both sides follows 40 cycles later. The NAK must be in the first half 0 that leaves s4
       from the cycle it is owed when the flush rises in that cycle or later, and in no other half 0 of the round.
       At least one round must have the flush rise before that half 0 leaves, one as it leaves and one after.
   * - ``dv/unit/lsm``
     - ``nak_count``
     - The bench's halves carry the NAK bit in about half of the half 0s and half 1s. In every scenario the PHY model
       follows the beats it takes from each die since link-up, and ``lsm_flt_evt.nak_sent`` must be high exactly in
       the cycles after it takes the last beat of a half 0 with the bit set. This scenario runs 2,000 cycles at x16
       and then at x8, and retrains at each width until each die has handed over a half 0 with the bit while its
       link was down. Each die must send more than 300 NAKs at x16 and 150 at x8, all counted, and half 1s with the
       bit.

Replay events at the next sequence number
-----------------------------------------

A NAK or SEQ_SYNC that starts at the next sequence number while no replay runs has nothing to replay. It must do
nothing, also in the cycle in which the replay unit stores a granted flit: that flit leaves once, as new, and no
replay or replay event follows. ``a_replay_counted`` of ``qd_rply_chk``, in every test that binds it, and the
``qd_rply`` proof check the general rule: the send position falls behind the newest stored flit only with a replay
event, which ``CNT_REPLAY`` and the retrain count follow.

.. list-table::
   :header-rows: 1
   :widths: 12 24 64

   * - Testbench
     - Scenario
     - What it drives and checks
   * - ``dv/unit/rply``
     - ``nak_at_next_x16``, ``nak_at_next_x8``
     - Side 1 sends no payload and its halves reach side 0 after 33 cycles, so that a NAK can take effect in a plan
       advance. An idle flit of side 0 is corrupted, with every flit of side 0 acknowledged before it in even rounds
       and one flit sent just before it in odd rounds, whose ack only the NAK carries. Side 1's NAK then asks for
       side 0's next sequence number. Side 0 forms one flit at a grant swept one offset a round, 6 offsets (12 at
       x8), so that its half 0 is offered at s3 before, in or after the cycle in which the NAK takes effect. The flit
       must leave twice with one replay event when it was offered before that cycle, else once with none, and side
       0 must take one NAK. The NAK's ack must be side 0's newest sent flit, and in odd rounds no earlier half of
       side 1 may bring that ack to side 0. Each kind of round must have the flit offered in that cycle at least
       once, and before it at least once.
   * - ``dv/unit/rply``
     - ``seq_sync_at_next_x16``, ``seq_sync_at_next_x8``
     - Side 0 forms one flit at a grant and leaves the active state in the next cycle, as when the peer's SEQ_SYNC
       starts its round. A SEQ_SYNC for side 0 follows 1 to 4 cycles (1 to 7 at x8) after the grant, one offset a
       round. Its number is side 0's next sequence number in even rounds and a stale one in odd rounds, which falls
       back to the oldest unacknowledged flit, with nothing unacknowledged the next one. The number must equal the
       seq under which the flit leaves in even rounds and be 128 past it in odd rounds. The flit and replay checks
       are those of the NAK scenarios.

Abandoned drains and a lowered replay timeout
---------------------------------------------

Two top-level tests drive an abandoned drain against the requester's quiet cycle and a replay timeout written
below a running count.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it drives and checks
   * - ``lp_nak_at_quiet``
     - Each die in turn asks for low power while the peer's drain timer (``LP_DRAIN``) is 12 to 30 cycles, at
       sideband latencies of 4, 17 and 40 cycles. The peer abandons the drain on its timer, so its LP_NAK reaches
       the requester in the cycles around the one in which the requester becomes quiet and queues its DRAINED. An
       attempt in which both dies reach low power first is woken by software. The requester must end with outcome
       5 or 6 and the peer with 3 or 6, and both must return to the active state. For each requester at least one
       attempt must get the LP_NAK with no DRAINED sent, and in at least one the last DRAINED must leave in or after
       the cycle in which the LP_NAK arrives. Coherent requests must complete afterwards.
   * - ``replay_timeout_lowered``
     - Each die in turn sends one flit with ``REPLAY_TIMEOUT`` at 1000, and its message is held at the other die's
       port. The other die's timeout is 0xffff, and every half it sends is damaged, so that no ack arrives.
       ``REPLAY_TIMEOUT`` is then written below the count, to 100 at about 150 cycles into the wait, 157 at 457,
       300 at 700 and 450 at 900. No replay may come before the write, and the timer replay must reach the PHY within
       24 cycles of it. The sender must then count one timer expiry and one replay, with no retrain and no link reset.
       The planted fault ``rply_timer_equal``, whose timer expires only when its count equals the timeout, must fail
       this test.

NAKs at the start of a link reset
---------------------------------

A die completes the flit whose half 0 it has sent when its link reset starts, and a NAK in that half 0 must be counted
in ``CNT_NAK_SENT``. ``nak_count_link_reset_x16`` and ``nak_count_link_reset_x8`` run traffic both ways, at x8 after a
lane degrade, and make 24 link resets, the dies taking turns. Each damages half 1 of a new payload flit of one die and
writes ``LINK_CTRL`` bit 1 on the other die with the access phase 0 to 5 cycles (x16) or 2 to 7 cycles (x8) after the
cycle R in which the damaged half reaches it, so the reset starts on both sides of the cycle in which the owed NAK
enters a half 0. At the end ``CNT_NAK_SENT`` of each die must equal the NAK bits of the halves 0 that the PHY took
from it, ``CNT_LINK_RESET`` must be 24 on each die, and the last link reset cause must be 0 on the resetting die and 6
on its peer. At least 4 resets must have a NAK of the resetting die reach the wire after the write, and at least 2
after the reset's start.

NAKs at a PHY fall
------------------

A die that judges a corrupted half just after its link falls places the NAK in a half 0 that the PHY drops, and that
NAK must not be counted in ``CNT_NAK_SENT``. ``nak_count_link_fall_x16`` and ``nak_count_link_fall_x8`` run coherent
traffic both ways, at x8 after a lane degrade, and make 18 sweeps. Each sweep corrupts half 0 or half 1 of one flit
that a die sends under its old CRC, and the PHY falls a chosen number of cycles after the cycle in which that half is
at the other die's PHY input: 1 to 9 at x16, and the odd numbers from 1 to 17 at x8. Every offset is run once on each
die. After each relink the corrupted half must have reached the receiving die, and no other damaged half may have
been on the wire. At the end ``CNT_NAK_SENT`` of each die must equal the NAK bits of the halves 0 that the PHY took
from it with its link up. ``CNT_RETRAIN`` must equal the falls, ``CNT_CRC_ERR_H0``, ``CNT_CRC_ERR_H1`` and
``CNT_NAK_RCVD`` must match what the PHY delivered, and no link reset or protocol error may be counted. At least 4
sweeps must have the corrupted half counted in the receiver's CRC counter, and at least 2 of those must have no NAK
from the receiver on the wire between that half's arrival and the fall.

A NAK against a granted flit
----------------------------

A NAK whose ack is the die's newest flit finds nothing unacknowledged and starts no replay, even when the packer has
been granted a flit that is stored in the cycle in which the NAK is taken. If the flit was stored earlier, the NAK
replays it, and that replay is counted. ``nak_at_grant`` lets each die in turn go quiet with every flit acknowledged
and corrupts half 0 of one of its idle flits, so that the peer sends a NAK with the ack of the die's newest flit. The
die's port then takes a message (two reads at the host, one snoop at the home) from 10 cycles before to 30 cycles
after the cycle in which the NAK's half 0 is at the die's PHY input, one offset an iteration, with the link quiet in
between.

In every iteration the NAK must be counted once on each die, the message must go in the die's next new flit, and the
replay timer must not expire. A replay must start at that flit and be a single start, and a flit that left before
the NAK arrived must be replayed. ``CNT_REPLAY`` must rise by exactly the replay starts that the die shows on the
wire. The wire cannot show whether the flit was stored before the NAK was taken, so a replay at any offset passes if
it is counted. That no replay starts when the flit is stored in the NAK's own cycle is checked by the replay unit's
``nak_at_next`` scenarios. The sweep of each die must have offsets with a replay and offsets without one, and at the end the
counters of both dies are compared with the wire as in ``seq_wrap``.

Checker assertions for flushes, resets and the replay timer
-----------------------------------------------------------

These assertions run in every test that binds their checker. ``qd_flt_tag_chk`` is bound to ``qd_flt`` and works on
the register unit's reset, which ``qd_top`` releases after its reset synchronizer and strap cycle, so its first edge
out of reset comes later than the edges that ``apb_reset_access`` counts from ``rst_n``.

.. list-table::
   :header-rows: 1
   :widths: 20 22 58

   * - Checker
     - Assertion
     - What it checks
   * - ``qd_rply_chk``
     - ``a_half1_follows``
     - Every half 1 that the CRC stage sends comes from the source of its half 0, also across a flush or a link
       reset. It is zero after an idle half 0, the packer's half after a new one, and the replay buffer's half (all
       ones when uncorrectable) after a stored one.
   * - ``qd_rply_chk``
     - ``a_flush_no_accept``
     - No flit is accepted in a flush cycle.
   * - ``qd_rply_chk``
     - ``a_flush_no_event``
     - In the cycle after a flush cycle there is no CRC error, NAK received, replay or timer expiry event, and no
       bad stream. A NAK owed in the first flush cycle is still placed in the half 0 then leaving the unit, and
       ``a_nak_counted`` of ``qd_lsm_chk`` checks its count.
   * - ``qd_rply_chk``
     - ``a_flush_reset_state``
     - In the cycle after a flush cycle the ack sent is 255, no NAK is sent, the next expected sequence number is 0
       and the window is empty.
   * - ``qd_rply_chk``
     - ``a_empty_after_flush``
     - When no grant comes in the first cycle after the flush falls, ``rp_lsm_empty`` is high in the next cycle.
   * - ``qd_rply_window_chk``
     - ``a_rply_progress``
     - The wait count restarts as the timer does, on a flush, an empty window, ack progress, a timer expiry or a
       SEQ_SYNC, and a NAK or a write of ``REPLAY_TIMEOUT`` leaves it running. The count must stay below the timeout
       except in the cycle in which the timeout changes.
   * - ``qd_rply_window_chk``
     - ``a_rply_expiry_due``
     - The timer expires only when the count plus one has reached the timeout.
   * - ``qd_lsm_chk``
     - ``a_nak_counted``
     - ``lsm_flt_evt.nak_sent`` is high in the cycle after the last beat of a half 0 with the NAK bit goes to the PHY
       while ``phy_link_up`` is high. The half is told from the order of halves sent since link-up, and at x8 the bit
       is read from the first beat.
   * - ``qd_lsm_chk``
     - ``a_nak_count_sent``
     - ``lsm_flt_evt.nak_sent`` is high in no other cycle.
   * - ``qd_lsm_chk``
     - ``a_sb_order``
     - A DRAINED pushed in the low-power drain or the active state, when the cycle before was in the drain,
       reports the drain and is not taken as a round message. One that the low-power unit queued as the drain was
       abandoned is pushed in the active state.
   * - ``qd_flt_tag_chk``
     - ``apb_reset_quiet_a``
     - ``apb_pready`` is low in a reset that has been held over an edge.
   * - ``qd_flt_tag_chk``
     - ``apb_first_edge_a``
     - ``apb_pready`` is low at the first edge out of reset.
   * - ``qd_flt_tag_chk``
     - ``apb_no_wait_a``
     - After that edge every access phase completes with ``apb_pready`` high.
   * - ``qd_flt_tag_chk``
     - ``apb_write_done_a``
     - A register write comes only from a completed write access, and every completed write reaches the registers.
   * - ``qd_flt_tag_chk``
     - ``apb_read_done_a``
     - A register read comes only from a completed read access.

Checked reads that miss the tag cache
-------------------------------------

``tag_checked_miss_sync`` and ``tag_checked_miss_async`` run 64 rounds of reads to one tag line each, a fresh tag
line in three rounds of four. The tag-line memory answers after 120 to 298 cycles and the memory controller after 2
to 26, so a checked read's data reaches the home well before its tag result. Each round sends, in random order, two
mismatching checks to lines whose memory data carry a marker and the line address in every 16-byte chunk, and plain
reads, matching checks, a fetch and a matching checked write to other lines of the tag line. No other request reads
a marked line.

Every read must be answered exactly once at ``rq_rdat``. In sync mode a mismatching read must be answered
``ST_TAG_MISM`` with zero data, and no half that the home transmits may hold the marker of a line that a mismatching
read used. A plain read of a marked line at the end shows that the scan finds the marker. In async mode a mismatching
read must return its line, and the scan must find every marked line. The fault records are compared field by field
with the reference in both modes, and a test fails when no mismatching read had its data at ``mc_rdat`` before its
tag line arrived.

Takes, payload reads and writes ahead of the accept in the unit testbenches
------------------------------------------------------------------------------

The packer's testbenches in ``dv/unit/txpk`` and ``dv/unit/pkrx`` model each source as the packer sees it: the fit
fields of the four oldest entries and the payload of the two oldest, before the registered pop, with the pop applied
a cycle after the take. The packer's own testbench takes 0, 1 and 2 entries from every source in consecutive cycles
(every pair of takes), drops a refused head between takes, and lands a flush and a link reset that empties the
sources in the cycle between a take and its payload read, at x16 and at x8. The pair testbench runs the same takes at
x16 into the unpacker. Every popped message must be sent exactly once with the payload of the entry that was taken,
or be counted as discarded by a flush.

The receive queue cases of ``dv/unit/prim`` write two entries a cycle ahead of their commit, at full and empty, with
pops of 0 to 2 and commits that arrive or do not, and a flush between the write and the commit. The transmit queue
cases push 0 to 2 and pop 0 to 2 in every combination, refuse entries at the push and a cycle late, patch them a
cycle late and flush with a pop in the next cycle. Both check every entry against the test's own model.

Review findings and their tests
-------------------------------

The findings of the review of the checked-read path and of the tag cache's protection are covered at the top level
by these tests.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Finding
     - Tests
   * - 13, a fill overtaken by a write-back or a reallocation of its line
     - ``tag_fill_held_line``: a checked read waits on a slow fill while stores make its line fully valid, ten other
       lines of its set press on it and a flush-and-invalidate runs; every later fetch sees the last stored tag
   * - 15, the read-data buffer at the memory latency that the specification states it covers
     - ``tag_checked_slow_memory``: every read checked with 170 cycles of memory latency, ``mc_rdat_ready`` high
       throughout, and the lines a flit reported. The host's 256 outstanding reads cover less than the full read rate
       at this latency, so the figure is not held to 2.85. ``targets_tag_checked_throughput`` holds the target at 20
       cycles
   * - 16, a store that re-encodes a damaged dirty word
     - ``tag_damaged_store``: the store's own pass finds the double error, and every other granule of the word is
       answered ``ST_TAG_ERR``
   * - 17, a damaged dirty word that only a flush finds
     - ``tag_damaged_flush``: range done counts the damaged word, interrupt bits 8, 11 and 12 and the tag cache's
       fault record are seen, the carve-out keeps its older tags and later checks are answered ``ST_TAG_ERR``

Measured targets
----------------

The target checks run in the same folder and print a ``TARGET`` line each, and a test that measures a figure
without a target prints a ``FIGURE`` line. They are ``targets_latency``, ``targets_latency_checked_write``,
``targets_throughput``, ``targets_goodput``, ``targets_tag_flush``, ``targets_tag_checked_throughput``,
``targets_axi_rate``, ``targets_axi_latency`` and ``targets_axi_share``. The README gives their last results.
``targets_axi_latency`` sends AXI read and write requests, write responses, read data and stream
beats from each die, eight of each kind, over both flit phases, and fails unless the worst of them meets both idle
latency targets (interface specification, Latency).

``targets_latency`` also turns tag checking on in sync mode and caches a tag line with fetches. It then measures the
read data of a matching checked read from ``mc_rdat`` to the PHY against the 6-cycle bound, and a plain read, a
checked read and a plain write from the last received half of their flit to ``mc_req`` against the 8-cycle bound,
each at both flit phases. ``targets_latency_checked_write`` measures a sync-mode checked write in the same way and
against the same bound. Both fail if a tag-line read is made while they measure.

Cover points
------------

``make coverage`` reports every cover property of the checkers and five corner-case points of
``dv/cov/qd_cov_points.sv``: a corrupted flit at a full replay buffer, a NAK whose replay crosses the sequence wrap, a
partial tag store on a line whose fill waits behind its victim write-back, a retrain at x8 with credits outstanding, and
a sync-mode mismatching write with a same-line access waiting on it. The target fails when a point is never hit. It also
reports line and branch coverage of ``rtl/`` over every testbench, with the exclusions and their reasons in
``dv/cov/exclusions.txt``. Each exclusion also carries an anchor that names the code it leaves out, and the target fails
when an anchor no longer matches its lines. To report counts that were made in another checkout of the same sources,
name that checkout in ``COVERAGE_CHECKOUTS``. Two cover points of the checkers mark the cases that ``lp_nak_at_quiet``
and ``replay_timeout_lowered`` drive. ``c_drained_after_drain`` of ``qd_lsm_chk`` is a DRAINED pushed in the active
state in the cycle after the low-power drain, and ``c_timeout_below_count`` of ``qd_rply_window_chk`` is a timeout
changed to a value at or below a running count. ``c_nak_in_flush`` of ``qd_lsm_chk`` is a NAK sent in the half 0
that left s4 in the first cycle of a flush.

Other checks
------------

``make formal`` proves the properties listed in the formal proofs document. ``make mutants`` plants each row of the
table in ``dv/mutants/mutants.tsv`` in a copy of the RTL and runs the row's test, which must fail. ``make model`` runs
the Murphi models of the link, low power and the tag cache pipeline in ``dv/model``, outside CI.

A row leaves the mutant table only when its line is gone or it does not build. It is then kept as a removed record
with its reason, and ``dv/mutants/draw.py`` draws the row that takes its place in the unit's share. A row is
never moved to another line or given another fault.

.. list-table:: Removed mutant rows
   :header-rows: 1
   :widths: 12 10 58 20

   * - Row
     - Unit
     - Reason
     - Replaced by
   * - m03
     - prim
     - Its line in ``qd_rqueue.sv`` is gone, because the receive queue decides its RAM reads before the pop
     - m44
   * - m07 to m10
     - txpk
     - Their lines are gone, because the packer was rebuilt to fill the flit
     - m31 to m34
   * - m31
     - txpk
     - Its line in ``qd_txpk_fit.sv`` is gone, because the packer fits against credit flags instead of the count
     - m45
   * - m38
     - tagx
     - Its line in ``qd_tagx_trk.sv`` is gone, because a lookup pick also needs a free ticket
     - m46
   * - m44
     - prim
     - Its line in ``qd_txq.sv`` is gone, because the transmit queue was rewritten to show its views from flops
     - m48
   * - m46
     - tagx
     - It does not build, because a replication of zero is legal only inside a concatenation
     - m47
   * - m18
     - lsm
     - Its line in ``qd_crd.sv`` is gone, because the credit unit registers the freed entries before the owed counts
     - m49
   * - m49
     - lsm
     - It does not build, because Verilator refuses the bit value for the pool type
     - m52
   * - m35
     - tagc
     - Its line in ``qd_tagc_mshr.sv`` is gone, because the miss buffers keep their first free entry in flops
     - m50
   * - m47
     - tagx
     - Its line in ``qd_tagx_rdat.sv`` is gone, because read data is sent on through a select and passed or refused
       a cycle later
     - m51
   * - m25
     - rply
     - Its line in ``qd_rply.sv`` is gone, because a flush no longer clears the half 1 flags of the replay unit
     - m53

Tag cache scenarios
-------------------

Four scenarios in ``dv/unit/tagc`` drive one rule of the tag cache each to its worst case. You run one of them alone
with ``make -C dv/unit/tagc run "RUN_ARGS=+verilator+rand+reset+2 +seed=1 +only=NAME"``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Scenario
     - What it drives
   * - ``copy_bound``
     - A miss buffer copies its line from a write-back entry that waits for its write response. The tag-line memory
       gathers 15 reads and returns them back to back at a latency of 4 cycles, and a stream of misses keeps reads
       coming. The copied line is looked up once read data has come in 10 cycles in a row. The test fails unless 20
       or more beats came in a row up to the acceptance, and fails when more than 21 beats (the bound of 20 and one
       beat of margin) pass between the acceptance and the answer.
   * - ``walk_drop_behind_miss``
     - Walks that start from 3 cycles before to 50 cycles after a check misses in set 0. Then 31 flush-invalidates
       and 31 invalidates meet a dirty line held by its fill in way 0, made fully valid by stores while the fill is
       out, and a clean line in way 1 that takes a store 0 to 30 cycles after that fill. A flush-invalidate must
       write the held line after its fill, and across the 31 offsets it must both write the clean line and leave it
       to the store, which shows that the store crossed the walker's visit.
   * - ``writeback_turn_in_step``
     - Store misses over dirty lines of each bank while write responses are held, resumed at each phase of the
       write-back turn.
   * - ``fill_answer_bound``
     - 96 to 126 lookups wait on one fill, on one fill with the last of them on a second, or on 16 fills. Their
       reads are held until every waiter is accepted and then return back to back or one in 15 cycles, while hits
       on two other lines keep both result lanes busy. Each answer's wait is measured from its fill's read data and
       must not pass 1,000 cycles. The run fails when the hits take fewer than 1.75 lanes a cycle.

In every scenario the tag-line memory model fails a write of a line whose read is still outstanding, because a line
held by its fill is never written back.

Each scenario also runs on a copy of the RTL in which a one-line fault takes out the rule that it drives. The
faults are deliberate test bugs, listed in ``dv/mutants/planted.tsv`` and never carried by the product. This command
runs each scenario with ``+seed=1`` on its faulted copy and on an unchanged copy::

   python3 dv/mutants/plant.py tagc_copy_reads_on tagc_walk_pinned tagc_answer_no_gap tagc_turn_no_hold

On this release's RTL, in a run of every row of the planted table, every scenario passed on its unchanged copy and
all four faults were caught.

.. list-table:: Tag cache scenarios on the faulted copies
   :header-rows: 1
   :widths: 20 32 48

   * - Scenario
     - Fault
     - Result
   * - ``copy_bound``
     - ``tagc_copy_reads_on``: the request register chooses miss buffer reads while a copy waits
       (``qd_tagc_wb.sv``)
     - Fails: 33 read beats passed the waiting copy, bound 20
   * - ``walk_drop_behind_miss``
     - ``tagc_walk_pinned``: the walker acts on a pinned or held way (``qd_tagc_bank.sv``)
     - Fails: the held line is written while its read is outstanding, and ``a_fill_held`` fires. The store to the
       pinned line is lost, so a later check of line 5248 chunk 9 gets the carve-out's tags
   * - ``writeback_turn_in_step``
     - ``tagc_turn_no_hold``: the turn moves on every cycle, with no hold for a refused bank (``qd_tagc.sv``)
     - Fails: a store to set 52 gets no result within 2,000 cycles after the write responses resume
   * - ``fill_answer_bound``
     - ``tagc_answer_no_gap``: a waiting answer never gets a cycle without lookups (``qd_tagc_wait.sv``)
     - Fails: an answer waited 2,955 cycles, bound 1,000, and ``a_answer_bound`` fires

Results on the RTL
~~~~~~~~~~~~~~~~~~

``make -C dv/unit/tagc`` prints these figures as the scenarios run, in Verilator and in the simulator. The figures
below are those of the tag cache's testbench in ``make test`` on the RTL of this release, the same in both.

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Scenario
     - Figure
     - Bound
   * - ``copy_bound``
     - The copied line was accepted after 30 beats in a row, and 6 beats passed between its acceptance and its
       answer, which came 17 cycles after the acceptance
     - 20 beats
   * - ``walk_drop_behind_miss``
     - Of the 31 flush-invalidates over the held and pinned ways, 18 wrote the pinned line and 13 left it to the
       store
     - None
   * - ``fill_answer_bound``
     - Longest wait 843 cycles from the read data, with 124 or 126 waiters on one fill or with the last of them on
       a second, at 1.83 hits a cycle. The 30 runs kept 1.79 to 1.87 hits a cycle
     - 1,000 cycles

The bound on an answer from a fill counts from the merge, which comes after the read data, so the figure of 843
cycles is an upper bound on the wait from the merge. The bound was driven in simulation only. No proof of it was
run.
