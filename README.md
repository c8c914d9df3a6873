# Quantock-D2D

Quantock-D2D is a die-to-die adapter for a 16-lane, 30.72 GT/s short-reach link. One design sits on both dies of a
package, and the strap `role_home` selects the host or the home role. It carries a coherent memory protocol, AXI4
and 512-bit streams in 256-byte flits with a CRC-32 per half and go-back-N replay, at one flit every two cycles of a
480 MHz clock. On the home die it checks the 4-bit memory tags of every 16-byte granule through a 64 KB tag cache
in front of a tag carve-out in DRAM.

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
  tag lookups a cycle, read data held until its tag result is known, adapter-made completions for suppressed writes,
  tag stores and damaged tags, and fault records with the requester, pointer and allocation tags.
- Home tag cache of 1,024 tag lines in 128 sets of 8 ways: four set banks, SECDED on the stored tags, 16 miss
  buffers, nibble-valid masks, allocation without a fill for stores, merge on fill, a write-back buffer that fills
  partial victims before writing them, and flush and invalidate by address range beside traffic.
- AXI4 subordinate and manager ports on both dies, 256-bit data and 64 IDs: FIXED, INCR and WRAP bursts of every
  size and length split into 64-byte line requests, write strobes packed into byte masks, per-ID order with no order
  across IDs, one R and one W beat a cycle, SLVERR for unsupported bursts and for bursts cut by a link reset, and AR
  and AW reopened apart after a link reset, each once the older bursts of its own side are answered.
- 512-bit stream ports on both dies with packet order, byte counts on last beats, and an abort beat that ends a
  packet cut by a link reset.
- Slot packer that takes every source in one cycle, up to four messages of each class in a flit, with weighted,
  credit-gated round robin over the three protocols and the coherent and AXI channels, paired half-slot messages,
  lines straddling flits, credit-only flits and an idle fast path.
- Unpacker with slot decode overlapped with the CRC check, straddled-line reassembly that survives replays, and
  credit-return reporting.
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
verification plan in `doc/verification.rst` and the formal proofs in `doc/formal.rst`.

## Building and testing

The test command is:

