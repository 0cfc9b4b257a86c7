# Albany-PTR

Albany-PTR is an inline pre-trade risk gate for a low-latency trading network
adapter. It sits between the strategy logic and the order-entry TCP engine and
checks every 64-byte order against limits, reference prices, the position
ledger, the open-order table and rate limits. Each order leaves exactly 12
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

## Features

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
  counters. C header in sw/prg_regs.h.
- Parameters ACCOUNTS (4 to 64), INSTRUMENTS (256 to 4096), OPEN_ORDERS (512
  to 8192). The default build is 16, 1024 and 4096.

The interface specification (doc/interface.rst) gives the record layouts,
ports, timing model, reject reasons and register map. The design notes are in
doc/design.rst, the test plan in doc/verification.rst and the design review in
doc/design_review.rst.

## Running

The test command, which CI runs from `.ci/run` after installing the Python
packages in dv/requirements.txt:

```
make lint elab test coverage formal mutants
```

| Target | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default build, Verible format check |
| `make elab` | Yosys reads the whole design; no latch, loop, undriven or multiply driven net |
| `make test` | unit testbenches (dv/unit) and top-level cocotb tests (dv/tests) on five parameter sets |
| `make coverage` | line and branch coverage of the RTL from all tests, 90% required |
| `make formal` | SymbiYosys proofs at small sizes, and the same properties in Verilator |
| `make mutants` | 60 deliberate one-line RTL faults in two draws, each run against its test on a copy |
| `make synth` | OpenROAD flow synthesis of the default build on ASAP7 and a timing report |
| `make test-macros` | smoke test with the RAM wrappers mapped to ASAP7 macro models |

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys,
OpenROAD flow scripts, cocotb 2.1.0 and cocotbext-axi 0.1.28.

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Latency, passed orders | exactly 12 ready cycles | 12 for every order (6,412 orders) | `make test` |
| Latency, rejected orders | exactly 12 ready cycles | 12 for every order (13,469 orders) | `make test` |
| Sustained order rate, reports at one per four cycles | one order per four cycles | 0.250 orders per cycle (1,500 orders in 6,002 cycles), small and default builds | `make test` |
| Order tready low while both outputs are ready | never | 0 of 194,018 cycles | `make test` |
| RTL line coverage | 90% | 100.0% (1153 of 1153) | `make coverage` |
| RTL branch coverage | 90% | 100.0% (439 of 439) | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost, progress | 15 of 15 tasks pass, every proof unbounded: FIFO, egress and ingress (abc pdr), ledger entry forwarding, open-order row forwarding, tag ownership and token tracking (k-induction) | `make formal` |
| Mutants killed | every row killed, at most two waived | 59 of 60 killed, one waived (M41, not observable at the ports) | `make mutants` |
| Worst setup slack, slow corner, 360 MHz, default build | 0 ps or more | +669.7 ps (synthesis with pre-placement buffering, no wire load) | `make synth` |
| Cells and macros, default build | - | 139,777 cells, 13,925 flops, 440 fakeregfile_128x64 and 40 fakeram7_256x32 | `make synth` |

The synthesis figures come from the netlist before placement. Each ledger read
address bit drives 384 macro pins, so the timing script buffers the design in
memory before it reports. Wire delay after placement will reduce these margins,
and the tightest path is the one from the output treadys to `o_order_tready`.

## Known issues

- `make pnr` (place and route at reduced sizes, and the gate-level test from
  X) has not been built or run, so timing after placement is unknown.
- At the top level, ledger and open-order state is compared with the model
  through debug reads at quiet points and at the end of each test, not after
  every event. The unit testbenches of prg_ledger and prg_oot compare every
  commit, and the model checks its own invariants after every commit.
- The largest parameter set (64, 4096, 8192) runs only the smoke and
  throughput tests, on request (`python3 dv/run.py --sets max`), because its
  build and initialisation are slow. CI runs the other five sets.
- No proof covers prg_top as a whole.
- At the default size the ledger maps to 384 register-file macros with a
  128-to-1 read mux. This is large, and its floorplan has not been tried.
