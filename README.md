# Balonne-RDT

Balonne-RDT is a receiver-driven message transport engine for one endpoint of a
400 Gb/s interconnect. It keeps the transport state of 1,024 inbound and 1,024
outbound messages of up to 1 MiB, grants the eight inbound messages with the fewest
remaining bytes (SRPT), and sends its own messages in SRPT order as their receivers
grant them. Payload never enters the engine: it sees 64-byte transport headers, issues
verdicts and payload descriptors to the packet buffer and DMA neighbours, and reads
commands from and writes completions to rings in host memory.

The RTL is Verilog-2005 for one 533 MHz clock on ASAP7. The testbench is cocotb with a
Python model of both endpoints and the fabric.

```
                 s_axis_rx_hdr                                  m_axis_rx_desc
                      |                                               ^
                      v                                               |
              +---------------+  ops   +----------------+  events  +-------+
              |    receive    |------->| inbound state  |<-------->| grant |
              |  classifier   |<-------|  rows, bitmaps |   ops    | sched |
              | peers, lookup | release+----------------+          +-------+
              +---------------+           |         |
                 |  control from peers    |         | control requests
                 v                        v         v
              +----------------+  sends  +--------------+   m_axis_tx_hdr
   commands ->|   outbound     |<------->|   transmit   |-->  m_axis_tx_desc
              |    table       | results |   scheduler  |
              +----------------+         +--------------+
                 ^        |                    ^
                 |        | completions        | arms, expiries
              +------------------+          +-------------+
   s_axil --->|  host interface  |--> m_axi |  timer wheel|
              +------------------+          +-------------+
```

## Documents

| Document | Contents |
|---|---|
| [doc/spec.rst](doc/spec.rst) | block specification: wire protocol, rules, units |
| [doc/interface.rst](doc/interface.rst) | ports, registers, descriptors, rings, reset |
| [doc/design_review.rst](doc/design_review.rst) | review findings and the tests that cover them |
| [doc/test_plan.rst](doc/test_plan.rst) | tests and cover points |
| [doc/known_issues.rst](doc/known_issues.rst) | failing tests, missed targets, features not built |
| [sw/include/bln_rdt_regs.h](sw/include/bln_rdt_regs.h) | register header for software |
| [tools/README.rst](tools/README.rst) | which tool runs each step, and their versions |

## Build and test

The test command, which `.ci/run` also calls, is:

```
make ci
```

It runs `lint` (Verilator and slang), `elab` (synthesis lint of the whole design),
`formal`, `test` (every unit and top-level cocotb test on the simulator), `mutants` and
`coverage` with its shorter set (`COVERAGE_SET=ci`, which leaves out the two-engine
runs and the five longest top-level runs; `make coverage` runs them all). Other targets, outside CI: `make synth`, `make pnr`, `make model`,
`make power`, `make equiv-synth` and `make equiv-mutants`. The tools each target uses are listed in [tools/README.rst](tools/README.rst).

The whole engine (about 330,000 cells) is too large for the layout flow, so `make pnr`
lays it out unit by unit at full size: classifier, inbound state, grant scheduler,
outbound table, transmit scheduler, timer wheel and host interface. All units share one
configuration (`pnr/config.mk`) and one constraints file (`pnr/constraints.sdc`). Each
unit is synthesized with the same clock gating as `make synth`, so the laid-out netlists
are the gated ones whose power `make power` measures. Every wire between units has an
arrival time in the constraints, and the output delay of its driver and the input delay
of its receiver add up to one period. A unit passes when every net is routed, the router
reports no DRC violation, the worst setup and hold slack at the slow (WC) and fast (BC)
corners are not negative at 533 MHz, and the equivalence checker proves the routed
netlist equal to the unit's RTL. `make pnr-<unit>` runs one unit. `make pnr-assembled`
then times the engine assembled from the routed units, each with its own parasitics, and
the top level's own logic synthesized around them with no wires of its own. It uses an
ideal clock, as a balanced top-level tree would give, and times the paths between units
and through the top level, leaving the engine's own ports to the unit layouts. `make pnr-gate` replays the whole synthesized
netlist from unknown values against the full-load power workload and checks that every
control output is known after reset.

