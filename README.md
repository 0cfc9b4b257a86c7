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
  counters. Byte strobes on read-write registers, full-word commands, and
  register selection by address bits [11:2], so byte and halfword stores work.
  The ID register carries the version (0x50524710 for 1.0). C header in
  sw/prg_regs.h.
- Parameters ACCOUNTS (4 to 64), INSTRUMENTS (256 to 4096), OPEN_ORDERS (512
  to 8192), each a power of two. Elaboration stops with a message on any other
  value. The default build is 16, 1024 and 4096.

The interface specification (doc/interface.rst) gives the record layouts,
ports, timing model, reject reasons and register map. The design notes are in
doc/design.rst, the layout notes in doc/layout.rst, the test plan in
doc/verification.rst and the design review in doc/design_review.rst. Changes
are listed in CHANGES.md.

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
| `make lint` | Verilator -Wall and slang on the default build, Verible format check, and the parameter range checks |
| `make elab` | Yosys reads the whole design; no latch, loop, undriven or multiply driven net |
| `make test` | unit testbenches (dv/unit) and top-level cocotb tests (dv/tests) on six parameter sets, with coverage collected |
| `make coverage` | line and branch coverage from the data `make test` left, 90% required, and the interaction bins |
| `make formal` | SymbiYosys proofs at small sizes, and the same properties in Verilator |
| `make mutants` | 60 deliberate one-line RTL faults in two draws, each run against its test on a copy |
| `make synth` | OpenROAD flow synthesis of the default build on ASAP7 and a timing report |
| `make test-macros` | smoke test with the RAM wrappers mapped to ASAP7 macro models |
| `make pnr` | place and route of the small build (4, 256, 512) and its sign-off checks |
| `make pnr-default-place` | the default build through placement, with its setup slack |
| `make gls` | the reset check from X and the smoke test on the routed small build in Icarus |

`make synth`, `make pnr`, `make pnr-default-place` and `make gls` take from
many minutes to hours and are not part of CI.

Tools: Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys,
OpenROAD flow scripts, Icarus Verilog, cocotb 2.1.0 and cocotbext-axi 0.1.28.

## Measured results

RESULTS_TABLE

## Known issues

KNOWN_ISSUES
