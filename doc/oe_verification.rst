Order-entry TCP engine test plan
================================

The engine is verified in simulation against one transaction-level reference
model. The model, the peer and the tests are written from the Order-entry TCP
engine interface specification and not from the RTL, so expected values come
from the model or from the peer's independent computation. Verilator runs the
RTL with its assertions enabled and cocotb drives it, with cocotbext-axi for
the streams and the AXI4-Lite port. Four benches test the hardest units
separately.

Checks and where they live
--------------------------

Reference model
~~~~~~~~~~~~~~~

The model (dv/oe/model) is stepped once per cycle with what the port monitor
sampled after the edge. It follows each message, verdict, frame, segment and
register access, and it makes these checks in all top-level tests:

- Each first beat is accepted or dropped for the reason and counter that the
  specification gives. ``o_msg_tready``, ``o_verdict_ready`` and
  ``o_conn_ready`` follow their rules, and verdicts bind to speculative first
  beats in order.
- Each frame on the MAC transmit stream is matched to a message, a pure ACK
  or a host frame. Its header fields, its sequence number (snd_gnt), its
  acknowledgement number and its window are checked, and so is its start,
  which must not come before the specification's earliest cycle. The abort
  mark must follow the verdict as known in the cycle the last beat was first
  valid.
- Each received frame is classified, and each app packet and host frame is
  compared byte for byte with the model's expected one.
- Each register write response and read value matches the model, and so do
  the counters and IRQ_STATUS read at quiet points.
- At the end of a test each message has one end (acknowledged or
  cancelled), a speculative message is acknowledged only after a pass, and
  the engine owes nothing: no unsent message, pending ACK, packet or frame.

Where the specification leaves a latency to the design, the model accepts a
range. A segment's effect on the connection is taken to be seen within 8
cycles of its last beat (``RX_LAG``) and freed space within 16 cycles more
(``RELEASE_LAG``). The model bounds the words and segments held in each
receive FIFO from below and above, and it reports a testbench error if a
frame's room is not decided by the bounds, so the stimulus keeps room
decidable.

The model has 40 self-tests of cases worked by hand from the specification
(dv/oe/model/test_model.py). dv/oe/run.py runs them before the simulations.

Peer
~~~~

The peer (dv/oe/tb/peer.py) is the exchange end of each connection. It checks
each frame that ends good with scapy, which rebuilds the IP and TCP
checksums and parses the header itself, so a checksum error is found by
code that shares nothing with the model. It checks the sequence
number against the bytes it has accepted and the segment end against the
window edge it has advertised. Frames with the abort mark are dropped, as a
MAC with a bad FCS would make them.

The peer acknowledges after a random delay, sends data of its stream and
retransmits after three duplicate ACKs or 400 cycles without progress. On
request it impairs the segments it sends: loss (the next segment follows at
once, so the engine sees a gap), duplication, reordering, corruption, the FCS
mark, old bytes, overlapping bytes, keepalives at rcv_nxt - 1, padding beyond
the IP length and window changes that do not move the right edge back. It can
also send host traffic (ARP requests, TCP to a foreign port, IP options,
fragments).

Invariants
~~~~~~~~~~

The top-level tests check these invariants:

- Per connection, the bytes the peer accepted equal the good frames of passed
  and ordinary messages, each once and in order.
- The MAC transmit stream has no gap inside a frame, the mark only on a last
  beat, and correct checksums on each frame without the mark.
- The app stream carries each connection's in-order bytes of the peer's
  stream once, and nothing from a frame with a bad FCS or checksum.
- snd_una <= snd_nxt <= snd_gnt <= snd_una + snd_wnd, modulo 2^32, in the
  connection registers read at quiet points.
- Every segment that must be answered is answered by a good frame that
  carries its rcv_nxt or a later one.
- A stalled output holds its beat, and all ready and valid outputs are low in
  reset.

The top-level testbench reads the ports only. All builds use ``--assert``, so
a failing RTL assertion stops the simulation and fails its test.

Parameter sets
--------------

