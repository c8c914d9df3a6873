# Quantock-D2D

Quantock-D2D is a die-to-die adapter for a 16-lane, 30.72 GT/s short-reach link. One design sits on both dies of a
package, and the strap `role_home` selects the host or the home role. It carries a coherent memory protocol in
256-byte flits with a CRC-32 per half and go-back-N replay, at one flit every two cycles of a 480 MHz clock.

```
           host die                                                    home die
 +------------------------------+                      +------------------------------+
 |  requester     +----------+  |                      |  +----------+   +---------+  |
 |  port rq_* <-> | qd_cport |  |                      |  | qd_cport |<->| qd_tagx |<-+-> mc_*
 |                +----------+  |                      |  +----------+   +---------+  |
 |                              |                      |  qd_tagc <-> tag lines tl_*  |
 |          qd_txpk |    ^ qd_rxup                     qd_txpk |    ^ qd_rxup          |
 |                  v    |      |                      |       v    |                 |
 |     qd_crd   qd_rply  qd_crc |   PHY, 1,024 bits    |  qd_rply  qd_crc   qd_crd     |
 |                  qd_lsm <----+--- each way a cycle -+---> qd_lsm                    |
 |                         <----+--- sideband 32 bits -+--->                           |
 |  qd_flt: APB4, irq           |                      |  qd_flt: APB4, irq           |
 +------------------------------+                      +------------------------------+
```

## Features

- Host and home roles from one RTL design, selected by a strap.
- Coherent requester port (host) and memory-controller port (home): two messages a cycle on requests, responses and
  data, 256 outstanding requests, 64 snoops, tag fields carried end to end, error completion of every outstanding
  request and snoop after a link reset.
- Slot packer with weighted, credit-gated round robin, paired half-slot messages, lines straddling flits, credit-only
  flits and an idle fast path.
- Unpacker with slot decode overlapped with the CRC check, straddled-line reassembly that survives replays, and
  credit-return reporting.
- Two-stage CRC-32 generator and checker, 1,024 bits a cycle, with the ack and NAK inserted in the last stage.
- Replay unit with a 64-flit replay buffer in a one-port RAM with SECDED, ack in every flit, one NAK per error
  episode, replay timer and retrain escalation.
- Link state machine with repeated parameter exchange, resynchronization rounds with epochs, credit initialization
  that survives retrains, retrain, link reset, and x8 framing.
- Home tag checker in sync and async modes: a 64-entry same-line hazard tracker taking two requests a cycle, two
  tag lookups a cycle, read data held until its tag result is known, adapter-made completions for suppressed writes,
  tag stores and damaged tags, and fault records with the requester, pointer and allocation tags.
- Tag registers, a 64-record fault ring with an overflow count, tag counters and interrupts.
- APB4 registers with error counters and an interrupt; the C header is `sw/qd_regs.h`.

You can find the ports, flit format and registers in `doc/interface.rst`, the design in `doc/design.rst`, the link
states in `doc/link_states.rst`, the design review in `doc/design_review.rst` and the timing in `doc/timing.rst`.

## Building and testing

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis builds. `make test` runs every unit
testbench in `dv/unit` and the two-die testbench in `dv/top`, each in Verilator and in the simulator. `make elab` has
synthesis read the whole design and fail on latches, combinational loops and undriven or multiply driven nets.
`make mutants` runs the table of deliberate test bugs in `dv/mutants`. `make synth` synthesizes the design for ASAP7
at 480 MHz, and `make model` runs the Murphi models in `dv/model`; neither is part of CI. The tools that run each
step, and their versions, are listed in `tools/README.rst`. `.ci/run` installs what CI needs and runs the test
command.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle latency, port to PHY transmit, worst over both flit phases | at most 6 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| Idle latency, last received half to port | at most 8 cycles | 6 cycles | `make test` (`dv/top`, targets_latency) |
| All 64-byte reads home to host, lines per flit at the host port | at least 2.85 | 3.000 | `make test` (`dv/top`, targets_throughput) |
| Goodput with 1 flit in 1,000 corrupted each way, 30 cycles of PHY latency, 20 of memory latency | at least 95% | 95.5% | `make test` (`dv/top`, targets_goodput) |
| 16-byte tag stores over 1 MB, then a flush: tag-line reads, and tag-line writes per 128 granules | no reads, at most 1 write | 0 reads, 1.0 write | `make test` (`dv/top`, targets_tag_flush) |
| All 64-byte reads home to host, every read checked in sync mode, lines per flit at the host port | at least 2.85 | 1.828 | `make test` (`dv/top`, targets_tag_checked_throughput) |
| Worst setup slack at 480 MHz, ASAP7 slow corner | 0 ps or more | -121.9 ps | `make synth` |
| Worst setup slack of the tag checker alone, same corner | 0 ps or more | 14.2 ps | `make synth TOP=qd_tagx` |
| Checked reads reaching the memory controller, tag checker with a tag cache model | at least 1.43 a cycle | 2.0 | `make test` (`dv/unit/tagx`) |

## Known issues

- Timing: the clock is missed at the slow corner by 121.9 ps in the last run of `make synth` (best run -21.7 ps),
  on paths through the credit unit, the home's completion input and the packer. `doc/timing.rst` lists them with
  the fixes not yet made. Placement and routing were not run.
- No NAK is sent for a flit lost while the peer's replay buffer fills, and the peer recovers by its replay timer
  (`dv/top` tests full_buffer_ack and full_buffer_timer).
- A flit carries at most four messages in all, because the packer takes at most two messages a cycle, so a flit of
  mixed small messages is not filled.
- An uncorrectable replay-buffer error cannot be provoked from the ports, so only the replay unit's own testbench
  covers it.
- The AXI4 bridge and the stream unit are not built. Their ports are present and held idle, and their message kinds
  are rejected as encoding errors.
- Checked reads over sequential lines reach the memory controller at about 0.9 a cycle instead of 1.43 when the
  tag checker runs with the tag cache (`dv/unit/tagxc`), because every read holds its tracker entry until its
  lookup returns and lookups that wait for a tag-line fill take 50 cycles on average. In the two-die testbench the
  host port then gets 1.828 lines per flit with every read checked (`dv/top`, targets_tag_checked_throughput).
- Read data keeps its order through the tag checker, so a read whose lookup waits for a tag-line fill holds back the
  read data behind it.
- Low-power entry and exit are not built. Lane degrade is only the x8 framing, which no top-level test runs.
- A second Murphi model, run outside the project, found that a SEQ_SYNC held on the sideband for longer than about
  192 acknowledged flits (about 400 cycles at x16), while only one die retrains, can fall back inside the sender's
  window and free flits that the peer never accepted. The fix (send the ack of the SEQ_SYNC number until the peer's
  SEQ_SYNC of the same round is taken) is not made, and the interface specification sets no limit on sideband latency.
- `make mutants` is not run by CI yet. In its quick mode, with the tests already passed, all 30 rows were killed;
  m28 after the top-level counters test gained a check of unmapped register offsets.
- Line and branch coverage, formal proofs and the layout flow are not run.
