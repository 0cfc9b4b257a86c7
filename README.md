# Albany-PTR

This repository holds two blocks of a low-latency trading network adapter,
each usable alone: the pre-trade risk gate (prg_top, released as 1.0.1) and
the order-entry TCP engine that follows it (prg_oe_top, in development). Both
run on one clock with a target of 360 MHz on ASAP7.

## Pre-trade risk gate

The gate sits inline between the strategy logic and the order-entry TCP
engine and checks every 64-byte order against limits, reference prices, the
position ledger, the open-order table and rate limits. Each order leaves exactly 12
ready cycles after its first beat, unchanged on the forward stream or as a
one-beat reject record with a reason code, whether it passes or not.
Execution reports from the session layer update the ledger and the open-order
table. Everything runs on one clock (target 360 MHz on ASAP7).

```
                 +-------------+  beats, first/last marks   +-----------------+
 order in  ----->| prg_ingress |--------------------------->| prg_egress      |-----> forward out
 report in ----->|  framing,   |                            |  delay line,    |-----> reject out
                 |  report     |--- events, stages 4..7 -+  |  output reg,    |
                 |  queue      |                         |  |  advance        |
                 +-------------+                         |  +-----------------+
                       | beat-0 fields                   |          ^ verdict at stage 7
                       v                                 v          |
 ref port  ----->+----------+  limits, prices  +-----------------+  |
                 | prg_ref  |----------------->| prg_check       |--+
                 +----------+                  |  final verdict  |<----- i_kill
                                               +-----------------+
                                                 ^       ^      ^
                            +---------+  key  +------------+  +----------+
                            | prg_oot |------>| prg_ledger |  | prg_rate |
                            +---------+       +------------+  +----------+

 AXI4-Lite <-----> prg_csr: registers, table commands, counters, debug reads
```

### Features

- Orders: 128-bit AXI4-Stream, four beats, all checked fields in beat 0.
  Framing (truncated, over-long, gapped), version, length, account,
  instrument, side and zero quantity are checked on entry.
- Checks: kill switch (pin and register), account kill, instrument halt,
  reference price present, price collar, maximum quantity, absolute notional
  from a pipelined 32x32 signed multiply, duplicate token, open-order table
  full, ledger saturation, long and short worst-case exposure, per-account and
  global token buckets. One reason code per cause with a fixed priority.
- Exactly 12 ready cycles from first beat to output for pass and reject, with
  independent backpressure on the two output streams.
- Commit sequence: orders and reports share one in-order sequence with
  forwarding in the ledger (by entry) and the open-order table (by whole row),
  so every order sees every earlier order and every report accepted before it.
- Limit tables with a shadow bank, atomic COMMIT and background refresh;
  reference-price side port.
- Registers: control and status, table commands, debug reads of ledger entries
  and open-order sets, ledger restore after reset, per-reason and per-report
  counters. Byte strobes on read-write registers, full-word commands, and
  register selection by address bits [11:2], so byte and halfword stores work.
  The ID register carries the version (0x50524711 for 1.0.1). A read samples
  the registers in the cycle after its address handshake. C header in
  sw/prg_regs.h.
- Parameters ACCOUNTS (4 to 64), INSTRUMENTS (256 to 4096), OPEN_ORDERS (512
  to 8192), each a power of two. Elaboration stops with a message on any other
  value. The default build is 16, 1024 and 4096.

The interface specification (doc/interface.rst) gives the record layouts,
ports, timing model, reject reasons and register map. The design notes are in
doc/design.rst, the layout notes in doc/layout.rst, the test plan in
doc/verification.rst and the design review in doc/design_review.rst. Changes
are listed in CHANGES.md.

## Order-entry TCP engine

The engine carries order messages to exchange gateways over TCP connections
that software has opened, and hands each connection's received bytes back to
the session layer. One message of 1 to 256 bytes is one segment. A message
marked speculative is sent before its verdict is known: the verdict arrives on
its own port, and a cancelled message's frame ends with the MAC's abort mark,
so the exchange never sees it and it takes no sequence space. With the risk
gate as the verdict source, an order's frame starts 10 cycles earlier on an
idle engine than if it waited for the gate's output.

