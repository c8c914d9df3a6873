# Quantock-D2D

Quantock-D2D is a die-to-die adapter for a 16-lane, 30.72 GT/s short-reach link. One design sits on both dies of a
package, and the strap `role_home` selects the host or the home role. It carries a coherent memory protocol, AXI4
and 512-bit streams in 256-byte flits with a CRC-32 per half and go-back-N replay, at one flit every two cycles of a
480 MHz clock. On the home die it checks the 4-bit memory tags of every 16-byte granule through a 64 KB tag cache
in front of a tag carve-out in DRAM.

This is release 1.0. Its RTL passes the test command, and it meets 480 MHz at the slow corner in synthesis of the
whole design and in the joined timing of its routed units, as Measured results shows. Twelve of the thirteen unit
layouts are clean, and the tag checker's misses its own budget on one output pin by 2.5 ps. That miss, and what the
adapter does not do or does only in part, are listed under Known issues.

```
              host die                                                       home die
 +-----------------------------------+                 +---------------------------------------------+
 | rq_* <-> qd_cport                 |                 |                 qd_cport <-> qd_tagx <-> mc_*|
 | s_axi_*, m_axi_* <-> qd_axib      |                 |                             qd_tagc <-> tl_* |
 | st_in_*, st_out_* <-> qd_strm     |                 |  qd_axib <-> s_axi_*, m_axi_*                |
 |                                   |                 |  qd_strm <-> st_in_*, st_out_*               |
 |      qd_txpk |       ^ qd_rxup    |                 |      qd_txpk |       ^ qd_rxup               |
 |              v       |            | PHY, 1,024 bits |              v       |                       |
 |  qd_crd   qd_rply   qd_crc        | each way        |  qd_crd   qd_rply   qd_crc                   |
 |              qd_lsm <-------------+-----------------+--------> qd_lsm                              |
 |                     <-------------+- sideband 32 b -+-------->                                     |
 |  qd_flt: APB4, irq                |                 |  qd_flt: APB4, irq, tag registers, faults    |
 +-----------------------------------+                 +---------------------------------------------+
```

## Features

- Host and home roles from one RTL design, selected by a strap.
- Coherent requester port (host) and memory-controller port (home): two messages a cycle on requests, responses and
  data, 256 outstanding requests, 64 snoops, error completion of every outstanding request and snoop after a link
  reset.
- Home tag checker in sync and async modes: a 64-entry same-line hazard tracker taking two requests a cycle, two
  tag lookups a cycle with tickets of their own, checked reads that leave the tracker once the tag cache accepts their
  lookups, read data sent on through a select and passed or refused by a registered flag a cycle later, refused
  lines held until their tag result is known in a 256-line queue reserved before each read is issued,
  adapter-made completions for suppressed writes, tag stores and damaged tags, and fault records with the requester,
  pointer and allocation tags.
- Home tag cache of 1,024 tag lines in 128 sets of 8 ways: four set banks, SECDED on the stored tags, the
  directory and the nibble-valid masks, a 16-word damaged-word table that keeps dirty tags lost to double errors
  answered as damaged until they are stored again, 16 miss buffers, allocation without a fill for stores, merge on
  fill, a write-back buffer that fills partial victims before writing them, flush and invalidate by address range
  beside traffic, and a 64-entry fault report queue that holds new lookups while it fills.
- AXI4 subordinate and manager ports on both dies, 256-bit data, 64 IDs and the lock, cache, protection, QoS and
  region attributes: FIXED, INCR and WRAP bursts of every size and length split only at 64-byte boundaries and
  issued at the far manager port with their own size, burst type, attributes and beats, so device registers and
  FIFOs are safe behind the bridge. FIXED bursts packed by beat number, exclusive accesses of one line request passed
  through with their EXOKAY, per-ID order with no order across IDs, one R and one W beat a cycle, SLVERR for
  unsupported bursts and for bursts cut by a link reset, and AR and AW reopened apart after a link reset, each once
  the older bursts of its own side are answered.
- 512-bit stream ports on both dies with packet order, byte counts on last beats, and an abort beat that ends a
  packet cut by a link reset.
- Slot packer that takes every source in one cycle, chooses each source's two heads among the fit fields of its four
  oldest entries by its own registered pop, reads the payload a cycle after the take, and pops the sources and debits
  the credit pools from its own registers, up to four messages of each class in a flit, with credit-gated arbitration
  that shares the flit's half-slots among the three protocols by programmable weights, round robin over the coherent
  and AXI channels, paired half-slot messages, lines straddling flits, credit-only flits and an idle fast path.