.. list-table::
   :header-rows: 1

   * - Set
     - CONNECTIONS
     - SEND_BUFFER
   * - small
     - 4
     - 2048
   * - default
     - 8
     - 4096
   * - large
     - 32
     - 16384
   * - deep
     - 4
     - 16384
   * - wide
     - 32
     - 2048

The four corners and the default cover both ends of both ranges. Each
simulation starts from random initial state (``--x-initial unique`` with
``+verilator+rand+reset+2``) on a fixed seed per set.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1
   :widths: 16 44 40

   * - Bench
     - Tests and what they cover
     - Checked against
   * - txbuf (prg_oe_txbuf), plain SystemVerilog, at (4, 2048), (8, 4096)
       and (32, 16384)
     - Directed: placement, heads and due cycles on an idle buffer, an end
       event meeting a take, a discard and a head reload, an aborted frame
       returning its message to the head, release rate, region wrap with
       all message sizes, OPEN with messages held, in flight and in
       progress, a head waiting past a wrap of the time base. Then 60,000
       random cycles and a reset in mid-traffic. The bench fails if any of
       11 scenarios (take, discard, restore, abandoned frame, multi-message
       release, read, wrap, open, orphaned message, end with take, late due)
       was not reached.
     - a model of the buffer's contract in the bench: head fields and due
       flag in each cycle, room, and each read at its latency
   * - txframe (prg_oe_txframe and its three sub-units), cocotb, small,
       default, large
     - every_length (messages of 1 to 256 bytes, ready and stalled MAC, ACK
       and probe frames between), back_to_back (a grant in every cycle, no
       idle cycle between frames), backpressure, abort_mark (nine verdict
       plans, from pass early to a verdict that changes while the MAC stalls
       the last beat), host_frames (1 to 128 beats, over-long frames, a full
       buffer), reset_mid_traffic
     - a frame model in Python: each beat, the frame-end report, checksums, and
       grant to first beat in two cycles
   * - rxpath (prg_oe_rxparse, prg_oe_rxfifo, prg_oe_rxout), cocotb,
       default, and mixed_traffic and gaps_and_stalls also at small and large
     - mixed_traffic (every frame kind, 60 to 1,514 bytes and runts, back to
       back), latency (summary by L + 2, first beat by L + 4),
       trims_and_ranges (trims at every byte offset, old and out-of-order
       ranges), gaps_and_stalls, app_fifo_full (fills by words, then by
       segments), host_fifo_full (host stalled, app at full rate),
       reset_mid_traffic
     - a model in Python with scapy frames: summaries, FIFO room, app and host
       output
   * - connsched (prg_oe_sched and prg_oe_conn), plain SystemVerilog, at 4,
       8 and 32 connections
     - grant_timing (grant in cycle 2, 4 when speculative, 14 for 256
       bytes), back_to_back, rollback, pending_ack, unresolved, ack_window
       (across the sequence wrap), receive_table (every receive outcome,
       rcv_nxt across the wrap), fairness, random (light and heavy load,
       backpressure), reset, late_cancel_stall
     - a model of the scheduling and sequence rules in the bench, with a
       required count of each event kind in the random test

The fairness test bounds the wait of a connection frame by 1,038 cycles at
eight connections, which is looser than the specification's 998.
test_targets.frames_back_to_back checks the stated bound.

Top-level tests
---------------