```
                  +------------+ start, beats, end  +-------------+  payload words
 message in  ---->| prg_oe_txin|------------------->| prg_oe_txbuf|-----------------+
 verdict in  ---->|  checks,   |                    |  send buffer|                 |
                  |  sum,      |-- verdict table -+ |  rings,     |                 v
                  |  verdicts  |                  | |  heads      |        +----------------+
                  +------------+                  | +-------------+        | prg_oe_txframe |---> MAC transmit
                                                  |        | heads         |  headers,      |
                                                  |        v               |  checksums,    |<--- host transmit
                                                  +-->+-------------+ grant|  abort mark    |
                                                      | prg_oe_sched|----->+----------------+
                                                      +-------------+          | frame done
                                                        ^  sequence fields     v
                  +---------------+ summaries    +-------------+ <-------------+
 MAC receive ---->| prg_oe_rxparse|------------->| prg_oe_conn |
                  |  checks, match|              |  connection |
                  |  app and host |              |  table      |
                  |  FIFOs        |              +-------------+
                  +---------------+                     | decisions
                        |  FIFO words                   v
                        +------------------------>+--------------+---> app receive
                                                  | prg_oe_rxout |
                                                  +--------------+---> host receive

 AXI4-Lite <-----> prg_oe_csr: connection setup and commands, timers, counters, interrupts
```

### Features

- Message input: 128-bit AXI4-Stream with connection, length and speculative
  flag in tuser. Length, connection, room, gap, short and long messages are
  checked, and a failed message is dropped whole and counted, never half
  sent. A per-connection ready output tells the source where there is room.
- Speculative transmit: verdicts bound by position to speculative first
  beats, a verdict table registered once at the port, and the abort mark
  driven through one multiplexer from it, so a verdict VERDICT_LATENCY cycles
  after the first beat is in time. Late verdicts abort the frame and keep the
  message queued.
- Frames: Ethernet II, IPv4 and TCP headers with both checksums, payload
  realigned behind the 54-byte header, gapless MAC transmit stream with the
  next frame granted during the previous one's tail, pure ACKs and host
  frames of up to 95 beats (longer ones are discarded and counted).
- Sequence rules in one unit: a granted pointer beside snd_nxt so
  back-to-back frames of one connection carry the right numbers, rollback on
  abort, the pending-ACK clear only at a good end that carried the current
  rcv_nxt, an owed ACK sent ahead of new messages after an aborted frame that
  left the ACK pending, ACK processing and the peer's scaled window.
- Loss recovery: a retransmission timer per connection with backoff and a
  retry limit, go-back of every sent message from snd_una to the recover
  point, fast retransmission at the third duplicate ACK, and window probes
  while the head message does not fit the peer's window. Resends are read from
  the send buffer with their first sequence numbers and never carry a
  cancelled or unpassed speculative message, and the send buffer tells the
  scheduler exactly while resends are owed, so a connection's new messages go
  after them and no later.
- Connection lifecycle: OPEN, DRAIN and ABORT commands, peer reset by a RST at
  rcv_nxt, failure at the retry limit, and reopening with a new generation, so
  that nothing of a closed generation acts on the reopened connection. Every
  accepted message ends acknowledged, cancelled or discarded, each counted.
- Receive: header and checksum checks, FCS mark, four-tuple match against
  every connection at once, separate app and host FIFOs so a stalled host
  stream never blocks exchange traffic, in-order delivery with trimming of old
  bytes, and an immediate ACK for out-of-order, old and unacceptable segments.
  Host receive frames carry the FCS mark and a cut mark on their last beat.
  RST, SYN and FIN follow RFC 5961, and truncated, oversize and damaged frames
  have stated outcomes and counters.
- Registers: connection setup and commands, VERDICT_LATENCY, retransmission
  timeout and limits, 45 counters of messages, frames, recovery and drops by
  reason, eight interrupt causes, and each connection's state, timer and live
  sequence fields. C header in sw/prg_oe_regs.h.