- Unpacker with slot decode overlapped with the CRC check, straddled-line reassembly that survives replays, and
  credit-return reporting. The receive queues write a flit's entries ahead of the accept, and the unpacker's
  registered accept commits them a cycle later.
- Two-stage CRC-32 generator and checker, 1,024 bits a cycle, with the ack and NAK inserted in the last stage.
- Replay unit with a 64-flit replay buffer in a one-port RAM with SECDED, ack in every flit, one NAK per error
  episode, replay timer and retrain escalation.
- Link state machine with repeated parameter exchange, resynchronization rounds with epochs, credit initialization
  that survives retrains, retrain, link reset, lane degrade to x8 and back through a retrain, and an ack hold that
  keeps a SEQ_SYNC on a slow sideband from aliasing when one die retrains alone.
- Low power requested by software or an idle timer, refused by a busy peer, with a joint drain of both dies behind
  closed request ports, a drain timer, and a wake through a retrain on a port request, software or the peer, also
  when the PHY retrains only the die that wakes.
- APB4 registers with error counters, tag registers, a 64-record fault ring and an interrupt; the C header is
  `sw/qd_regs.h`.

You can find the ports, flit format and registers in `doc/interface.rst`, the design in `doc/design.rst`, the link
states in `doc/link_states.rst`, the design review in `doc/design_review.rst`, the timing in `doc/timing.rst`, the
layout in `doc/layout.rst`, the verification plan in `doc/verification.rst` and the formal proofs in `doc/formal.rst`.

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis builds. `make test` runs every unit
testbench in `dv/unit` in Verilator and in the simulator, and the two-die testbench in `dv/top` in Verilator, with a
short list of its tests (`SIM_TESTS` in `dv/top/Makefile`) in the simulator too. `make elab` has
synthesis read the whole design and fail on latches, combinational loops, undriven or multiply driven nets and reads
that can pass the end of an array. `make coverage` merges the line, branch and cover point counts of the Verilator
runs of every testbench, reports them for each unit under `rtl/` and in total, and fails when line or branch coverage
is below 90% or a cover point is never hit. When `coverage` is among the goals, `make test` builds its Verilator
testbenches with coverage counting, so each testbench is built and run once; the exclusions and their reasons are in
`dv/cov/exclusions.txt`. `make formal` proves the order of the receive, FIFO and transmit queues with nothing lost or
duplicated, credit conservation, the replay window, the replay timeout, the hazard tracker's order and the AXI burst
table's per-ID order with SymbiYosys on the harnesses in `formal/`, and fails on any proof that fails or stays
undecided. `make mutants` runs the table of deliberate test bugs in `dv/mutants`, each against its test in quick mode,
and after a passed `make test` in the same call it skips the runs of the unchanged tests.

