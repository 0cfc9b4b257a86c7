# Changes

## 1.0, not yet released

The first version, with the ID register at 0x50524710. Layout sign-off
(`make pnr`, the small build unit by unit) passes. It is released once the
default build also meets timing after placement, which it does not yet do
because of the ledger's read multiplexer (see the README's known issues).

- Order path from ingress to egress with exactly 12 ready cycles for every
  order, pass or reject, and independent backpressure on the two outputs.
- Limit tables with a shadow bank, atomic COMMIT and background refresh, and
  the reference-price side port.
- Price collar, maximum quantity, absolute notional, kill switch, account
  kill and instrument halt.
- Position ledger and open-order table on one in-order commit sequence with
  forwarding, report matching, duplicate and full checks, and ledger restore.
- Per-account and global token buckets on a free-running window counter.
- AXI4-Lite registers with per-reason and per-report counters, debug reads of
  ledger entries and open-order sets, and the C header sw/prg_regs.h. Write
  strobes select bytes of read-write registers, commands need all four
  strobes, and the register is chosen by address bits [11:2].
- Elaboration stops on an unsupported ACCOUNTS, INSTRUMENTS or OPEN_ORDERS.