Top-level tests are in dv/oe/tests, one cocotb module per topic. Each test
fails on any model or peer error, and most read the counters and sequence
fields back at quiet points. The table gives the stimulus and what the test
asserts on top of the model.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Asserted beyond the model
   * - test_smoke.smoke
     - one connection, seven messages (three of them speculative, one
       cancelled), peer data, an IP_CONFIG change
     - 7 accepted, 1 cancelled, the peer took 439 bytes, the app stream equals
       the peer's bytes
   * - test_traffic.mixed_traffic
     - 1,500 messages of mixed lengths, half speculative, verdicts passing
       65% around VERDICT_LATENCY (some exactly at it, some up to 30 cycles
       late), phased MAC, app and host backpressure, host frames both ways,
       peer data with all impairments
     - verdicts mixed, data delivered, host frames both ways, and a nonzero
       count of late verdicts, aborted frames, trimmed, old and out-of-order
       segments, bad checksums, bad FCS and pure ACKs
   * - test_traffic.mixed_traffic_window_changes
     - as above with 800 messages and the peer changing its window
     - as above
   * - test_traffic.small_windows
     - windows of 288 to 512 bytes, scaled and not, acknowledgements after 50
       to 150 cycles, 150 messages
     - each connection sent frames
   * - test_traffic.stress
     - 700 messages, 90% speculative, verdicts after 1 to 2,000 cycles, heavy
       backpressure
     - the verdict queue filled and held the input
   * - test_drops.message_drops
     - each first-beat and framing drop (lengths 0, 257, 511, closed and
       absent connections, short, long, speculative), gaps before beats 1, 2,
       8 and 15 of a 256-byte message and after the first beat of a
       speculative one, acknowledgements held back until a room drop
     - each counter, the good message after each drop, an aborted frame for
       the gap at beat 15, five gaps, IRQ_STATUS bit 0, a room drop
   * - test_drops.verdict_queue_full
     - 36 speculative messages with their verdicts withheld
     - 32 held, ``o_msg_tready`` low, all 36 accepted once verdicts come
   * - test_drops.receive_room_drops
     - app stream stalled under 40 one-byte segments and then four largest,
       host stream stalled under 11 ARP frames with segments beside them
     - 8, then 2 more app drops, 2 host drops and no app drop beside them,
       IRQ_STATUS bit 2
   * - test_drops.receive_errors
     - bad TCP and IP checksums, the FCS mark, RST, SYN, IP options, a
       fragment, a foreign port, a wrong MAC, an ACK above snd_nxt, FIN with
       and without data, an older segment with another window
     - the counts of each, FIN data delivered, the window of the newest
       segment kept
   * - test_drops.host_stall_keeps_segments_flowing
     - 200 back-to-back segments on two connections and 20 ARP frames, host
       stream stalled
     - no app drop, 11 host drops
   * - test_registers.reset_values
     - all mapped registers and unmapped addresses after reset, TIME across
       its 16-bit wrap
     - each read checked by the model
   * - test_registers.strobes
     - nine strobe patterns on the read-write and setup registers, commands
       with partial strobes, writes to read-only registers, byte-addressed
       sub-word writes
     - SLVERR for partial command strobes, OKAY elsewhere
   * - test_registers.slverr_rules
     - unmapped addresses, setup writes to an open connection, a second OPEN,
       OPEN above CONNECTIONS, unknown opcodes, bits above the command fields
     - each response
   * - test_registers.open_command
     - OPEN of the last connection, then OPENs of up to seven connections,
       each with a first beat at a growing offset from its BVALID cycle
     - sequence fields and STATE, ``o_conn_ready``, a first beat in the OPEN
       cycle
   * - test_registers.counters_and_clear
     - traffic, COUNTER_CLEAR at a quiet point, more traffic
     - all counters zero after the clear
   * - test_registers.interrupts
     - one event of each status bit
     - IRQ_STATUS 0xF, ``o_irq`` under each enable alone and none, clear by
       writing one
   * - test_reset.reset_in_mid_traffic
     - four resets at random points of full traffic with backpressure, then
       traffic again
     - messages accepted after the last reset
   * - test_reset.access_in_first_cycle_after_reset
     - a beat on every input and a register read and write waiting while
       reset is released
     - all taken in the first cycle, ``o_verdict_ready`` low, the message
       dropped for its closed connection, the host frame sent and received
   * - test_review (four tests)
     - see Review findings
     - see Review findings
   * - test_targets (six tests)
     - see Targets
     - see Targets

.. list-table::
   :header-rows: 1

   * - Module
     - Sets
     - Time limit
   * - test_smoke, test_traffic, test_drops, test_review
     - all five
     - 300, 900, 600 and 900 s
   * - test_registers
     - small, default, wide
     - 600 s
   * - test_reset
     - small, default, large
     - 600 s
   * - test_targets
     - default
     - 600 s