## Features

- Wire protocol of its own (doc/spec.rst): a 64-byte header, DATA, GRANT, RESEND, ACK
  and BUSY, incarnations on both sides, 32-bit message numbers with a 2,048-MSN
  window per peer for exactly-once delivery, and attempt numbers that tie each
  refusal to the attempt it answers.
- Receive classifier: header checks with a counter per malformed reason, peer windows
  kept as 64-bit words (one peer row and one seen word touched per header), two-bank
  hashed lookup with a 16-entry overflow CAM, allocation and refusal with BUSY,
  single-packet messages finished in one pass, posted table writes so that a header is
  taken every cycle, no wait on a full completion ring, and a stateless answer to a PROBE of an unseen message that asks
  for its first packet only when the PROBE travelled in line with that packet.
- Inbound state: one operation a cycle through posted row and bitmap writes, 256-bit
  packet bitmaps, RESEND ranges of exact holes asked for only
  after silence and drain evidence from the downlink's priority levels, a forced
  one-packet RESEND, retransmitted at priority 7, once a deferral has lasted twice the
  resend timeout, resend timer with rounds, abort with tombstones.
- Grant scheduler: SRPT over up to 1,024 inbound messages, eight active in sorted
  registers, a pipelined heap of 2,047 places, grants paced by window and quantum so
  that every register value grants each message to its end, priorities by rank.
- Outbound table and transmit scheduler: command intake and live lanes, sender SRPT in
  which a larger message sends at most one packet while a smaller one is sendable,
  unscheduled allowance, retransmission of RESEND ranges only below the offset sent at
  least 32 ticks ago (a send guard against copies of packets still on their way), BUSY
  NOT_SENT, backoff and probes, a give-up measured from the take of the last answer or
  the end of the last backoff, put off once while the engine's outputs hold the message's
  packets and bounded by a limit past which no answer counts and nothing is sent, ended
  slots that wait for completion room without stopping the engine, TX completions
  written only after the command's descriptors have left, a final PROBE before a message
  ends for lack of room, and an arbiter with a minimum share for data in which control
  headers never wait for descriptor room.
- Timer wheel of 256 buckets that visits only non-empty ones, with a late list that
  serves a deadline already passed at the next pass.
- Host interface: AXI4-Lite registers, command and completion rings over a 256-bit AXI4
  master with several bursts in flight, interrupt with a threshold.

What does not work yet is in [doc/known_issues.rst](doc/known_issues.rst).

## Measured results