- Parameters CONNECTIONS (4 to 32) and SEND_BUFFER (2048 to 16384 bytes per
  connection), each a power of two. The default build is 8 and 4096.

The interface specification is doc/oe_interface.rst. The design notes are in
doc/oe_design.rst, the protocol model notes in doc/oe_model.rst, the test plan
in doc/oe_verification.rst, the synthesis figures in doc/layout.rst, and the
engine's review findings in doc/design_review.rst.

## Running

The test command, which CI runs through `.ci/run` after installing the Python
packages in dv/requirements.txt:

```
make lint elab test coverage formal mutants
```

`.ci/run` runs these targets one at a time and ends with one line,
`N passed, N failed`, that adds up the checks of all of them.

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default builds of both blocks (and the engine's smallest and largest), Verible format check, and the parameter range checks of both |
| `make elab` | Yosys reads each block whole; no latch, loop, undriven or multiply driven net |
| `make test` | the gate's unit testbenches (dv/unit) and top-level tests (dv/tests) on six parameter sets, the engine's unit testbenches (dv/oe_unit) and top-level tests (dv/oe) on five parameter sets, all with coverage collected, and the gate in front of the engine (dv/adapter) |
| `make coverage` | line and branch coverage of the gate and, counted apart, of the engine from the data `make test` left, 90% required for each, the gate's interaction bins and the engine's cover points |
| `make formal` | SymbiYosys proofs of the gate and of five engine units at small sizes, and the same properties in Verilator |
| `make mutants` | the gate's 59 deliberate one-line RTL faults in two draws and the engine's 30, each run against its test on a copy |
| `make synth` | OpenROAD flow synthesis of the gate's default build on ASAP7 and a timing report |
| `make synth-oe` | the same for the engine's default build, with its own constraints and path classes |
| `make model` | the engine's Murphi protocol models under rumur (installed with apt when missing) |
| `make test-macros` | smoke test with the RAM wrappers mapped to ASAP7 macro models |
| `make pnr` | place and route of the small build (4, 256, 512) unit by unit, and the sign-off checks of every unit |
| `make pnr-cross` | timing of the paths between units on prg_top assembled from the routed units (also run by `make pnr`) |
| `make pnr-default-place` | the default build through placement, with its setup slack |
| `make gls` | the reset check from X and the smoke test in Icarus on prg_top built from the routed unit netlists |
| `make gls-sdf-slow`, `make gls-sdf-fast` | the same two tests with the routed delays of every unit at the slow or fast corner, at 360 MHz |

`make synth`, `make synth-oe`, `make model`, `make pnr`, `make pnr-cross`,
`make pnr-default-place` and the gate-level targets take from many minutes to
hours and are not part of CI.

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys,
OpenROAD flow scripts, Icarus Verilog, rumur, cocotb 2.1.0, cocotbext-axi
0.1.28 and scapy 2.8.0 (the engine's testbench takes frame layouts and
checksums from it as an independent implementation).

## Measured results

The figures below come from runs on this tree. The latest `.ci/run` ran on a
clean clone with an empty HOME and its default jobs (TEST_JOBS=8,
FORMAL_JOBS=4, MUTANT_JOBS=8) on an 8-core machine, and every step passed:
682 passed, 0 failed, 1 known issue (an engine cover point below its
minimum). The gate's rows marked 1.0 are from the 1.0 release run and were
not measured again.

### Pre-trade risk gate

| Result | Target | Measured | Make target |
|---|---|---|---|
| Latency, passed orders | exactly 12 ready cycles | 12 for every order (12,342 orders) | `make test` |
| Latency, rejected orders | exactly 12 ready cycles | 12 for every order (26,578 orders) | `make test` |
| Sustained order rate, reports at one per four cycles | one order per four cycles | 0.250 orders per cycle (1,500 orders in 6,002 cycles) on the small, default and largest builds | `make test` |
| Order tready low while both outputs are ready | never | 0 of 390,342 cycles | `make test` |
| Ledger, open-order and bucket state after every event | equal to the model's | 79,980 commits compared, every ledger, open-order and bucket write equal, in every top-level test on all six sets (4 more commits fell into a reset and were not compared) (1.0) | `make test` |
| Top-level and unit tests | all pass | 109 passed, 0 failed (91 in the top-level runner over six parameter sets, model self-tests included, and 18 unit runs) | `make test` |
| RTL line coverage | 90% | 100.0% (1209 of 1209, two elaboration-only lines excluded) | `make coverage` |
| RTL branch coverage | 90% | 100.0% (457 of 457) | `make coverage` |
| Interaction bins (event pairs by key and set, reject reason by stall, corner cases) | every reachable bin hit | 919 of 919 reachable bins hit, the rarest 11 times, 169 listed as unreachable with their reasons, every bin at least 10 times | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost, progress | 15 of 15 proof tasks (10 proofs and 5 cover tasks) and 6 of 6 Verilator runs pass, every proof unbounded: FIFO, egress and ingress (abc pdr), ledger entry forwarding, open-order row forwarding, tag ownership and token tracking (k-induction), at the sizes in the test plan; 36 of 36 pieces of both blocks in the latest `.ci/run` | `make formal` |
| Mutants | every row killed, at most two waived | 58 of 59 killed by their named test, one waived (M41, not observable at the ports); 58 killed and M41 waived again in the latest `.ci/run` | `make mutants` |
| CI run | aim 30 minutes, limit 60 for both blocks | 682 passed, 0 failed, 1 known issue, in 51 minutes (3,044 s), of which 28 minutes (1,696 s) were the 89 mutant rows at eight jobs and 19 minutes (1,164 s) `make test` | `.ci/run` |
| Worst setup slack, slow corner, 360 MHz, default build | 0 ps or more | +578.7 ps after synthesis (on o_order_tready), hold +27.1 ps, TNS 0, with pre-placement buffering and no wire load | `make synth` |
| Cells and macros, default build | - | 107,202 cells, 14,344 flops, 440 fakeregfile_128x64 and 40 fakeram7_256x32 | `make synth` |
| Setup and hold slack after route, small build unit by unit, both corners | 0 ps or more | all eight units met: worst setup +164.0 ps (slow corner) and +401.9 ps (fast), worst hold +20.0 ps (slow) and +17.5 ps (fast), TNS 0 | `make pnr` |
| Router DRC violations and unrouted nets, small build unit by unit | none | none in any of the eight units | `make pnr` |
| Setup and hold slack between units, small build, both corners | 0 ps or more | worst setup +246.4 ps (slow corner) and +594.6 ps (fast), worst hold +133.1 ps (slow) and +80.8 ps (fast), TNS 0, with zero wire on prg_top's nets | `make pnr-cross` |
| Gate-level reset check from X and smoke test | pass | pass with the routed netlists of all eight units | `make gls` |
| Gate-level reset check and smoke test with routed delays, 360 MHz | pass | pass at the slow and the fast corner with the routed delays of all eight units | `make gls-sdf-slow`, `make gls-sdf-fast` |
| Setup slack after placement, default build | 0 ps or more | no figure for 1.0.1: global placement did not converge in two runs. Best figure, on the 1.0 tree: -7.1 ps after detailed placement, TNS -11.3 ps on 2 endpoints, from i_csr_araddr to the register block's read data (placement parasitics, ideal clock, before setup repair), a path that 1.0.1 cuts with the registered read address | `make pnr-default-place` |

doc/layout.rst gives the layout settings, the unit port budgets and the
figures of every unit in full.

### Order-entry TCP engine

The test, coverage and formal figures come from the latest `.ci/run` on this
tree, on the default set (8 connections, 4,096 bytes) unless the row says
otherwise.

| Result | Target | Measured | Make target |
|---|---|---|---|
| 64-byte message, idle engine, first beat in to frame's first beat | at most 4 cycles | 4 cycles | `make test` |
| Speculative 64-byte message, VERDICT_LATENCY 12 | at most 6 cycles | 6 cycles | `make test` |
| Idle cycles between frames, MAC ready, messages queued | none | 0 | `make test` |
| Message input stalls while the connection has room | none | 0 of 1,021 cycles | `make test` |
| Receive path, 64- to 1,518-byte frames back to back, app stream ready | one beat per cycle, nothing dropped | 0 of 300 frames dropped (15,544 beats in 15,547 cycles) | `make test` |
| Frame's last beat in to the segment's first payload beat out | at most 4 cycles | 4 cycles | `make test` |
| Wait of an eligible connection frame, every connection and the host saturated | at most the specification's bound (558, 1,018 and 3,778 cycles at 4, 8 and 32 connections) | 556, 1,016 and 3,776 cycles (connection bench) | `make test` |
| Gate in front of the engine, idle engine: order's first beat to its frame's first beat | about ten cycles earlier than after the gate (plan) | 6 cycles speculative, 16 after the gate, 10 earlier | `make test` |
| Protocol models | no error, each run under five minutes | 9 runs (messages: transmit, receive, lifecycle, drain; pipeline: transmit, receive, retransmit, lifecycle, lifecycle with receive), 0.25 to 4.5 million states each, no error, 20 to 223 s each | `make model` |
| Loss recovery under peer impairments, five sets | every stream and counter equal to the model's | 33 random runs, 1,818 impairments applied (loss, duplication, reordering, corruption, delay, closed windows, dropped ACKs, 20 peer resets): 3,238 retransmission frames, 413 fast retransmissions, 302 timeouts and 97 window probes, all runs equal to the model | `make test` |
| Late verdicts | frame aborted, message kept, counted | 2,083 frames aborted for a late verdict over the tests that print counters, 1,089 messages sent again after a pass and 994 discarded after a cancel | `make test` |
| Owed ACK, speculative messages cancelled after their grant with peer data arriving | the next frame granted after an aborted frame carries the ACK | 60 aborted frames alone and 70 beside other traffic that owed an ACK, each answered; longest answer to a segment 99 cycles (bound 1,080) | `make test` |
| New message after a go-back | after the resends before it, within the scheduling bound | 10 cycles after the last resend's first beat (bound 1,018), also with part of the go-back acknowledged and with duplicate ACKs | `make test` |
| Unit and top-level tests, five parameter sets | all pass | 430 passed, 0 failed, no known issue: 123 unit runs (dv/oe_unit), 303 in the top-level runner with the model self-tests (dv/oe), 4 gate-in-front runs (dv/adapter) | `make test` |
| RTL line coverage | 90% | 99.9% (2,366 of 2,368, two elaboration-only lines excluded) | `make coverage` |
| RTL branch coverage | 90% | 99.6% (796 of 799) | `make coverage` |
| Cover points (requests that meet, corner cases) | at least 10 hits each | 31 of 32 at 10 or more; cover_expiry_meets_ack (5) below, listed as a known issue | `make coverage` |
| Mutants | every row killed, at most two waived | 30 rows (19 control, 11 data once the lines were read): 28 killed by their named test, 2 waived with reasons (OE05, OE07, states of the send buffer that no input reaches). In the latest `.ci/run` 28 were killed and OE05 and OE07 survived as waived. Every row still finds its line in the current RTL | `make mutants` |
| Formal proofs | ordering, nothing lost or duplicated, progress | 10 of 10 tasks (5 proofs and 5 cover tasks) and 5 of 5 Verilator runs pass, within the latest `.ci/run`, whose formal step passed 36 of 36 pieces of both blocks in 183 s with four jobs: receive FIFO, scheduler and MAC output register unbounded (abc pdr), the connection table's send sequence fields unbounded (k-induction), verdict queue bounded at 13 cycles (abc bmc3), at 4 connections | `make formal` |
| Setup slack, slow corner, 360 MHz, default build | 0 ps or more | +154.4 ps after synthesis (on `o_msg_tready` from `i_rst_n`, against its 800 ps budget; the abort mark on `o_mac_tx_tuser` +324.7 ps), hold +7.25 ps before repair, TNS 0, no wires | `make synth-oe` |
| Setup and hold slack after route, both corners | 0 ps or more | no routed layout: two runs at 4 connections of 2,048 bytes (106,709 cells) stopped in detailed placement after clock tree synthesis; best figure -183.3 ps setup at the slow corner after clock tree synthesis on `o_mac_tx_tuser` (placement parasitics), on the RTL before the owed ACK and the host marks | `make pnr-oe` |
| Cells and macros, default build | - | 133,651 cells, 17,180 flops, 52 fakeregfile_128x64 | `make synth-oe` |

## Known issues

### Pre-trade risk gate

- The default build has no setup figure after placement for 1.0.1. Its
  global placement was run twice on this tree and converged neither time:
  after the sixth routability pass inflated the cells by 48.7% the overflow
  stayed between 0.42 and 0.55 for thousands of iterations, and both runs
  were stopped (after about three hours and after 2 hours 50 minutes). The
  best figure is from the 1.0 tree, which missed setup after placement by
  7.1 ps at the slow corner (TNS -11.3 ps, 2 endpoints) before any setup
  repair, on the two paths from `i_csr_araddr` to the read data register
  that 1.0.1 cuts by registering the read address (that path now has
  +1,600.4 ps after synthesis). Earlier attempts missed by 4,068.7 ps on the
  ledger's read multiplexer, since rebuilt with a select flop per row of
  tiles, and by 58.5 ps on the advance enable into the ledger's read
  addresses. Placement without the routability passes was not tried.
- The advance enable is the tightest path of the design. It starts at the
  output treadys after 800 ps of input delay and reaches about 14,000 flops
  and every RAM strobe within the cycle. Between the units of the small build
  its worst path keeps +246.4 ps with zero wire on prg_top's nets, but on an
  earlier ledger layout it kept only +55.1 ps, and 20 fF more made that
  negative. Registering the treadys would change the timing seen at the
  ports, and has not been done.
- `make pnr` lays out the small build unit by unit. The small build as a
  whole does not route in 23 GB (its detailed routing was stopped at
  24.0 GB). `make pnr-cross` times the paths between units on the assembled
  unit layouts, but prg_top's own nets have no layout and are timed with zero
  wire, and the clock reaches every unit's tree at the same time. The only
  figure with top-level wires is from the whole small build at global
  routing (+119.4 ps setup, +27.2 ps hold), made on an older tree.
- Icarus does not run timing checks, so the gate-level runs with routed
  delays show a setup or hold violation only where it changes a value that
  the two tests compare. Between the units they have no wire delay, and
  prg_top's own assertions are not compiled at gate level. A run that stalls
  fails only at the smoke test's cycle budget, after about three and a half
  hours with delays. `make gls` runs without delays, so a failure there alone
  could be a race between clock trees of unequal depth rather than a design
  bug.
- No proof covers prg_top as a whole, and the ledger and open-order proofs
  run at sizes below the parameter range (see the test plan).
- The reference model accepts either LEDGER_WRITE answer when an event's
  slot or its commit is in the cycle before BVALID, where the specification
  gives OKAY for the slot and SLVERR for the commit. It requires SLVERR for
  a commit that writes a ledger entry two cycles before BVALID, but no test
  is built to place one there: test_review.restore_after_reset steps its
  events two cycles apart and sends only events that write no ledger entry
  (orders rejected by the kill switch and acks of an unknown token).
- The pair phase of test_random reads the model's state (live tokens, free
  ways and the bins hit so far) to steer its stimulus, so what it sends
  depends on the model as well as on its seed.