Review findings
---------------

The review of the engine's plan found five faults (E1 to E5) and one further
case. Each is covered as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Failing case
     - Covered by
   * - E1. Back-to-back messages on one connection, the second granted at the
       first one's tail, carry the same sequence number.
     - test_review.e1_back_to_back_one_connection (150 back-to-back 64-byte
       messages, then 300 with peer data and 100 speculative ones passed at
       the deadline, the peer checking each sequence number, 550 frames and
       no abort asserted), connsched back_to_back and rollback
   * - E2. A pending ACK cleared at grant or at frame end is lost when the
       frame is cancelled or carried an older number.
     - test_review.e2_cancelled_frames_with_peer_data (120 rounds of peer
       data beside speculative messages of which four in five are cancelled
       after their grant, each segment answered within 1,060 cycles at the
       default set, at least 80 cancelled and 40 aborted), connsched
       pending_ack
   * - E3. After a lost ACK the peer resends old bytes, and the engine must
       answer them.
     - test_traffic.mixed_traffic (old segments and keepalives, RX_OLD
       asserted nonzero, every segment that must be answered answered),
       connsched receive_table
   * - E4. One frame-ordered receive FIFO is blocked by a stalled host
       stream.
     - test_drops.host_stall_keeps_segments_flowing,
       test_drops.receive_room_drops, rxpath host_fifo_full
   * - E5. A verdict that reaches the mark through several registers makes
       every speculative frame late.
     - test_review.e5_verdict_at_the_deadline (VERDICT_LATENCY 12, 20 and 5,
       lengths 64, 16, 256 and 100, pass and cancel at the deadline and one
       cycle late, with 0 and 3 stall cycles on the last beat, and a pass
       during a 4-cycle stall, the start cycle asserted in each case),
       txframe abort_mark, connsched late_cancel_stall
   * - The verdicts of dropped speculative messages must still be consumed,
       so later verdicts bind to the right message.
     - test_review.verdict_binding (12 drops of four kinds, each followed by
       a speculative message that the skipped verdict would have decided
       wrongly)

test_review.e3_old_segments_answered makes the peer lose the engine's ACKs
and resend old segments and keepalives, each of which must get exactly one
pure ACK. The mixed traffic tests also send old segments and keepalives as
impairments.

Targets
-------

test_targets runs on the default set, and each test writes its figure to
the results table of dv/oe/run.py.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Target
     - Limit
     - Measured by
   * - first frame beat of a 64-byte message on an idle engine
     - 4 cycles
     - idle_latency, 20 messages on two connections, then lengths 1 to 256
       against max(4, n)
   * - the same, speculative, VERDICT_LATENCY 12, pass at 12
     - 6 cycles
     - speculative_latency, 20 messages, no late verdict, then lengths 1, 100
       and 256
   * - idle cycles between frames with messages queued
     - 0
     - frames_back_to_back, 400 messages over all connections and 10 host
       frames, MAC ready
   * - worst-case wait of a connection frame and of a host frame
     - 998 and 118 cycles at eight connections
     - frames_back_to_back, from each message's eligible cycle
   * - message input stalls while the connection has room
     - 0
     - message_input_rate, 64- and 256-byte messages within half of each
       buffer
   * - receive drops at one beat per cycle, app stream ready
     - 0
     - receive_rate, 300 back-to-back segments of 6 to 1,460 bytes
   * - first app beat after the frame's last beat
     - 4 cycles
     - delivery_latency, 40 segments of 1 to 1,460 bytes

360 MHz is not checked by simulation.

Running
-------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make test-oe``
     - dv/oe/run.py on all five sets, 100 test runs and the model
       self-tests, TEST_JOBS at a time
   * - ``make test-oe-unit``
     - dv/oe_unit/run.py, 65 runs (txbuf 3, txframe 18, rxpath 11,
       connsched 33)
   * - ``make test``
     - both of the above beside the gate's tests