```
make lint test elab coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis builds. `make test` runs every unit
testbench in `dv/unit` and the two-die testbench in `dv/top`, each in Verilator and in the simulator. `make elab` has
synthesis read the whole design and fail on latches, combinational loops and undriven or multiply driven nets.
`make coverage` merges the line, branch and cover point counts of the Verilator runs of every testbench, reports
them for each unit under `rtl/` and in total, and fails when line or branch coverage is below 90% or a cover point
is never hit. When `coverage` is among the goals, `make test` builds its Verilator testbenches with coverage
counting, so each testbench is built and run once; the exclusions and their reasons are in `dv/cov/exclusions.txt`.
`make formal` proves queue order, credit conservation, the replay window, the replay timeout and the hazard
tracker's order with SymbiYosys on the harnesses in `formal/`, and fails on any proof that fails or stays undecided.
`make mutants` runs the table of deliberate test bugs in `dv/mutants`, each against its test in quick mode, and
after a passed `make test` in the same call it skips the runs of the unchanged tests. `make synth` synthesizes the
design for ASAP7 at 480 MHz, and `make model` runs the Murphi models of the link, low power and the tag cache
pipeline in `dv/model`; neither is part of CI. The release is signed off with four more targets, which are not part of CI
either. `make pnr` lays the design out unit by unit, because the whole design has about 680,000 cells: each unit is
synthesized alone and placed and routed with the stock OpenROAD flow on ASAP7, from one flow configuration and one
set of constraints in `pnr/`, and checked at the slow and fast corners. `make eqcheck` proves each routed unit equal
to its RTL. `make gls` runs five top-level tests with both dies as netlists of the whole design, and `make xcheck`
starts two netlist dies from unknown values and checks that every control output is known after reset. The
settings, the run times and the results are described in Layout and sign-off (`doc/layout.rst`). The tools that run each step, and their versions, are listed in
`tools/README.rst`. `.ci/run` installs what CI needs and runs the test
command.

In `dv/top` the simulator's pass is built and run beside the Verilator passes, and the tests and target checks share
one pool of `PAR` runs (six by default). The runner starts the longest tests first, by the seconds listed for each
test in `dv/top/test_seconds.txt` (Verilator) and `dv/top/sim_test_seconds.txt` (simulator). A test that is not
listed there starts ahead of the others, so add a line for each new test once you have timed it.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle latency, port to PHY transmit, worst over both flit phases | at most 6 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| Idle latency, last received half to port | at most 8 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| All 64-byte reads home to host, lines per flit at the host port | at least 2.85 | 3.000 | `make test` (`dv/top`, targets_throughput) |
| Goodput with 1 flit in 1,000 corrupted each way, 30 cycles of PHY latency, 20 of memory latency | at least 95% | 95.5% | `make test` (`dv/top`, targets_goodput) |
| 16-byte tag stores over 1 MB, then a flush: tag-line reads, and tag-line writes per 128 granules | no reads, at most 1 write | 0 reads, 1.0 write | `make test` (`dv/top`, targets_tag_flush) |
| All 64-byte reads home to host, every read checked in sync mode, lines per flit at the host port | at least 2.85 | 2.000 | `make test` (`dv/top`, targets_tag_checked_throughput) |
| Checked reads on sequential lines at the memory controller, tag checker with the tag cache, lines a cycle | at least 1.43 | 1.413 to 1.440 | `make test` (`dv/unit/tagxc`) |
| Reads home to host at x8 against x16, lines a cycle at the host port | about half | 0.750 against 1.500 | `make test` (`dv/top`, degrade_retrain_credits) |
| AXI W and R beats, and stream beats each way, with the link to themselves | one a cycle | 1.000 | `make test` (`dv/top`, targets_axi_rate) |
| Tag lookups a cycle on sequential hits, tag cache alone | at least 1.43, the read rate of 2.85 lines a flit | 2.000 | `make test` (`dv/unit/tagc`) |
| Worst setup slack at 480 MHz, ASAP7 slow corner, whole design | 0 ps or more | -124.7 ps | `make synth` |
| Units laid out with every net routed, no router DRC violation and no negative setup or hold slack at the slow and fast corners | 12 of 12 | 9 of 12 (2 not run to the end) | `make pnr` |
| Routed units proved equal to their RTL | every unit | 9 of 9 routed | `make eqcheck` |
| Top-level tests on the netlist of the whole design, both dies | pass | 5 of 5 passed | `make gls` |
| Control outputs known after reset from unknown values, netlist, 2,000 cycles | every one | every one | `make xcheck` |
| Line coverage of `rtl/`, every testbench merged | at least 90% | 99.6% (2,251 of 2,260 lines) | `make coverage` |
| Branch coverage of `rtl/`, every testbench merged | at least 90% | 99.5% (1,313 of 1,320 branches) | `make coverage` |
| Cover points of the checkers and the corner cases | every one hit | 29 of 29 | `make coverage` |

Line coverage counts the source lines that Verilator's line points span, and a line is covered when each of its
points was hit in some testbench. Verilator places no line points on continuous assignments, so those are not
counted. The figures for each unit, from the same run, are:

| Unit | Lines | Branches |
| --- | --- | --- |
| AXI bridge (`qd_axib`) | 100.0% (237 of 237) | 100.0% (142 of 142) |
| Coherent port (`qd_cport`) | 100.0% (96 of 96) | 100.0% (108 of 108) |
| CRC (`qd_crc`) | 100.0% (12 of 12) | 100.0% (16 of 16) |
| Credits (`qd_crd`) | 100.0% (55 of 55) | 100.0% (12 of 12) |
| Fault ring and registers (`qd_flt`) | 96.4% (160 of 166) | 98.1% (51 of 52) |
| Link state machine (`qd_lsm`) | 99.0% (286 of 289) | 98.1% (151 of 154) |
| Primitives (`rtl/prim`) | 100.0% (111 of 111) | 100.0% (72 of 72) |
| Replay (`qd_rply`) | 100.0% (121 of 121) | 100.0% (64 of 64) |
| Unpacker (`qd_rxup`) | 100.0% (195 of 195) | 100.0% (86 of 86) |
| Streams (`qd_strm`) | 100.0% (26 of 26) | 100.0% (24 of 24) |
| Tag cache (`qd_tagc`) | 100.0% (481 of 481) | 99.7% (301 of 302) |
| Tag checker (`qd_tagx`) | 100.0% (112 of 112) | 100.0% (106 of 106) |
| Top level (`qd_top`) | 100.0% (24 of 24) | 100.0% (8 of 8) |
| Packer (`qd_txpk`) | 100.0% (335 of 335) | 98.9% (172 of 174) |

## Known issues

- Timing: the clock is missed at the slow corner. The whole design's worst setup slack in the last run of `make synth`
  is -124.7 ps (down from -885.5 ps), and `doc/timing.rst` lists the failing paths by unit with the fixes not yet made. Alone, the tag
  cache meets the clock with 77.0 ps to spare at the default effort (35.2 ps at high effort), the tag checker with
  65.8 ps, the AXI bridge with 47.3 ps and the coherent port with 11.8 ps, so the last two are short of the 50 ps
  kept for the whole design's wire load. The worst path moves between runs of nearly the same RTL. These figures
  come from synthesis, and the layout of each unit is described under Layout below.
- Checked reads miss their throughput target: with every read checked in sync mode the host port gets 2.000 lines a
  flit against 2.85 (`dv/top`, targets_tag_checked_throughput), and the tag checker with the tag cache passes 1.413
  to 1.440 checked reads a cycle to the memory controller against 1.43 (`dv/unit/tagxc`, which passes in Verilator
  and fails in the simulator's run, so the folder is listed). Lookups that wait for a tag-line fill are answered
  from the merged line, but every read still holds its tracker entry until its lookup returns, and sequential reads
  miss once a tag line. With the 40-cycle tag-line memory of the two-die testbench, 64 entries cover about one read a
  cycle.
- The protocols' shares of the home's flits follow the reset weights (4, 2 and 2), but not a weight of 1 for the
  coherent protocol beside 2 for AXI and stream (0.38 of the messages against 0.20) or beside 15 (0.23 against 0.03),
  because a protocol that has spent its weight still fills the half-slots that the lines of the others leave in a
  take (`dv/top`, targets_axi_share). A weight-1 protocol is not starved (at most 27 flits apart, bound 32). After a
  retrain with every class backlogged the host's flits carry four of each backlogged class. The AXI classes carry
  four a flit only from a queued backlog, because their ports deliver one message a cycle.
- Read data keeps its order through the tag checker, so a read whose lookup waits for a tag-line fill holds back the
  read data behind it. The tag-line memory must therefore never wait on the memory-controller port, and its read
  data must come at least a cycle after the request (interface specification, Tag-line port). Reserving read-data
  space before a checked read is issued would remove the first rule and is not built.
- The tag cache's directory and nibble-valid masks carry no code (only the stored tags have SECDED), and a dirty word
  damaged by a double error and never looked up is filled from the carve-out at its eviction or flush without being
  counted. Findings T4 and T5 of the design review. No test makes a lookup answered from a fill meet a damaged word.
- A range command can report done while a write-back still waits, when a lookup that was already in the tag path at
  the command misses later and evicts a partial dirty line (finding T15), so wait for the write-back buffer to
  drain before you move the carve-out. Answers from a merged tag line take only result lanes that hits leave free,
  with no bound on the wait (T17), and a write-back copy waiting on tag-line read data has no bound either (T20).
- A pop of an empty fault ring in the cycle of a new record has no stated outcome (finding T19).
- The AXI bridge reads whole 64-byte lines at the manager port, so read-sensitive locations must not sit behind it.
  The specification does not say on which side of a link reset a burst falls when it is taken in the cycle the
  reset cuts it. The top-level check of the AW reopening after a link reset sees only old writes that still wait
  for W beats, because a write response queued inside the bridge is not visible at the ports.
- The sideband latency must stay within 700 cycles, and the sideband must take a message at least once in every 16
  cycles (interface specification, PHY and sideband), because a round after a retrain of one die takes five sideband
  crossings and must end within the resynchronization timeout. At these limits the round leaves about 372 of the
  4,096 cycles for the main band (finding T16), and the limits were tested at x16 only.
- The low-power model (`dv/model/qd_lp.m`) checks safety only, with one request and one attempt a die, and a retrain
  of both dies resets its epoch to zero. A stale DRAINED of an abandoned drain (finding T13) is covered by the model
  only.
- The two tag cache scenarios written for the faults that the Murphi model and a random test found
  (walk_drop_behind_miss and writeback_turn_in_step in `dv/unit/tagc`) pass, but were not seen to fail on the RTL
  from before the fixes, so they are not shown to catch those faults.
- The mutant table holds 39 rows: the first 30 were shared among the units that existed then, and the tag cache, the
  tag checker and the AXI bridge got three each when their tests first passed. One row (m41) is waived as
  equivalent under the AXI protocol.
- The order proofs of the receive queue and the tag checker's hazard tracker are bounded to 9 and 6 cycles, a planted
  fault that grants into a full replay window leaves the window proof undecided rather than failed, and the AXI bridge's per-ID order
  has no formal proof. The concurrent versions of the proofs in `dv/chk` run in every top-level test but were not
  shown to fail on a planted fault. The credit checker stops checking a pool after the peer returns more credits
  than it holds (as fatal_credit does on purpose) until the next clear.
- Line coverage counts only lines inside procedural blocks, and code of a unit instantiated more than once counts
  once. The simulator counts no coverage, so the figures come from the Verilator runs alone.
- `make model` runs three models. Each script finished in under five minutes on two or three threads, so the whole
  target takes about ten.
- The test command took 22.6 minutes in `.ci/run` on a clean clone, on eight cores with nothing else running, above
  the ten minutes aimed at for lint, test and elab and near the half hour aimed at with coverage, formal and
  mutants. In that run the two-die testbench folder, built with coverage counting, took 656 s, the longest unit
  folder (`dv/unit/pkrx`) 342 s, and the mutant runs 598 s. The mutant runs of the top level rebuild the testbench
  three times.
- Layout: `make pnr` fails. In its last runs `qd_txpk`, `qd_rxup`, `qd_crc`, `qd_lsm`, `qd_crd`, `qd_flt`, `qd_rply`,
  `qd_axib` and `qd_tagx` were clean at both corners, and `make eqcheck` proved all nine equal to their RTL. `qd_strm`
  keeps 6 router DRC violations after 20 iterations at the pins of its `fakeregfile_128x64` macros, whose view puts
  its M4 power stripes 0.024 µm inside the pins. The likely fix is a corrected view of the macro. `qd_cport` and
  `qd_tagc` were not run to the end. Layout and sign-off (`doc/layout.rst`) gives the figures and what was tried.
