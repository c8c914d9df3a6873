# Quantock-D2D

Quantock-D2D is a die-to-die adapter for a 16-lane, 30.72 GT/s short-reach link. One design sits on both dies of a
package, and the strap `role_home` selects the host or the home role. It carries a coherent memory protocol in
256-byte flits with a CRC-32 per half and go-back-N replay, at one flit every two cycles of a 480 MHz clock.

```
          host die                                                   home die
 +-----------------------------+                       +-----------------------------+
 | requester   +-----------+   |                       |   +-----------+  memory     |
 | port -----> | qd_cport  |   |                       |   | qd_cport  |  controller |
 |  rq_*  <--- | queues    |   |                       |   | queues    | <---> mc_*  |
 |             +-----------+   |                       |   +-----------+             |
 |    qd_txpk |      ^ qd_rxup |                       | qd_txpk |      ^ qd_rxup    |
 |            v      |         |                       |         v      |            |
 |  qd_rply  qd_crc  qd_crd    |   PHY 1,024 bits/cycle|  qd_rply  qd_crc  qd_crd    |
 |        qd_lsm  ---------------------------------------- qd_lsm                     |
 |                 ---------------------------------------                            |
 |  qd_flt (APB4, irq)         |   sideband 32 bits    |  qd_flt (APB4, irq)         |
 +-----------------------------+                       +-----------------------------+
```

## Features

- Host and home roles from one RTL design, selected by a strap.
- Coherent requester port (host) and memory-controller port (home), two messages a cycle on requests, responses and
  data, 256 outstanding requests, tag fields carried end to end.
- Slot packer with weighted, credit-gated round robin, paired half-slot messages, lines straddling flits and an idle
  fast path.
- Unpacker with speculative slot decode, straddled-line reassembly and credit-return reporting.
- Two-stage CRC-32 generator and checker, 1,024 bits a cycle, with the ack and NAK inserted in the last stage.
- Link state machine with repeated parameter exchange, resynchronization in epochs, credit initialization, retrain
  and link reset, and an x8 framing mode.
- APB4 registers with error counters and an interrupt; the C header is `sw/qd_regs.h`.

The interface is specified in `doc/interface.rst`, the design in `doc/design.rst`, the link states in
`doc/link_states.rst` and the design review in `doc/design_review.rst`.

## Building and testing

The test command is:

```
make lint test elab
```

`make lint` runs Verilator `-Wall` and slang on the simulation and synthesis builds. `make test` runs every unit
testbench in `dv/unit` and the two-die testbench in `dv/top`. `make elab` has synthesis read the whole design and
fail on latches, combinational loops and undriven or multiply driven nets. `make synth` synthesizes the design for
ASAP7 at 480 MHz, and `make model` runs the Murphi models (not part of CI). The tools that run each step, and their
versions, are listed in `tools/README.rst`. `.ci/run` installs what CI needs and runs the test command.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Idle latency, port to PHY transmit | at most 6 cycles | to be measured | `make test` (`dv/top`, latency) |
| Idle latency, last received half to port | at most 8 cycles | to be measured | `make test` (`dv/top`, latency) |

## Known issues

- The AXI4 bridge, the stream unit, the tag checker, the tag cache and the fault ring are not built. Their ports are
  present and held idle.
- Low-power entry and exit are not built.