dv/oe/run.py takes ``--only`` with module or module.test names, ``--sets``,
``--jobs``, ``--build``, ``--rtl`` and ``--list``, and prints a table of
results and of the measured targets. dv/oe_unit/run.py takes ``--only`` with
bench names, ``--jobs``, ``--build`` and ``--rtl``, and the runner of each
bench also takes ``--config``, ``--test`` and ``--seed``. Both runners end
with ``N passed, N failed``. A failing test listed in dv/known_issues.txt
(``oe.`` or ``unit.connsched.`` names) counts as neither. Setting PRG_SEED
moves the seeds of the mixed and stress tests, to explore beyond the fixed
ones.

Results
-------

For this plan we ran ``python3 dv/oe/run.py --sets default --jobs 2``, with
``--rtl`` naming a copy of the committed RTL. It ended ``29 passed, 0
failed`` (the model self-tests and 28 tests) in 107 s.

.. list-table::
   :header-rows: 1

   * - Target
     - Limit
     - Measured on default
   * - idle latency
     - 4
     - 4 cycles
   * - speculative latency
     - 6
     - 6 cycles
   * - idle cycles between frames
     - 0
     - 0
   * - connection and host frame waits
     - 998, 118
     - 350, 73 cycles
   * - message input stalls
     - 0
     - 0 in 1,021 cycles
   * - receive drops
     - 0
     - 0 of 300 frames (15,544 beats in 15,547 cycles)
   * - delivery latency
     - 4
     - 4 cycles
   * - E2 acknowledgement delay
     - 1,060
     - 34 cycles

The random tests of the same run gave these counts:

.. list-table::
   :header-rows: 1

   * - Counter
     - mixed_traffic
     - window_changes
     - stress
   * - VERDICT_PASS, VERDICT_CANCEL
     - 495, 274
     - 285, 129
     - 308, 316
   * - LATE_VERDICT
     - 33
     - 16
     - 308
   * - TX_MESSAGE_FRAMES, of which aborted
     - 1346, 120
     - 720, 49
     - 713, 329
   * - TX_ACK_FRAMES
     - 240
     - 82
     - 194
   * - RX_DELIVERED, RX_TRIMMED
     - 184, 12
     - 74, 6
     - 70, 8
   * - RX_OUT_OF_ORDER, RX_OLD
     - 14, 43
     - 6, 16
     - 4, 156
   * - RX_BAD_CHECKSUM, RX_BAD_FCS
     - 8, 7
     - 4, 6
     - 0, 1

The stress test held the message input with a full verdict queue in 27,110
cycles. The other four sets and the unit benches were not run for this plan.
We compiled the txbuf bench at (4, 2048) alone, and it does not build: it
still reads TXBUF_READ_LATENCY from prg_oe_pkg, which no longer declares it.

What is not covered yet
-----------------------

- Coverage. The engine's tests run on plain builds, and no line, branch or
  cover-point figure is collected for the engine. ``make coverage`` checks
  the gate only.
- Formal. No property of the engine is proved.
- Mutants. dv/mutants/oe_mutants.tsv holds 30 rows, 19 in control logic
  and 11 in data after each line was read (the draw aimed at half and half).
  28 are killed by their named test, and OE05 and OE07 are waived with their
  reasons. OE03 left the table when its line was rewritten, and OE31 was
  drawn in its place. ``make mutants`` runs this table beside the gate's.
- Protocol models. ``make model`` runs the Murphi models of the message
  protocol and of the pipelines outside CI. The order-entry protocol model
  notes give their sizes, results and what they leave out.
- Features of the next version (Order-entry TCP engine design notes, "Not in
  this version") are not built and not tested. The peer does not lose or
  corrupts the engine's frames, because the engine would not recover.
- Verdict binding across an abort and a reopen of a connection needs the
  lifecycle and is not tested.
- test_targets runs on the default set only, test_registers not on large
  and deep, and test_reset not on deep and wide.
- The model accepts a range of cycles where the specification leaves a
  latency to the design (``RX_LAG``, ``RELEASE_LAG``), so a slower legal
  path is not flagged.
- There is no gate-level simulation of the engine.
- The Design review document does not list the engine's findings yet.
