# Changes

## Order-entry TCP engine, unreleased

The engine (prg_oe_top) is a separate block beside the gate, with its own
specification, tests and synthesis target. Its ID register reads 0x50524F01.

- Message input with framing checks and drops by reason, payload sum, send
  buffer with per-connection message rings, and the verdict table of
  speculative messages.
- Scheduler with round robin between connections, alternation with host
  frames, the speculative start rule and one unresolved frame per connection.
- Frame builder with Ethernet, IPv4 and TCP headers and checksums, payload
  realignment, gapless MAC stream, abort mark and host frames.
- Receive parse with checksums, FCS mark, four-tuple match and separate app
  and host FIFOs, and delivery of in-order bytes with trimming.
- Connection table with the granted pointer, ACK and window processing and
  the pending-ACK rule, and the register block with its C header.
- Murphi models of the messages and of the transmit and receive pipelines
  (`make model`), whose cases changed the window update, the verdict entry
  allocation, the end of an unresolved frame and a pending-ACK set that meets
  a clear.
- A testbench top that places the gate in front of the engine.
- Retransmission: a timer per connection on its own tick with backoff,
  retries and failure, go-back from snd_una to the recover point, fast
  retransmission at the third duplicate ACK, resends read from the send buffer
  with their first sequence numbers, and releases held while a resend of the
  connection is in flight. Window probes when the head message does not fit.
- RST, SYN and FIN handled as RFC 5961 describes, with challenge ACKs, and
  receive error outcomes with counters for truncated and oversize frames.
- Connection lifecycle: DRAIN, ABORT, peer reset, failure at the retry limit
  and OPEN again with a new generation. Frames in flight at a close end with
  the abort mark, held messages are discarded and counted by reason, and frame
  ends and segments of a closed generation are marked stale and ignored.
- Registers RETRANSMIT_TIMEOUT and RETRANSMIT_LIMITS, connection STATE fields,
  TIMER and RECOVER, counters 28 to 43 and interrupt bits 4 to 7.
- The send buffer's per-connection logic and the register block's counters
  moved into prg_oe_txbuf_walk and prg_oe_csr_counters.
- The Murphi models gained retransmission, close and reopen, and drain. Their
  counterexamples set the release rule, the timer after a same-cycle frame
  end, the close of a frame whose last beat is already offered and the end of
  a drain with an ACK pending.
- SymbiYosys proofs of the receive FIFO, the scheduler, the MAC output
  register and the connection table's send sequence fields, and a bounded
  proof of the verdict queue, each with a Verilator run of its properties
  (`make formal`).
- An owed ACK: after a frame ends with the abort mark while the connection's
  ACK is pending, a pure ACK goes ahead of its new messages until a frame of
  it ends good (STATE bit 14).
- The send buffer's walks tell the scheduler exactly while a connection owes
  resends, in place of an estimate from the connection's view, so new
  messages go after the resends and no later.
- `o_host_rx_tuser` marks a host receive frame's FCS mark and its cut on the
  last beat. Host transmit frames over 95 beats are discarded and counted in
  counter 44, TX_HOST_DISCARDS.
- An ABORT or a peer RST stops grants and marks a frame whose last beat is
  first offered in the very cycle the close takes effect, from flops.
- The retransmission timers, probe requests and drain ends moved into
  prg_oe_conn_timer.
- The engine's tests run on coverage builds, and `make coverage` checks its
  lines, branches and 32 cover points apart from the gate's.
- `make pnr-oe` lays out the engine whole at 4 connections of 2,048 bytes.
- A failure at the retry limit and the end of a drain take effect in the
  connection's tick for grants and the abort mark, as an ABORT and a RST do
  in their own cycle: the timer registers the next tick's state a cycle
  ahead, so the close of the tick comes from flops through a few gates.
- A segment is applied in one cycle, three after its frame's last beat.
  Delivery, the table writes, the pending ACK and the receive counts are all
  taken there, so a segment that meets a close of any kind is applied whole
  or has no effect. A segment applied in a drain's tick holds the drain with
  the pending ACK it sets.
- A command or setup write whose handshakes fall in the BVALID cycle of a
  command of the same connection is judged on the state that command
  produced, not refused.
- The scheduler's check that a good speculative frame end had a pass verdict
  leaves out frame ends of a connection closed after their grant.
- The constraints promise `o_msg_tready` 800 ps after the edge, the time at
  which the gate's constraints take its forward tready.
- The interface specification states the close cycle of every kind of close,
  the application cycle of a segment, the interrupt event cycles and a number
  of rules that were left open (verdict entry lifetime, reset with the
  verdict source, receive FIFO room, host transmit buffer, command judging).

## Pre-trade risk gate, unreleased

No RTL change. The interface specification states rules that were left open:
the unknown-report window by slot, the edges of the LEDGER_WRITE refusal,
unsigned limits, `o_refp_ready` after initialisation, when ACTIVE_BANK
changes, the registers that reset to zero, the cycle in which a malformed
report is counted, the upper bound of the bank copy and the joint reset with
the engine. The layout notes state when `o_order_tready` arrives.

## 1.0.1

The register port registers the read address on the AR handshake, so the
input delay of `i_csr_araddr` no longer reaches the read data register through
the register decode and read multiplexer. These were the two paths that missed
setup after placement of the default build. The ID register reads 0x50524711.

- A read samples the registers in the cycle after its AR handshake and raises
  RVALID one cycle later. ARREADY stays low until the R handshake, so the port
  answers one read every three cycles with RREADY high.
- A read returns a write to the same register when the write's BVALID is first
  asserted in or before the read's sample cycle.
- The ID register keeps the major version in bits [7:4] and holds the minor
  version in bits [3:2] and a patch level in bits [1:0].

## 1.0

The first release, with the ID register at 0x50524710. Layout sign-off
(`make pnr`, the small build unit by unit) passes at both corners, and the
gate-level tests pass on the routed netlists with and without routed delays.
The default build is synthesized and timed (`make synth`) and taken through
placement, where it misses setup by 7.1 ps before the flow's setup repair
(see the README's known issues).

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