A failing test fails `make test` unless it is listed as a known issue by its own name: unit tests in
`dv/known_issues.txt` (folder, test and reason, with the test named as its folder's run prints it) and top-level
tests in `dv/top/known_issues.txt`. A listed test that passes is reported so that its line can be removed.

Several targets are not part of CI. `make synth` synthesizes the whole design for ASAP7 at 480 MHz, and `make model`
runs the Murphi models of the link, low power and the tag cache pipeline in `dv/model`. The release is signed off with
five more. `make pnr` lays the design out unit by unit, because the whole design has about 1,000,000 cells: each unit
is synthesized alone and placed and routed with the stock OpenROAD flow on ASAP7, from one flow configuration and one
set of constraints in `pnr/`, with its port delays counted from the clock's arrival at one of its own flops and
budgeted by port group (short budgets for ports that leave or are selected after flops, a fifth of the period for the
others), and checked at the slow and fast corners. The top level only wires the units together, and its reset
synchronizer and strap register form a unit of their own (`qd_reset`), so the layouts hold all of the design's logic.
Every unit is laid out whole from its RTL, and none carries an ECO or a metal change. `make equiv` proves each routed
unit equal to its RTL, and fails a unit whose RTL leaves a value unknown, such as a read past the end of an array.
`make sta`, run after `make pnr`, joins the routed units by a
netlist of the top level and times the whole design with their parasitics at both corners, with each unit's clock
delay balanced from the insertion delays of that corner and 50 ps of clock uncertainty between units. `make gls` runs
five top-level tests with both dies as netlists of the whole design, and `make xcheck` starts two netlist dies from
unknown values and checks that every control output is known after reset. `python3 dv/mutants/plant.py` plants the
faults of `dv/mutants/planted.tsv`, also deliberate test bugs, which show each order checker in `dv/chk` firing and
each tag cache scenario test failing on the fault it was written for. The settings, run times and results of the
layout are in `doc/layout.rst`. The tools that run each step, and their versions, are listed in `tools/README.rst`.
`.ci/run` installs what CI needs and runs the test command.

In `dv/top` the simulator's pass is built and run beside the Verilator passes, and the tests and target checks share
one pool of `PAR` runs (six by default). The runner starts the longest tests first, by the seconds listed for each
test in `dv/top/test_seconds.txt` (Verilator) and `dv/top/sim_test_seconds.txt` (simulator). A test that is not
listed there starts ahead of the others, so add a line for each new test once you have timed it.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle latency, port to PHY transmit, worst over both flit phases | at most 6 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| Idle latency, last received half to port | at most 8 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| Idle latency of AXI and stream messages, worst of both dies and flit phases: port to PHY transmit, and last received half to port | at most 6 and 8 cycles | 6 and 6 cycles | `make test` (`dv/top`, targets_axi_latency) |
| Idle latency at the home, checked read data with its tag line cached, `mc_rdat` to PHY transmit | at most 6 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| Idle latency at the home, last received half to `mc_req` through the tag checker: plain read, plain write, checked read | at most 8 cycles | 6, 6 and 8 cycles | `make test` (`dv/top`, targets_latency) |
| Idle latency at the home, last received half to `mc_req` through the tag checker: sync-mode checked write with its tag line cached | at most 8 cycles | 20 cycles (misses, see Known issues) | `make test` (`dv/top`, targets_latency_checked_write) |
| All 64-byte reads home to host, lines per flit at the host port | at least 2.85 | 3.000 | `make test` (`dv/top`, targets_throughput) |
| Goodput with 1 flit in 1,000 corrupted each way, 30 cycles of PHY latency, 20 of memory latency | at least 95% | 95.5% | `make test` (`dv/top`, targets_goodput) |
| 16-byte tag stores over 1 MB, then a flush: tag-line reads, and tag-line writes per 128 granules | no reads, at most 1 write | 0 reads, 1.0 write | `make test` (`dv/top`, targets_tag_flush) |
| All 64-byte reads home to host, every read checked in sync mode, lines per flit at the host port | at least 2.85 | 3.000 | `make test` (`dv/top`, targets_tag_checked_throughput) |
| The same with 170 cycles of memory latency, which the read-data buffer covers at the full read rate | none, reported | 1.974 | `make test` (`dv/top`, tag_checked_slow_memory) |
| Checked reads on sequential lines at the memory controller, tag checker with the tag cache, lines a cycle | at least 1.43 | 1.957 to 1.967 (1.48 at 170 cycles of memory latency) | `make test` (`dv/unit/tagxc`) |
| Reads home to host at x8 against x16, lines a cycle at the host port | about half | 0.750 against 1.500 | `make test` (`dv/top`, degrade_retrain_credits) |
| AXI W and R beats, and stream beats each way, with the link to themselves | one a cycle | 1.000 | `make test` (`dv/top`, targets_axi_rate) |
| Home's protocol shares of half-slots with every class backlogged, coherent, AXI and stream, at the weights 4-2-2, 1-2-2 and 1-15-15 | within 0.10 of 0.50 0.25 0.25, 0.20 0.40 0.40 and 0.03 0.48 0.48 | 0.49 0.27 0.24, 0.20 0.42 0.38 and 0.06 0.51 0.43 | `make test` (`dv/top`, targets_axi_share) |
| Longest run of home flits without a coherent message at weight 1 beside 2-2 and 15-15 | below 64 flits | 7 and 38 flits | `make test` (`dv/top`, targets_axi_share) |
| Tag lookups a cycle on sequential hits, tag cache alone | at least 1.43, the read rate of 2.85 lines a flit | 2.000 | `make test` (`dv/unit/tagc`) |
| Longest one-die resynchronization round at the sideband limits, x16 and x8 | within 4,096 cycles | 3,000 and 3,000 cycles | `make test` (`dv/top`, resync_sideband_limits and resync_sideband_limits_x8) |
| Worst setup slack at 480 MHz, ASAP7 slow corner, whole design | 0 ps or more | +144.1 ps, no negative slack (packer's take; every other unit +250.0 ps or more) | `make synth` |
| Worst setup slack of the packer alone with the unit constraints | 0 ps or more | +24.8 ps, no negative slack | `make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc` (at the default aim of 85%) |
| Units laid out with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners | every unit | 12 of 13 (misses: `qd_tagx`, setup -2.5 ps at WC on an output pin against its flop budget; of the others, worst setup +0.9 ps at WC in `qd_crd`, worst hold +4.7 ps at BC in `qd_cport`) | `make pnr` |
| Routed units proved equal to their RTL, with no unknown value freed | every unit | 13 of 13 | `make equiv` |
| Worst slack of the routed units timed together, with 50 ps of clock uncertainty between units, setup and hold at WC and BC | 0 ps or more | setup +127.8 ps at WC, +791.2 ps at BC; hold +33.2 ps at WC, +8.2 ps at BC | `make sta` |
| Top-level tests on the netlist of the whole design, both dies | pass | 5 of 5 passed | `make gls` |
| Murphi models of the link, low power and the tag cache pipeline | every configuration passes | 7 of 7 (the tag cache's merged configuration finds its expected counterexample) | `make model` |
| Control outputs known after reset from unknown values, netlist, 2,000 cycles | every one | every one, 2,000 cycles, both dies | `make xcheck` |
| Line coverage of `rtl/`, every testbench merged | at least 90% | 99.8% (3,314 of 3,322 lines) | `make coverage` |
| Branch coverage of `rtl/`, every testbench merged | at least 90% | 99.7% (1,802 of 1,808 branches) | `make coverage` |
| Cover points of the checkers and the corner cases | every one hit | 44 of 44 | `make coverage` |

Line coverage counts the source lines that Verilator's line points span, and a line is covered when each of its
points was hit in some testbench. Verilator places no line points on continuous assignments, so those are not
counted. The figures for each unit, from the same run of `make coverage` (in `.ci/run`) over the Verilator counts
of every testbench on this release's RTL, are:

| Unit | Lines | Branches |
| --- | --- | --- |
| AXI bridge (`qd_axib`) | 100.0% (317 of 317) | 100.0% (186 of 186) |
| Coherent port (`qd_cport`) | 100.0% (110 of 110) | 100.0% (124 of 124) |
| CRC (`qd_crc`) | 100.0% (12 of 12) | 100.0% (16 of 16) |
| Credits (`qd_crd`) | 100.0% (78 of 78) | 100.0% (24 of 24) |
| Fault ring and registers (`qd_flt`) | 97.0% (194 of 200) | 98.4% (61 of 62) |
| Link state machine (`qd_lsm`) | 99.3% (297 of 299) | 98.7% (156 of 158) |
| Primitives (`rtl/prim`) | 100.0% (428 of 428) | 100.0% (190 of 190) |
| Reset unit (`qd_reset`) | 100.0% (4 of 4) | 100.0% (2 of 2) |
| Replay (`qd_rply`) | 100.0% (119 of 119) | 100.0% (88 of 88) |
| Unpacker (`qd_rxup`) | 100.0% (217 of 217) | 100.0% (98 of 98) |
| Streams (`qd_strm`) | 100.0% (30 of 30) | 100.0% (28 of 28) |
| Tag cache (`qd_tagc`) | 100.0% (711 of 711) | 99.8% (435 of 436) |
| Tag checker (`qd_tagx`) | 100.0% (183 of 183) | 100.0% (192 of 192) |
| Top level (`qd_top`) | 100.0% (15 of 15) | 100.0% (2 of 2) |
| Packer (`qd_txpk`) | 100.0% (599 of 599) | 99.0% (200 of 202) |

## Known issues

- Layout of the tag checker: `qd_tagx` misses setup at WC by 2.5 ps in `make pnr`, on the path from the read-data
  tag flop `u_rdat.atag_out_q[12]` to its pin `tx_cp_rdat_atag[12]`, which has the 200 ps of a flop output. The
  flop's clock arrives 35 ps after that of the flop that the port delays count from, and the budget allows for 20 ps.
  The same path passes in `make sta`. Two layouts were tried with the tag checker's tighter budgets toward the
  coherent port: with no setup repair margin (-2.5 ps, the one of this release) and with 20 ps (-6.0 ps). Moving the
  read-data flops beside their pins with `pnr/flops.tcl` was not tried. The layout of the tag checker before those
  budgets was clean, and its joined timing then failed setup at WC by 22.1 ps on the role-gated `mc_rdat_ready`.
- Budgets toward the tag checker: the tag checker's ends of the ports that it shares with the coherent port leave
  1,100 ps to the coherent port, whose own ends keep the default budget (Timing, Budgets between units). They hold
  for the coherent port's layout of this release, as `make sta` shows, and a new layout of the coherent port must pass
  `make sta` again.
- Timing margins in synthesis: `make synth` meets 480 MHz only because synthesis aims at 85% of the period by its
  own estimate of the layout, which counts on the buffers and cell sizes that layout adds. At the full period
  (`make synth SYNTH_AIM=1`), on RTL that differed from this release's only in the replay unit, the whole design ended
  at -265.9 ps in the packer's take (Timing, Results). The packer alone with the unit constraints
  (`make synth TOP=qd_txpk SDC=pnr/qd_unit.sdc`) meets the clock by 24.8 ps, with six registers loaded by the take
  within the +100 ps that a path needs to be taken as safe (`held_pick_q` +24.8 ps to `stage_line_q` +95.7 ps).
- Unit outputs: in each unit's own synthesis with the unit constraints (`make synth TOP=<unit>
  SDC=pnr/qd_unit.sdc`), the outputs that leave a flop through an
  inverter end within 100 ps of their 200 ps budget, because the flop and its inverter take 120 to 140 ps: the
  transmit queues' views toward the packer in `qd_cport` (+83.8 ps), `qd_axib` (+81.6 ps) and `qd_strm` (+89.7 ps),
  and the tag cache's `tc_flt_evt` (+85.8 ps), `tc_tx_look_ready` (+88.3 ps), `tc_tx_acc_valid` and
  `tc_tx_done_valid` (+92.1 ps) and `tc_tx_done` (+97.1 ps). The coherent port's `cp_pk_valid[15:12]`, which the
  tag checker's pass flags gate between two ports, ends at +83.1 ps.
- Layout margins: the thinnest margins of the clean layouts of `make pnr` are the credit unit's setup at WC (+0.9 ps,
  on the select of its credit flags by the packer's registered debit) and the coherent port's hold at BC (+4.7 ps).
  The coherent port's layout needs a macro fence, a group of pins, a flop moved beside its pin and a setup repair
  margin of its own (Layout and sign-off, Flow settings). The joined timing of `make sta` leaves out the wires between
  units and the chip's clock tree. Its worst hold at WC, +33.2 ps inside `qd_axib`, is 7.1 ps below that of the
  previous release, because the AXI bridge's layout changed with its transmit queues.
- Home receive latency: a sync-mode checked write reaches `mc_req` 20 cycles after the last half of its flit, above
  the 8-cycle receive bound, because it is issued only after its tags are checked, which takes a tag cache lookup
  behind the tag checker's hazard check. Plain reads and writes take 6 cycles and a checked read 8.
  targets_latency_checked_write measures the checked write on its own and is listed in `dv/top/known_issues.txt`.
- Counters and interrupts in rare cases of one cycle: a fall of `phy_link_up` in the cycle in which a link reset
  starts is not counted in CNT_RETRAIN, a `LINK_CTRL` link reset written in the cycle of a fatal cause 1 to 4 is
  recorded with that cause and sets interrupt bit 0 although the link state specification lets the lowest cause number
  win, and CNT_PROTO_ERR counts the link resets that encoding errors and credit overflows cause (none when an
  uncorrectable replay-buffer error comes in the same cycle, because its cause wins). These came from reading the RTL
  against the register map and the link state specification, and no test shows them.
- Macro pins: every RAM of more than four macros drives its address, enable and write-data pins from copy registers,
  each driving at most 16 macro pins and no logic. The tag cache's check bits are the exception, encoded in the
  cycle of their write from the row registers of its pipeline, four macro pins a bit. In the replay buffer a write
  that meets the first read of a replay waits in the one-port wrapper until the replay's reads end, and the rule
  that a second write never arrives while one waits is asserted in simulation only. The tag checker's pick for the
  memory-controller port is registered for its payload RAM, so a checked read reaches that port two cycles after its
  lookup is picked, and a checked write two cycles after its result; no unit test checks that delay.
- Transmit queues: a refused entry at the packer's head blocks its source for the cycle before it is dropped, and a
  refused line stays in a data queue entry (six deep) until it reaches the head. No top-level throughput run
  refuses lines. The late refusal and patch inputs of the transmit queue are used only by the home's response and
  data queues, and its check and pass inputs only by the home's data queue.
- Credit tests: at the top level the pools C_REQ, C_WD and C_SNP cannot be spent to zero while the link runs,
  because the host runs out of its 256 identifiers first and keeps one snoop outside its queue, so credit_edges
  spends them after a software link reset and crdinit_take only fills them until the identifiers run out. No port
  shows whether the packer takes in the cycle of a CRD_INIT load, so crdinit_take sweeps the offset of the take
  around the load, and the credit checker's cover points `c_load_debit_c_req` to `c_load_debit_s_dat` count a
  debit that arrives in a pool's load cycle. Each point counts both dies together. In a run of crdinit_take alone
  every pool was hit, once by each die that can spend it. The host's C_SNP and the home's C_REQ and C_WD are never
  hit, because the peer advertises no entries for them. The tests count credits from the ports, which can miss an
  overdraw shorter than the return latency (about 8 cycles); the credit checkers cover that window.
- Three facts of the tag cache hold by construction only, with no assertion: the waiting table's registered fill
  equals the fill it replaced, its predecoded park tickets equal the tickets, and the range walker's registered busy
  flag equals the walker not being idle.
- The packer's arbitration is not fully work-conserving in one case: while a protocol with weight left has a line
  waiting, a protocol that has spent its weight gets at most two messages of a class into a flit, so a flit can
  leave room that the spent protocol could have filled (interface specification, Arbitration).
- With 170 cycles of memory latency the host port gets 1.974 lines a flit with every read checked (`dv/top`,
  tag_checked_slow_memory). The host's 256 outstanding reads then cover a read loop of about 258 cycles, about one
  read a cycle, so the two-die testbench cannot show the read-data buffer at the full read rate at that latency.
- A double error in a dirty line's directory entry loses the line's stores: its tag line is not known, so its
  granules cannot be held as damaged, and the fault record names the set only. A dirty word damaged when its bank's
  four entries of the damaged-word table are in use also falls back to the carve-out's older tags, with interrupt
  bit 13 and the not-held flag in its record, and so does every word but the lowest when one operation finds two or
  more new damaged dirty words in one tag line, because the table takes one new word an operation.
- The tag cache's fault report queue holds new lookups and walker steps while it holds more than 24 reports, so a
  burst of more than 24 double errors holds tag lookups. report_queue_full in `dv/unit/tagc` fills it past that
  level (29 reports) but not to its 64 entries, and the 64-entry bound rests on the reserve argument and an
  assertion, with no proof.
- Fault records of one line can reach the ring out of the home's order, because a checked read whose tag line is
  being fetched finds its fault after later requests to the line that did not wait (interface specification, Fault
  ring). No unit test checks the order of records through the tag checker.
- Tag cache scenario tests: copy_bound fails on its planted fault, but on the RTL only 6 read beats passed the
  waiting copy against a bound of 20, so it shows that the read data has no gaps, not that many reads are
  outstanding when the copy starts to wait. walk_drop_behind_miss catches a walker that acts on a held way through
  the memory model's rule that no tag line is written while its read is outstanding, not through corrupted data, and
  only its flush-invalidate walks can show a walker that acts on a pinned way. The 1,000-cycle bound on an answer
  from a fill is driven in simulation (fill_answer_bound, worst 843 cycles counted from the read data), not proved.
  The Murphi model of the tag cache leaves out the result lanes and their bound.
- AXI: read data of narrow bursts crosses the link two beats to a message, so a burst of 1-byte beats needs 32 times
  the link bandwidth of the bytes it moves. An exclusive access that makes more than one line request (a FIXED burst
  with more than 64 bytes of beats, for example, even to one address) is answered as an exclusive failure. At the top
  level, the rule that a burst taken in the cycle a link reset starts counts as taken before it is checked only in
  part, because no port shows that cycle (axi_reset_on_take), and the outcome of an EXOKAY whose B came back just
  before a link reset is accepted by axi_exclusive_link_reset but never occurred in its runs. The top-level check of
  the AW reopening after a link reset sees only old writes that still wait for W beats, because a write response
  queued inside the bridge is not visible at the ports.
- The sideband latency must stay within 700 cycles, and the sideband must take a message at least once in every 16
  cycles (interface specification, PHY and sideband), because a round after a retrain of one die takes five sideband
  crossings and must end within the resynchronization timeout of 4,096 cycles (finding T16).
- The low-power model (`dv/model/qd_lp.m`) checks safety only, with one request and one attempt a die, and a retrain
  of both dies resets its epoch to zero. A DRAINED queued as a drain is abandoned (finding T13) is also sent in the
  two-die testbench, where lp_nak_at_quiet checks that the peer drops it and that both dies return to the active
  state.
- The mutant table holds 39 rows: the first 30 were shared among the units that existed then, and the tag cache, the
  tag checker and the AXI bridge got three each when their tests first passed. One row (m41) is waived as
  equivalent under the AXI protocol. Rows whose lines went (m03, m07 to m10, m18, m25, m31, m35, m38, m44 and m47) or
  that did not build (m46 and m49) are kept as removed records and were drawn again (verification plan, Other checks).
- The order proofs of the receive queue, the tag checker's hazard tracker and the AXI burst table are bounded to 9,
  6 and 7 cycles, and the burst table proof takes bursts of two IDs only. The transmit queue's proof is unbounded
  at 4 entries only, and at 6 entries it is bounded to 12 cycles. A planted fault that grants into a full
  replay window leaves the window induction undecided, and only the bounded fill proof (140 cycles, no acks) fails
  on it. The credit checker stops checking a pool after the peer returns more credits than it holds (as
  fatal_credit does on purpose) until the next clear. The replay checker's a_no_reserved waives exactly two cycles
  after an uncorrectable read. `dv/mutants/plant.py` recognizes only Verilator's assertion messages, so a planted row
  that runs in the simulator cannot be scored (no row does), and it runs only testbenches, so it cannot score a
  proof. On this release it caught 23 of its 24 rows. In home_pass_early_unit the transmit queue's checker
  stops the cport testbench before the coherent port's checker fires, so that row no longer shows the port's
  checker catching the fault (formal proofs, Planted faults).
- `make -C dv/unit/prim lint`, which is not part of the test command, fails. Its slang pass enables every warning
  and stops on signed and unsigned operands mixed in the pointer sums of `qd_fifo_2w` and `qd_rqueue`, on packed
  arrays converted to vectors and on set but unread `unused_*` signals in the RAM copy wrappers, and on sign
  conversions and comparisons in the queue checkers. `make lint`, with the strictness and waivers of `lint/slang.f`,
  is clean on the whole design.
- `make elab` does not catch an index that a mask or a constant offset narrows inside an unrolled loop, so only `make
  equiv` finds such a read. The tag cache's replacement functions still read and write the tree by offset indexes,
  which neither check flags today.
- Built with the compiler's undefined-behaviour sanitizer, the two-die testbench reports a left shift of a negative
  value in the code that Verilator generates for `qd_tagc_bank`. Neither sanitizer reported anything in the
  testbench in the tests that were run.
- Line coverage counts only lines inside procedural blocks, and code of a unit instantiated more than once counts
  once. The simulator counts no coverage, so the figures come from the Verilator runs alone.
- `make model` runs three models, and every configuration passed on this release on two threads: the link model
  in 116 s (replay), 128 s (resync) and 10 s (one-sided), the low-power model in 90 s, and the tag cache model in
  150 s (lookups) and 155 s (walk), with its merged configuration finding its expected counterexample in 43 s. The
  tag cache's configuration with four lookups was seen to take 300 s on a machine loaded by other work, half of the
  600 s that `MODEL_TIMEOUT` allows a model.
- The simulator runs the two-die tests many times slower than Verilator, so it runs only the 13 tests of `SIM_TESTS`.
  credit_edges (about 50 minutes in the simulator) and nak_at_grant (about 14 minutes) run in Verilator only.
- The test command's run time is above the ten minutes aimed at for lint, test and elab. In a `.ci/run` on a clean
  clone of this release, on a machine with eight cores and only a short lint run beside it, the whole run took 35.2 minutes, of which
  the two-die testbench folder built with coverage counting took 1,164 s and mutants 773 s. The two-die folder's
  limit is 3,600 s.