- Each mutant runs against one test on the small set only. M41 (the reset
  value of a forwarding match register, not observable at the ports) is
  waived, not proved equivalent.

### Order-entry TCP engine

- The latest `.ci/run` took 51 minutes, well over the aim of 30 and under
  the limit of 60 that this README sets for both blocks: 19 minutes of
  `make test`, with the engine's tests on coverage builds, and 28 minutes of
  mutants at eight jobs, where the connsched rows run the whole bench. The
  rows were not moved to shorter tests. An earlier run of the same steps on
  this machine took 72 minutes, past the limit.
- The engine has no routed layout. Two runs of `make pnr-oe` (the whole
  engine at 4 connections of 2,048 bytes, 106,709 cells) stopped in detailed
  placement after clock tree synthesis, the first on a clock buffer between
  the macros, the second after hold repair had inserted 17,587 buffers for
  inputs captured straight into flops and macro pins. The best figure is
  -183.3 ps of setup at the slow corner after clock tree synthesis, on
  `o_mac_tx_tuser` from the verdict table (see the layout notes, Order-entry
  engine layout). Both runs were on the RTL before the owed ACK, the resend
  flag and the host marks. There is no gate-level run of the engine.
- The engine has formal proofs of five units only, the verdict queue's bounded
  at 13 cycles. Three branch arms of its RTL are not taken (see the engine's
  test plan, Coverage).