Figures from the last runs on the build machine, against the requirements' targets.
Synthesis figures are estimates of layout made by synthesis. Layout figures come from
the router, unit by unit.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| DATA headers a cycle each way, 256-byte messages, two engines sending to each other, 90% ready on every output | 0.366 | 0.388 to 0.392 | `make test-throughput-256` |
| Receive input, DATA headers a cycle: 16-packet messages from 10 peers back to back, every output ready | 1 (one header a cycle, less one for each of the 50 slot releases: 0.941) | 0.948 | `make test-ports-rx-input-rate-a` |
| Receive input and output, DATA headers a cycle each way: 256-byte DATA from 64 peers in random order beside the engine's own 256-byte sends, 90% ready on every output | 0.366 | 0.371 taken, 0.381 sent | `make test-ports-rx-input-rate-b` |
| Classifier, DATA headers a cycle when every header writes another peer's row, all even ids (the worst case) | 1 | 0.519 | `make test-classifier` |
| Receiver downlink utilization, SRPT incast, after warmup | 0.95 | 0.979 | `make test-incast-srpt` |
| Granted set equal to the model's after every grant decision | every decision | 331 changes, all equal | `make test-incast-srpt` |
| Retransmitted bytes over dropped bytes, incast at full load | 1.25 | 1.00 | `make test-loss-incast` |
| Retransmitted bytes over dropped bytes, incast at 0.9 load | 1.25 | 1.00 | `make test-loss-incast-light` |
| Retransmitted bytes with nothing dropped, every incast test | 0 | 0 | `make test-incast-srpt` and the other incast targets |
| Registers written in a 10,000-cycle idle window | none | none | `make test-idle-window` |
| Classifier, single-packet DATA and ACK headers a cycle | 0.73 | 1.000 | `make test-classifier` |
| Heap operations a cycle, back to back | 0.5 | 0.500 | `make test-heap` |
| Worst setup slack of each unit alone, slow corner, 533 MHz | 0 ps | +1 ps (host interface) | `make synth` |
| Worst setup slack of the whole design, flat | 0 ps | +38 ps | `make synth` (`synth-top`) |
| Dynamic power at 10% load over full load, on the synthesized netlist with the clock gating of the laid-out units | 0.25 | 0.178 (3.618 mW over 20.378 mW) | `make power` |
| Layout of each unit at 533 MHz, WC and BC, routed, no DRC, equivalent | every unit | every unit, see below | `make pnr` (`pnr-<unit>`) |
| Assembled engine, paths between units and through the top level, WC and BC | no negative slack | setup +159.8 and +1,030.4 ps, hold +62.8 and +17.6 ps | `make pnr` (`pnr-assembled`) |
| Heap at eight entries: extract returns the minimum, no entry lost or duplicated | proof | unbounded at 15 places with 1-bit keys, 2-bit arrivals and 1-bit slots, and bounded to 19 cycles at full widths | `make formal` |
| Free lists and grant active set, small sizes | proof | unbounded | `make formal` |
| Timer wheel, armed timers never lost, a passed deadline served at the next pass | proof | unbounded at four links and four buckets | `make formal` |
| Protocol and pipeline models, two endpoints, lossy reordering channel | no error or deadlock, each run within 300 s | all five runs pass on the present models, the longest in 133 s on 3 threads; the protocol runs are reduced sizes (known issues) | `make model` |

Layout of each unit at full size, slack in ps at 533 MHz, every net routed, no router
DRC violation, and the routed netlist proved equal to the unit's RTL. Each unit is laid
out from a netlist with the clock gates of `make synth`, against the port budgets of
`pnr/constraints.sdc`. The inbound state, outbound table and transmit scheduler use the
sparser floorplan of `pnr/config.mk`. The rows come from one `make pnr-<unit>` call for
each unit on the final RTL, and the assembled figures above from `make pnr-assembled` on
those layouts.

| Unit | Cells | Macros | Setup WC | Hold WC | Setup BC | Hold BC |
|---|---|---|---|---|---|---|
| classifier | 45,360 | 48 | +90.7 | +15.2 | +301.3 | +11.8 |
| inbound state | 36,932 | 8 | +129.5 | +13.9 | +348.1 | +10.3 |
| grant scheduler | 71,932 | 9 | +178.0 | +25.8 | +294.0 | +14.2 |
| outbound table | 103,384 | 24 | +91.5 | +29.7 | +213.1 | +15.8 |
| transmit scheduler | 74,798 | 9 | +86.3 | +30.9 | +369.1 | +16.2 |
| timer wheel | 24,037 | 1 | +154.1 | +19.1 | +264.3 | +17.0 |
| host interface | 28,807 | 1 | +188.6 | +12.4 | +276.4 | +13.8 |

The synthesized netlist of the whole design, started from unknown values, replays the
full-load power workload with every output bit equal to the RTL run wherever the RTL
run knows it, and all 16 control outputs are known after reset (the check of
`make pnr-gate`, run on the netlist and traces of the last `make power`).

| Sign-off check | Target | Measured | Make target |
|---|---|---|---|
| Line and branch coverage of rtl/, CI's set of 67 runs | 90% each | 99.4% and 97.8% | `make coverage COVERAGE_SET=ci` |
| Test-plan cover bins hit, CI's set | every bin | 118 of 118 | `make coverage COVERAGE_SET=ci` |
| Mutants killed | all but two waived | 28 of 30, the other two waived as proved equivalent | `make mutants`, `make equiv-mutants` |
| CI from an empty home folder | half an hour | 17 min 4 s on 8 cores with nothing else running (an earlier run on another machine took 40 min 6 s, known issues), 5 known failing tests listed, 343 MB left under build/ | `.ci/run` |

What the numbers leave out is in [doc/known_issues.rst](doc/known_issues.rst).
