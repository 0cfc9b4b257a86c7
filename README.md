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

The figures below come from runs on this tree unless the note under the
table says otherwise. Test figures are from one `.ci/run` on a clean clone with an empty HOME, on an 8-core
machine shared with a layout run.

| Result | Target | Measured | Make target |
|---|---|---|---|
| Latency, passed orders | exactly 12 ready cycles | 12 for every order (11,080 orders) | `make test` |
| Latency, rejected orders | exactly 12 ready cycles | 12 for every order (15,327 orders) | `make test` |
| Sustained order rate, reports at one per four cycles | one order per four cycles | 0.250 orders per cycle (1,500 orders in 6,002 cycles) on the small, default and largest builds | `make test` |
| Order tready low while both outputs are ready | never | 0 of 252,799 cycles | `make test` |
| Ledger and open-order state after every event | equal to the model's | 44,059 commits compared, every ledger and open-order write equal, in every top-level test on all six sets | `make test` |
| Top-level and unit tests | all pass | 91 passed, 0 failed (77 in the top-level runner over six parameter sets, model self-tests included, and 14 unit runs) | `make test` |
| RTL line coverage | 90% | 100.0% (1177 of 1177) | `make coverage` |
| RTL branch coverage | 90% | 100.0% (449 of 449) | `make coverage` |
| Interaction bins (event pairs by key and set, reject reason by stall, corner cases) | every reachable bin hit | 919 of 919 reachable bins hit, 169 listed as unreachable with their reasons | `make coverage` |
| Formal proofs | ordering, ownership, nothing lost, progress | 15 of 15 proof tasks pass, every proof unbounded: FIFO, egress and ingress (abc pdr), ledger entry forwarding, open-order row forwarding, tag ownership and token tracking (k-induction), at the sizes in the test plan | `make formal` |
| Mutants | every row killed, at most two waived | 59 of 60 killed by their named test, one waived (M41, not observable at the ports); 60 passed, 0 failed | `make mutants` |
| CI run | - | 184 passed, 0 failed in 33 minutes (aim 30, limit 60), with the machine shared | `.ci/run` |
| Worst setup slack, slow corner, 360 MHz, default build | 0 ps or more | +644.9 ps after synthesis, with pre-placement buffering and no wire load | `make synth` |
| Cells and macros, default build | - | 139,832 cells, 13,928 flops, 440 fakeregfile_128x64 and 40 fakeram7_256x32 | `make synth` |
| Setup and hold slack after route, small build, both corners | 0 ps or more | not reached, because detailed routing ran out of memory (see known issues) | `make pnr` |
| Setup slack after global route, small build, worst corner | 0 ps or more | +119.4 ps, TNS 0 (global-route parasitics, not extracted) | `make pnr` (stages up to global route) |
| Hold slack after global route, small build, worst corner | 0 ps or more | +27.2 ps, TNS 0 | `make pnr` (stages up to global route) |
| Small build after global route | - | 91,625 cell instances with tap cells, 42 macros, 64,195 um2 core, 37.2% utilization, 97.1 mW at default activity, no routing overflow | `make pnr` (stages up to global route) |
| Gate-level reset check from X and smoke test | pass | pass on the synthesized netlist and on the netlist after clock tree synthesis; not run on a routed netlist | `make gls` (on those netlists) |
| Setup slack after placement, default build | 0 ps or more | not reached (see known issues) | `make pnr-default-place` |

The layout figures were measured on the tree before the register block gained
write strobes and word decoding. Those changes touch only the register block,
and the synthesis figures above are from this tree. doc/layout.rst gives
the layout settings and the figures in full.

## Known issues

- `make pnr` has not passed, so 1.0 is not signed off. Detailed routing of
  the small build (91,625 instances after hold repair) ran out of memory on a
  23 GB machine: with four threads it was stopped at 24.0 GB after 41
  minutes, 40% through its first pass. A second run with two threads, on the
  settings now in syn/config.mk, was stopped after 46 minutes at 10% of its
  first pass, when the machine had less than 4 GB left. The figures above stop
  at global route. The requirements allow layout unit by unit past 40,000
  cells, and that has not been set up.
- CI took 33 minutes on a shared machine, above the half-hour aim of the
  requirements and inside the one-hour limit.
- `make gls` has run on the synthesized netlist and on the netlist after clock
  tree synthesis, not on a routed one, because none exists.
- The default build has no placement timing figure. Global placement of its
  174,002 cells was stopped after 56 minutes at 4.7 GB to free memory for the
  routing run. The flow's macro placer did not finish on its 480 macros, so
  syn/macro_grid.tcl places them in fixed rows, a floorplan that has not been
  timed.
- No proof covers prg_top as a whole, and the ledger and open-order proofs
  run at sizes below the parameter range (see the test plan).
- Bucket levels have no observation point, so at the top level a wrong level
  shows only through a later verdict.
- The load cycle of a ledger debug read is found only by sweeping a LEDGER_DATA
  write across it, so a load that wrongly kept the loaded value in the written
  bytes would pass as a correct load one cycle later.
- Each mutant runs against one test on the small set only. M41 (the reset
  value of a forwarding match register, not observable at the ports) is
  waived, not proved equivalent.