- prg_oe_conn and prg_oe_sched were written while the pipeline model was
  still being finished, and their retransmission and lifecycle logic while
  the models were being extended to those rules. The models' cases (the
  window taken from every ACK that advances snd_una, the end of an unresolved
  frame, the release rule, the timer after a same-cycle frame end, the close
  of a frame whose last beat is already offered and the end of a drain with
  an ACK pending) were folded in after the first commits. The models cover
  one connection, one close and one reopen, and leave out the retry limit,
  backoff, FIN and probes in the pipeline model (see the protocol model
  notes).
- A close in the cycle in which a frame's last beat is first offered reaches
  `o_mac_tx_tuser` beside the verdict table's multiplexer, from the command
  and segment registers and, for a failure or a drain end, from the timer's
  registered tick state through a few gates and the retry-limit compare.
  With the tick close added, its slack after synthesis went from +385.8 ps
  to +324.7 ps, and its worst path now starts at the timer's registered
  retry count. Registering a "retries past k" vector a cycle ahead, or the
  retry limit itself, would take the compare out; neither was built.
  Every earlier close arrives as a registered flag.
- The generation field is two bits. Frame ends and segments of a closed
  generation are marked stale at the close itself, so a reopen cannot be
  confused with them, but message end events carry no generation and rely on
  the message in progress being dropped in the cycle after its close.
- A cancel that arrives while a granted frame waits behind a long frame still
  sends that frame with the abort mark. The gate-in-front test saw such
  frames start 4 to 9 cycles after the cancel was known.
- After a speculative frame ends, the next frame of the same connection
  starts 4 to 10 cycles later, because the connection is blocked until the
  frame's end has been applied. The MAC idles meanwhile if no other
  connection has work.
- The speculative gain holds only while the wire has room. With one 64-byte
  order every four cycles the 8-beat frames oversubscribe the MAC, and the
  aborted frames of rejected orders take wire time too, so in the gate-in-front
  test the median gain fell to 2 cycles at the default size and to 6 cycles
  later at the small size.
- prg_oe_csr (648 lines of logic), prg_oe_conn (634) and prg_oe_txbuf_walk
  (633) are over the guide of about 600 lines.
- The reference model is looser than the specification in three places. It
  judges a DRAIN or ABORT of a connection that closed by itself as if the
  check could come up to four cycles before BVALID (the specification says
  the cycle before), it accepts either answer to a setup register write with
  no strobe to a live connection (the specification says SLVERR), and it
  places a peer reset anywhere from one to eight cycles after the RST's last
  beat rather than in the third, and compares SND_UNA and SND_WND loosely
  after a close that meets a segment. A fault inside those margins would
  pass the top-level tests.
- The specification does not state when AWREADY and WREADY are high or how
  many cycles a write takes to BVALID (the tests measure two).
- LOCAL_MAC, LOCAL_IP and IP_CONFIG must not be written while a connection is
  established, because the checksum parts of frame headers are prepared up to
  two cycles ahead.
