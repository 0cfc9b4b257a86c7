Order-entry TCP engine test plan
================================

The engine is verified in simulation against one transaction-level reference
model. The model, the peer and the tests are written from the Order-entry TCP
engine interface specification and not from the RTL, so expected values come
from the model or from the peer's independent computation. Verilator runs the
RTL with its assertions enabled and cocotb drives it, with cocotbext-axi for
the streams and the AXI4-Lite port. Four benches test the hardest units
separately, and the connection table also has a bench of its own. SymbiYosys
proves properties of five units at small sizes. The protocol models of the
engine are checked with rumur outside CI, and each of their counterexamples
has a test.

Checks and where they live
--------------------------

Reference model
~~~~~~~~~~~~~~~

The model (dv/oe/model) is stepped once per cycle with what the port monitor
sampled after the edge. It follows each message, verdict, frame, segment,
command and register access, and it makes these checks in all top-level
tests:

- Each first beat is accepted or dropped for the reason and counter that the
  specification gives. ``o_msg_tready``, ``o_verdict_ready`` and
  ``o_conn_ready`` follow their rules, and verdicts bind to speculative first
  beats in order, across closes and reopens.
- Each frame on the MAC transmit stream is matched to a message, a
  retransmission, a probe, a pure ACK or a host frame. Its header fields,
  sequence number, acknowledgement number and window are checked, and so is
  its start, which must not come before the specification's earliest cycle.
  The abort mark must follow the verdict as known in the cycle the last beat
  was first valid, or the close of the frame's connection.
- The model keeps each connection's timer by its ticks. Each retransmission
  must answer an expiry or a third duplicate ACK that came before its grant,
  carry a message that ended good and is not yet covered, keep message order
  within a go-back, and come ahead of every new message, pure ACK and probe
  granted after the request. Each probe must answer an expiry with a probe
  wanted.
- A connection owes an ACK from the end of an aborted frame of it while its
  pending ACK is set, up to the next good end of any frame of it or its close.
  A new message or probe of that connection granted surely after the aborted
  frame's end, while the ACK is owed, is an error. STATE bit 14 follows the
  owed ACK, and it is left out of the compare when a segment met the aborted
  frame's end within ``RX_LAG``.
- Each received frame is classified, RST, SYN and FIN are applied, and each
  app packet and host frame is compared byte for byte with the model's
  expected one. The last beat of a host frame must carry
  ``o_host_rx_tuser`` bit 0 for the FCS mark, or bit 1 alone for a frame cut
  after 95 beats, and the monitor reports the port nonzero on any other beat.
  A cut frame may leave the host stream before its input frame has ended, so
  it is matched when that frame's last beat arrives. A design without the port
  fails every test at its start.
- Each host transmit frame over 128 beats counts in TX_HOST_DISCARDS.
- Each register write response and read value matches the model, and so do
  the counters, IRQ_STATUS, STATE, TIMER and RECOVER read at quiet points.
- At the end of a test each accepted message has exactly one end
  (acknowledged, cancelled or discarded for its reason), MSG_ACCEPTED equals
  the sum of the end-state counters and the messages held, a speculative
  message is acknowledged only after a pass, and the engine owes nothing: no
  unsent message, pending ACK, packet or frame.

Where the specification leaves a latency to the design, the model accepts a
range. A segment's effect on the connection is taken to be seen within 8
cycles of its last beat (``RX_LAG``) and freed space within 16 cycles more
(``RELEASE_LAG``). Where an event may be applied on either side of another in
that range (a frame end and a duplicate ACK, an ACK and an expiry, a close and
a first beat, a cancel or a received frame), the model accepts either outcome
and settles the state at the next event that decides it. It reports a
testbench error if a frame's room is not decided by its bounds, so the
stimulus keeps room decidable.

The model has 102 self-tests of cases worked by hand from the specification
(dv/oe/model/test_model.py), among them the timer, go-back, fast
retransmission, probes, RST, SYN and FIN, receive errors, the lifecycle, the
owed ACK and the host receive marks. dv/oe/run.py runs them before the
simulations.

Peer
~~~~

The peer (dv/oe/tb/peer.py) is the exchange end of each connection and an
ordinary TCP receiver without reassembly. It checks each frame that reaches
it with a good end with scapy, which rebuilds the IP and TCP checksums and
parses the header itself, so a checksum error is found by code that shares
nothing with the model. It checks the sequence number against the bytes it
has accepted and the segment end against the window edge it has advertised,
and it reports a segment that arrives ahead of its rcv_nxt while no earlier
frame was lost or held. It answers every segment it rejects with an ACK at
once, and a challenge ACK during its own reset with a RST at the ACK number.
Frames with the abort mark are dropped, as a MAC with a bad FCS would make
them.

The peer acknowledges after a random delay, sends data of its stream and
retransmits after three duplicate ACKs or 400 cycles without progress. Each
impairment is a chance per frame, set by the test:

.. list-table::
   :header-rows: 1

   * - Direction
     - Impairments
   * - engine to peer (good frames)
     - loss, duplication, reordering behind the connection's next frame,
       corruption (bad checksum), the FCS mark, a delay of some hundred cycles,
       loss of pure ACKs only, and loss of the peer's answer to a frame
   * - peer to engine (data segments)
     - loss, duplication, a segment held back behind the connection's next
       one, corruption, the FCS mark, old bytes, overlapping bytes,
       keepalives at rcv_nxt - 1, padding beyond the IP length, window
       changes that do not move the right edge back
   * - windows and resets
     - zero windows held for a set time, with the window update lost by
       chance, and a RST at the peer's snd_nxt

It can also send host traffic (ARP requests, TCP to a foreign port, IP
options, fragments).

Invariants
~~~~~~~~~~

The top-level tests check these invariants:

- Per connection and generation, the bytes the peer accepted equal the good
  frames of passed and ordinary messages, each once and in order, whatever
  was lost, duplicated or resent on the way.
- The MAC transmit stream has no gap inside a frame, the mark only on a last
  beat, and correct checksums on each frame without the mark.
- The app stream carries each connection's in-order bytes of the peer's
  stream once, and nothing from a frame with a bad FCS or checksum.
- snd_una <= snd_nxt <= snd_gnt, modulo 2^32, and a message frame ends at or
  below the right edge advertised before its grant.
- Every segment that must be answered is answered by a good frame that
  carries its rcv_nxt or a later one.
- Every accepted message reaches exactly one end state.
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
       progress, a head waiting past a wrap of the time base. New: a go-back
       over void messages from a partly acknowledged first one, with a new
       message sent during it; a fast retransmission, its withdrawal by an
       ACK and a restart; the release hold with a full region and a
       retransmission in flight; closes of several connections in one cycle
       with their counts and reasons; events of an older generation. Then
       60,000 random cycles and a reset in mid-traffic. The bench fails if
       any of its 25 scenario counters stayed at zero.
     - a model of the buffer's contract in the bench: head fields and due
       flag in each cycle, retransmission head, room, empty flag, release and
       discard counts, and each read at its latency
   * - txframe (prg_oe_txframe and its three sub-units), cocotb, small,
       default, large
     - every_length (messages of 1 to 256 bytes, ready and stalled MAC, ACK
       and probe frames between), back_to_back, backpressure, abort_mark
       (nine verdict plans), host_frames, reset_mid_traffic, and new:
       retransmit_probe (retransmissions of many lengths with the grant's
       sum, probes with the grant's sequence number, under MAC stalls),
       kills (a close while the grant is held, at its acceptance, in
       mid-frame, in the cycle the last beat is first valid and one cycle
       later)
     - a frame model in Python: each beat, the frame-end report, checksums,
       and grant to first beat in two cycles
   * - rxpath (prg_oe_rxparse, prg_oe_rxfifo, prg_oe_rxout), cocotb,
       default, and mixed_traffic, gaps_and_stalls and receive_errors also at
       small and large
     - mixed_traffic, latency (summary by L + 2, first beat by L + 4),
       trims_and_ranges, gaps_and_stalls, app_fifo_full, host_fifo_full,
       reset_mid_traffic, and new: receive_errors (truncated and oversize
       segments discarded and counted, three-beat segments, host frames cut
       after 95 beats)
     - a model in Python with scapy frames: summaries, FIFO room, app and host
       output
   * - connsched (prg_oe_sched and prg_oe_conn), plain SystemVerilog, at 4,
       8 and 32 connections
     - grant_timing, back_to_back, rollback, pending_ack, unresolved,
       ack_window, receive_table (now with challenge ACKs, FIN and duplicate
       ACKs), fairness, worst_case_wait, random, reset, late_cancel_stall.
       The commands, timer, close and retransmission ports are driven, but
       timers never expire and no connection closes here.
     - a model of the scheduling and sequence rules in the bench, with a
       required count of each event kind in the random test
   * - conn (prg_oe_conn alone), cocotb, run from the connsched runner
     - timer_backoff_failure, ack_meets_expiry, duplicate_acks,
       window_probe (including a head exactly as long as the window),
       rst_and_syn, fin, drain_and_abort (including an ABORT in a segment's
       second cycle and an old frame end after a reopen), ack_meets_frame_end,
       drain_waits_for_ack, stale_events, segment_meets_tick_close (a
       segment two, one and zero cycles before a failing tick and before a
       drain-ending tick), random_traffic
     - a Python model of the table's contract, every output compared in
       every cycle

The fairness test bounds the wait of a connection frame by 1,038 cycles at
eight connections, which is looser than the specification's bound.
worst_case_wait and test_targets.frames_back_to_back check the stated bound.

Top-level tests
---------------

Top-level tests are in dv/oe/tests, one cocotb module per topic. Each test
fails on any model or peer error, and most read the counters and sequence
fields back at quiet points. The tables give the stimulus and what each test
asserts on top of the model.

Traffic, drops, registers and reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
       peer data with impairments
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
     - each first-beat and framing drop, gaps before beats 1, 2, 8 and 15 of
       a 256-byte message and after the first beat of a speculative one,
       acknowledgements held back until a room drop
     - each counter, the good message after each drop, an aborted frame for
       the gap at beat 15, IRQ_STATUS bit 0, a room drop
   * - test_drops.verdict_queue_full
     - 36 speculative messages with their verdicts withheld
     - 32 held, ``o_msg_tready`` low, all 36 accepted once verdicts come
   * - test_drops.receive_room_drops
     - app stream stalled under 40 one-byte segments and then four largest,
       host stream stalled under 11 ARP frames with segments beside them
     - 8, then 2 more app drops, 2 host drops and no app drop beside them,
       IRQ_STATUS bit 2
   * - test_drops.receive_errors
     - bad checksums, the FCS mark, challenged SYN and RST, host frames, an
       ACK above snd_nxt, a FIN
     - the counts of each, the FIN's data delivered
   * - test_drops.host_stall_keeps_segments_flowing
     - 200 back-to-back segments on two connections and 20 ARP frames, host
       stream stalled
     - no app drop, 11 host drops
   * - test_drops.host_transmit
     - host frames of 17 to 2,300 bytes with random gaps, messages between
     - sent byte for byte and gapless, the one over 128 beats discarded
   * - test_registers (six tests)
     - reset values, nine strobe patterns, SLVERR rules, OPEN, counters and
       COUNTER_CLEAR, interrupt bits 0 to 3, with the new registers, counters
       and connection fields
     - each response and read value
   * - test_registers.command_behind_command, command_after_command,
       command_behind_other_connection
     - a second command or setup write of the same connection (or of
       another) whose AW and W handshakes fall one cycle before, in or one
       cycle after the first command's BVALID cycle, placed pin by pin: OPEN
       then DRAIN, OPEN then ABORT, DRAIN then ABORT, ABORT then OPEN, ABORT
       then a setup write, and pairs that must be refused
     - both responses from the command rules applied to the state the test
       tracks, STATE and the setup register read back
   * - test_reset.reset_in_mid_traffic
     - four resets at random points of full traffic with backpressure, then
       traffic again
     - messages accepted after the last reset
   * - test_reset.access_in_first_cycle_after_reset
     - a beat on every input and a register read and write waiting while
       reset is released
     - all taken in the first cycle, ``o_verdict_ready`` low, the message
       dropped for its closed connection, the host frame sent and received

Requests that meet and protocol cases
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

test_meets places two requests at a range of cycle offsets around each other,
for rows of the specification's "Where requests meet" table: grant_meets_ack,
grant_meets_accepted_segment,
verdict_meets_last_beat, frame_end_meets_grant, frame_end_meets_ack,
frame_end_meets_pending_set, open_meets_first_beat,
open_of_established_connection and first_beat_meets_verdict.

test_protocol turns the earlier counterexamples and decisions of the protocol
models into tests at the ports: window_past_right_edge,
reordered_window_only_acks, fast_retransmission_withdrawn, persist_probe,
verdict_entry_reuse, abort_then_ack and ack_on_unacceptable_segments (see
Protocol models).

Retransmission and impairments
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Asserted beyond the model
   * - test_recovery.fast_retransmission
     - five messages, the first lost on the wire
     - its resend follows the third duplicate ACK, once, long before the
       timer
   * - test_recovery.go_back_with_new_messages
     - three messages lost and a fourth ahead of them
     - the expiry resends all four in order, then two new ones follow
   * - test_recovery.backoff_to_failure
     - every frame lost
     - expiries at the doubled timeout up to BACKOFF_LIMIT, then the failure,
       IRQ_STATUS bit 6
   * - test_recovery.expiry_meets_covering_ack
     - an ACK of all outstanding data placed from ten cycles before to four
       after the expiry tick
     - at most one expiry and one resend per offset, expiries only at the
       later offsets in one run, the boundary within the five cycles the
       specification allows, backoff and retries 0 and the timer stopped
   * - test_recovery.duplicate_acks_during_go_back
     - three duplicate ACKs while a go-back is in progress
     - no fast retransmission, DUP_ACKS + 3, STATE shows three and the
       go-back
   * - test_recovery.zero_window_probes
     - a zero window with messages queued
     - probes at the backed-off timeout, STATE bit 11 before the first probe
       and after four, data only after a window update
   * - test_recovery.recovery_across_the_wrap
     - outstanding data across 2^32
     - a fast retransmission just below the wrap and a go-back across it
   * - test_recovery.resend_only_passed_messages
     - a go-back over ordinary, passed, cancelled and waiting speculative
       messages
     - only the ordinary and passed ones are resent
   * - test_recovery.new_message_after_go_back
     - four messages lost, the peer's ACKs held, a new message queued at the
       first resend
     - the four resends in order, then the new message within the scheduling
       bound of the last resend's first beat, with no advancing ACK and no
       second expiry before it
   * - test_recovery.new_message_after_partly_acknowledged_go_back
     - as above, the peer holding the first three, whose ACK arrives while the
       first resend is on the wire
     - the third message at least skipped, the fourth resent, then the new
       message within the bound, with no further ACK or expiry
   * - test_recovery.new_message_after_go_back_with_duplicate_acks
     - as above, with three copies of the peer's ACK following it
     - as above, and no fast retransmission
   * - test_impair (nine tests with one impairment each)
     - 300 to 600 messages on four connections, 40% speculative, random
       backpressure, with one of: engine frames lost, peer segments lost,
       engine frames duplicated, peer segments duplicated, reordered,
       corrupted, delayed, window changes (small windows), engine ACKs lost
     - every accepted message ended, and the counter that the impairment must
       move (resends, RX_OUT_OF_ORDER, RX_OLD, bad checksums, probes) is
       nonzero
   * - test_impair.peer_resets
     - the peer resets a connection every 1,500 to 4,000 cycles, which is
       then checked and opened again
     - STATE reset after each RST, RX_RESETS equal to the resets applied
   * - test_impair.all_impairments
     - every impairment at once, small windows, resets
     - as above, and frames were resent

Lifecycle, receive errors and corners
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Asserted beyond the model
   * - test_lifecycle.drain_sends_queued_messages
     - DRAIN with eight 200-byte messages against a 450-byte window, then
       messages to the draining connection, then DRAIN of an idle
       connection
     - the queued messages sent and acknowledged, the later ones dropped,
       the close at the first tick after the last release, IRQ_STATUS bit
       4, sequence fields kept, later segments to the host stream
   * - test_lifecycle.drain_fails_at_retry_limit
     - DRAIN while the peer never answers
     - the connection fails at the retry limit and its messages are
       discarded
   * - test_lifecycle.abort_in_flight
     - ABORT with a frame stalled on the wire, messages queued, a message
       arriving and three verdicts outstanding, then a reopen
     - the frame ends with the mark, 5 discarded, 1 dropped, the old
       verdicts taken, the next verdict bound to connection 1, the first
       message after the reopen at SND_START
   * - test_lifecycle.peer_reset_with_frame_on_wire
     - a RST at rcv_nxt while a frame of the connection is stalled on the
       wire, then traffic to the reset connection and a reopen
     - the frame ends with the mark, 3 discarded, IRQ_STATUS bit 5,
       messages dropped and segments to the host stream until the reopen
   * - test_lifecycle.reopen_ignores_old_generation
     - ABORT and OPEN at several distances while an old frame, an old
       segment that acknowledges data and an old verdict are in flight,
       then a cancelled and an ordinary message
     - no old event changes the new generation, no stray frame, the first
       message at SND_START
   * - test_lifecycle.commands_in_wrong_states
     - DRAIN, ABORT and OPEN in each state, partial strobes, connections
       above CONNECTIONS
     - each response and STATE
   * - test_rxerrors.receive_error_rows
     - each row of the receive errors table alone
     - its counters and IRQ_STATUS bits
   * - test_rxerrors.room_drop_keeps_ack_and_window
     - a good segment dropped for room
     - snd_una and the window move, the data waits for the peer's resend
   * - test_rxerrors.rst_and_syn
     - RST at, around and at the window's edges of rcv_nxt, SYN anywhere, a
       RST that fails its checks
     - reset, challenge ACK or no effect, as the table states
   * - test_rxerrors.fin_rows
     - FIN in order with and without data, retransmitted, out of order,
       data after a FIN
     - rcv_nxt, STATE bit 9, IRQ_STATUS bit 7, the answers
   * - test_rxerrors.out_of_order_and_old
     - out-of-order, partly old and wholly old segments
     - a duplicate ACK at once, the trim, an answer to the old one
   * - test_corners.cancel_meets_previous_ack
     - a cancel of B placed around the cycle in which the ACK of A is applied
     - both act, the next message takes B's sequence number
   * - test_corners.send_buffer_filled_exactly
     - messages that leave exactly 16 free words, none, 15, one descriptor
       and none
     - ``o_conn_ready`` and MSG_DROP_ROOM at each step
   * - test_corners.reset_with_lifecycle_in_progress
     - resets during go-back retransmissions, a drain and an abort, then
       every port used in the first cycle after reset
     - each kind of activity was in progress at some reset, every access
       taken in the first cycle, an ABORT of a connection closed by reset
       refused

Owed ACK and host streams
~~~~~~~~~~~~~~~~~~~~~~~~~

In test_owed a driver gives each speculative message of connection 0 a cancel
at the second beat of its frame, so every such frame is granted before its
verdict and ends with the abort mark. The tests take a segment as owed when
its last beat came at least 5 cycles before the aborted frame's end, which is
the specification's bound for a segment's effect to reach the scheduler.

.. list-table::
   :header-rows: 1
   :widths: 24 44 32

   * - Test
     - Stimulus
     - Asserted beyond the model
   * - test_owed.cancelled_frames_with_peer_data
     - 160 speculative messages of 16 to 256 bytes, the next one arriving
       while the previous frame is on the wire, and peer data segments whose
       last beats fall from 14 cycles before to 4 after each aborted frame's
       end
     - 160 cancelled and aborted, no late verdict, each aborted frame that owed
       an ACK followed by a good frame carrying it, at least 20 such frames and
       10 segments within a cycle of an aborted frame's end, every segment
       answered within the E2 bound
   * - test_owed.cancelled_frames_beside_other_traffic
     - as above, with connections 1 to 3 sending ordinary messages, host
       frames waiting to take turns, and MAC stalls of up to 14 cycles after
       the aborted frames, so that the next message is eligible when the
       connection is served again
     - as above
   * - test_owed.owed_ack_in_state_and_after_close
     - a segment during a cancelled 256-byte frame, the MAC stalled after it,
       then ABORT and OPEN with the same setup before the stall ends
     - STATE bits 8 and 14 set while the ACK is owed and clear after the ABORT
       and the OPEN, a held pure ACK, if any, ends with the abort mark, the new
       generation sends its message and no pure ACK
   * - test_owed.retransmission_ahead_of_owed_ack
     - a lost message, and a 256-byte speculative frame granted before the
       expiry and cancelled after it, with a segment and a new message arriving
       during the frame
     - the retransmission comes first and carries the acknowledgement, then the
       new message, and no pure ACK follows
   * - test_host.receive_marks
     - host frames of 60 to 2,000 bytes with and without the FCS mark, 16
       bursts of three short frames back to back with the host stream stalled,
       and cut frames followed at once by a short frame
     - at least 15 frames with each mark and 8 cut, no host room drop,
       RX_OVERSIZE equal to the frames sent over 95 beats
   * - test_host.transmit_discards
     - 13 host frames of 17 to 3,000 bytes, 6 of them over 128 beats, with
       messages between, sent three times: back to back, with host gaps, and
       with MAC stalls
     - TX_HOST_DISCARDS equal to the frames over 128 beats, every other host
       frame sent

Review findings and targets
~~~~~~~~~~~~~~~~~~~~~~~~~~~

test_review has one test per finding of the design review (see Review
findings), and test_targets one per target (see Targets).

.. list-table::
   :header-rows: 1

   * - Module
     - Sets
     - Time limit
   * - test_smoke, test_traffic, test_drops, test_review, test_corners
     - all five
     - 300, 900, 600, 900 and 900 s
   * - test_registers
     - small, default, wide
     - 600 s
   * - test_reset
     - small, default, large
     - 600 s
   * - test_meets, test_protocol
     - small, default
     - 600 s
   * - test_targets
     - default
     - 600 s
   * - test_recovery, test_lifecycle
     - small, default, wide
     - 900 s
   * - test_impair
     - small, default, large
     - 1,200 s
   * - test_rxerrors
     - small, default
     - 900 s
   * - test_closure
     - small, default
     - 600 s
   * - test_owed
     - small, default, wide
     - 600 s
   * - test_host
     - small, default
     - 600 s

Corner cases
------------

Each corner case of this plan is covered by the tests below.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Corner case
     - Test
   * - back-to-back messages of one connection, the second granted at the
       first one's tail
     - test_review.e1_back_to_back_one_connection
   * - a verdict exactly at the deadline, one cycle late, and in the cycle
       its last beat is first valid, with MAC stalls
     - test_review.e5_verdict_at_the_deadline,
       test_meets.verdict_meets_last_beat
   * - a grant meets an ACK or an accepted segment of its connection
     - test_meets.grant_meets_ack, test_meets.grant_meets_accepted_segment
   * - a frame end meets a grant, an ACK, or a pending-ACK set
     - test_meets.frame_end_meets_grant, test_meets.frame_end_meets_ack,
       test_meets.frame_end_meets_pending_set
   * - OPEN meets a first beat, or a connection that is live
     - test_meets.open_meets_first_beat,
       test_meets.open_of_established_connection
   * - a cancel meets the ACK of the message before it
     - test_corners.cancel_meets_previous_ack
   * - an expiry meets an ACK that covers all outstanding data
     - test_recovery.expiry_meets_covering_ack
   * - a third duplicate ACK during a go-back
     - test_recovery.duplicate_acks_during_go_back
   * - an ACK passes a message waiting to be resent, or withdraws a fast
       retransmission
     - test_protocol.fast_retransmission_withdrawn,
       test_recovery.go_back_with_new_messages
   * - sequence numbers across 2^32 during recovery
     - test_recovery.recovery_across_the_wrap
   * - a zero window, or a head larger than the window, with the window
       update lost
     - test_recovery.zero_window_probes, test_protocol.persist_probe
   * - a close with a frame on the wire, a message in progress and verdicts
       outstanding
     - test_lifecycle.abort_in_flight,
       test_lifecycle.peer_reset_with_frame_on_wire
   * - a reopen with an old frame, segment and verdict still in flight
     - test_lifecycle.reopen_ignores_old_generation
   * - a drain that ends or fails
     - test_lifecycle.drain_sends_queued_messages,
       test_lifecycle.drain_fails_at_retry_limit
   * - a command in a state that refuses it, and one that meets a close of
       its own
     - test_lifecycle.commands_in_wrong_states
   * - the send buffer filled to exactly its room by words and by
       descriptors
     - test_corners.send_buffer_filled_exactly
   * - the verdict queue full
     - test_drops.verdict_queue_full
   * - both receive FIFOs full, the host stream stalled under app traffic
     - test_drops.receive_room_drops,
       test_drops.host_stall_keeps_segments_flowing
   * - a good segment dropped for room
     - test_rxerrors.room_drop_keeps_ack_and_window
   * - every receive error, RST, SYN and FIN row
     - test_rxerrors.receive_error_rows, test_rxerrors.rst_and_syn,
       test_rxerrors.fin_rows
   * - a gap inside a message, before its last beat included
     - test_drops.message_drops
   * - a segment that ends as an aborted frame ends, and an owed ACK against
       a retransmission and against a close
     - test_owed.cancelled_frames_with_peer_data,
       test_owed.retransmission_ahead_of_owed_ack,
       test_owed.owed_ack_in_state_and_after_close
   * - a new message during a go-back, also when an ACK covers part of it
     - test_recovery.new_message_after_go_back,
       test_recovery.new_message_after_partly_acknowledged_go_back
   * - host receive frames with the FCS mark and cut after 95 beats, host
       transmit frames over 128 beats
     - test_host.receive_marks, test_host.transmit_discards
   * - reset in mid-traffic, during recovery and closes, and every port in
       the first cycle after it
     - test_reset.reset_in_mid_traffic,
       test_reset.access_in_first_cycle_after_reset,
       test_corners.reset_with_lifecycle_in_progress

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
     - test_review.e3_old_segments_answered (the peer loses the engine's
       ACKs and resends old segments and keepalives, each of which must get
       exactly one pure ACK), test_rxerrors.out_of_order_and_old,
       test_impair.engine_acks_lost, connsched receive_table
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
   * - The verdicts of dropped speculative messages, and of messages of a
       connection that was aborted or reopened, must still be consumed, so
       later verdicts bind to the right message.
     - test_review.verdict_binding (12 drops of four kinds, each followed by
       a speculative message that the skipped verdict would have decided
       wrongly), test_lifecycle.abort_in_flight,
       test_lifecycle.reopen_ignores_old_generation

Protocol models
---------------

``make model`` runs the Murphi models of the message protocol and of the
pipelines outside CI. The Order-entry protocol models notes give each run's
size, result and what it leaves out. Nine runs are made: messages_transmit,
messages_receive, messages_lifecycle, messages_drain, pipeline_transmit,
pipeline_receive, pipeline_retransmit, pipeline_lifecycle and
pipeline_lifecycle_receive.

Each counterexample the models found is meant to become a test:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Counterexample
     - Model
     - Test
   * - window past the peer's right edge
     - message model
     - test_protocol.window_past_right_edge, connsched ack_window
   * - window invariant after reordered ACKs
     - message model
     - test_protocol.reordered_window_only_acks
   * - fast retransmission after the ACK
     - message model
     - test_protocol.fast_retransmission_withdrawn, conn duplicate_acks
   * - lost window update
     - message model
     - test_protocol.persist_probe, test_recovery.zero_window_probes, conn
       window_probe
   * - verdict entry reused
     - pipeline_transmit
     - test_protocol.verdict_entry_reuse
   * - stale pure ACK after an abort
     - pipeline_transmit
     - test_protocol.abort_then_ack
   * - pending ACK lost in a collision
     - pipeline_receive
     - test_meets.frame_end_meets_pending_set, connsched pending_ack
   * - release under a retransmission
     - pipeline_retransmit
     - txbuf release hold scenario; test_recovery.expiry_meets_covering_ack
       places the ACK around the expiry but writes no message into the
       freed space, so the top-level test of the model notes is not written
       yet
   * - timer lost to a same-cycle ACK
     - pipeline_retransmit
     - conn ack_meets_frame_end; no top-level test yet
   * - close after the last beat was offered
     - pipeline_lifecycle
     - txframe kills (a close in the cycle the last beat is first valid and
       one cycle later); no top-level test yet
   * - drain ends with the peer unacknowledged
     - messages_drain
     - conn drain_waits_for_ack; no top-level test yet

Formal proofs
-------------

``make formal`` proves properties of five engine units with SymbiYosys,
beside the gate's proofs. Each unit sits alone in a harness in formal/ with
free inputs, and the harness keeps a small model of what the unit owes:
verdicts falling due, committed words, frames that are not yet resolved.
Every property is written twice, as an immediate assertion for the proof and
as concurrent SVA, and a Verilator run of the same harness checks the SVA
form under random traffic on a fixed seed. The RTL files are not changed.
Where a property needs the unit's own state (the verdict queue's slots, the
message input state, the scheduler's requests and loads, the connection
table's second segment stage), the harness reads it by its hierarchical
path.

.. list-table::
   :header-rows: 1
   :widths: 14 50 12 12 12

   * - Unit
     - Properties
     - Size
     - Engine and depth
     - Run time
   * - prg_oe_rxfifo
     - the used count equals the model's; only committed words are valid at
       the output; a committed word is valid at the output within 2 cycles;
       a tracked word leaves once, in write order and with its data, unless a
       rewind drops it before its commit
     - WORDS 4, WIDTH 4
     - abc pdr, unbounded
     - 18 s
   * - prg_oe_sched
     - at most one connection loaded per cycle; a new grant goes only to a
       connection that was live and not closing in its load cycle; no grant
       of any kind to a connection while its speculative message frame,
       granted before its pass, has not ended, or while a message granted
       before its end event has not seen that event; a held grant keeps every
       field but the killed bit, which only rises; one grant event per new
       grant with its kind, connection and length; a connection that asks for
       a frame in every cycle is granted after at most 7 grants to others,
       host frames included
     - CONNECTIONS 4
     - abc pdr, unbounded
     - 8 s
   * - prg_oe_txframe_out
     - the abort mark only on a last beat; no gap after a beat that is not
       the last; a stalled beat is held; the mark equals the verdict table
       and a close of the frame's connection as they stand in the cycle the
       last beat is first valid, and is held from then on; exactly one
       frame-end report per last beat, in the next cycle, with the frame's
       fields, good exactly when unmarked, late when the verdict was still
       waiting at the first offer, and stale after a close of its connection
     - CONNECTIONS 4
     - abc pdr, unbounded
     - 1 s
   * - prg_oe_txin
     - every speculative first beat takes a free entry, a dropped message's
       included; one waiting entry and one queue slot per verdict owed, and
       ``o_verdict_ready`` high exactly while a verdict is owed; the waiting
       entries are exactly the queued ones, each queued once; the entry of a
       tracked message keeps its connection and generation, waits until the
       verdict that is its own by position, then holds that verdict until it
       is freed, and is not taken again before
     - CONNECTIONS 4, the package's 32 verdict entries
     - abc bmc3, bounded at 13 cycles
     - 57 s
   * - prg_oe_conn
     - while connection 0 is live, snd_nxt is no further from snd_una than
       snd_gnt is, and snd_gnt no further than the largest send buffer
       (16,384 bytes), all modulo 2^32; the ACK of a segment in its second
       cycle lies above snd_una and at or below snd_nxt; that stage follows a
       summary
     - CONNECTIONS 4, events of connection 0
     - smtbmc yices, k-induction at depth 3
     - 44 s

Run times are wall clock on one core of the shared machine, from a run of
``make formal-pieces`` with two jobs that passed all 36 pieces of both
blocks (25 SymbiYosys tasks and 11 Verilator runs) in 5 minutes 16 seconds.
An earlier run gave 65 s for the verdict queue proof. Every unit also has a
cover task (smtbmc with yices) that must reach its listed states: a tracked
word leaving a full FIFO and one leaving after a rewind, a tracked verdict
right after another one and a passed entry being freed, a grant after a wait
of exactly 7 others and grants after a speculative frame end and after a
message end, a good speculative frame after a stalled last beat and a marked
one taken at its first offer, and an advancing ACK in the cycle of a good
frame end.

The verdict queue proof is bounded. That no verdict is lost rests on the fact
that a full queue leaves no free entry, which is a counting argument over 32
distinct entries. With k-induction (smtbmc with yices) the proof timed out
after 10 minutes at depth 3 and made no progress in shorter runs at depths 1
and 2, and two abc pdr runs were stopped after about 10 minutes each, with
and without the queue invariants. We bounded the proof at 13 cycles after reset, which runs
in about a minute. Thirteen cycles hold at most 12 first beats, so the queue
never fills within the bound. The Verilator run covers the full queue (see
below), and its SVA includes the invariants of the queue.

The harnesses assume only what the neighbouring units guarantee:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Unit
     - Assumptions
   * - prg_oe_rxfifo
     - a write only with room, a rewind without a write or commit, a pop only
       while valid
   * - prg_oe_sched
     - a close only in the cycle the connection's view stops being live, and
       no frame end names the descriptor of the message held in the grant
       register; heads, retransmission heads, views, verdicts, message ends,
       frame ends, host requests and the grant ready are otherwise free
   * - prg_oe_txframe_out
     - the builder offers a beat in every cycle of a frame once its first
       beat is taken, and the kill select names at most one connection
   * - prg_oe_txin
     - none after reset
   * - prg_oe_conn
     - events name connection 0 only; a summary at most every other cycle;
       OPEN only while not live, DRAIN only while established, ABORT only
       while live; a grant only while live, of 1 to 256 bytes, and only while
       the granted bytes stay within the largest send buffer; the bytes that
       a frame end and a rollback of one cycle give back or send are at most
       the granted bytes not yet sent; segment fields, timer settings, time
       base and heads are otherwise free

We checked that each harness fails on small faults, by proving copies of the
RTL with one line changed:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Unit
     - Fault
     - Failing property
   * - prg_oe_rxfifo
     - a commit leaves out the word written in its own cycle
     - tracked_word_in_order
   * - prg_oe_rxfifo
     - a rewind keeps the words written since the last commit
     - used_matches_model, tracked_word_in_order
   * - prg_oe_sched
     - a retransmission request ignores an unresolved frame
     - grant_only_when_resolved
   * - prg_oe_sched
     - the host turn is always set
     - none, because the next load after a host grant still sees that grant
       in the register, which keeps the host out, so the bound holds
   * - prg_oe_txframe_out
     - the late flag is not cleared when a new beat is loaded
     - report_matches_frame
   * - prg_oe_txframe_out
     - a close at the first offer no longer marks the frame
     - mark_follows_verdict_at_first_offer
   * - prg_oe_txframe_out
     - the frame-end report is held high
     - one_report_per_frame
   * - prg_oe_txin
     - the waiting queue is written with the next entry's index
     - tracked_entry_queued, waiting_entries_queued
   * - prg_oe_txin
     - a dropped speculative message takes no entry
     - one_waiting_entry_per_owed_verdict, verdict_ready_when_owed
   * - prg_oe_conn
     - an ACK above snd_nxt is taken as an advance
     - the induction no longer closes, on late_ack_between_una_and_nxt
   * - prg_oe_conn
     - a rollback adds its length to snd_gnt
     - the induction no longer closes, on snd_una_not_past_snd_nxt

Each harness also runs in Verilator for 200,000 cycles on seed 1 with random
resets, and fails if its named events stay below a minimum:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Harness
     - Stimulus
     - Events in the run
   * - prg_oe_rxfifo
     - writes, commits and rewinds, with the reader in fast and slow phases
     - 8,624 tracked words delivered and 1,622 rewound
   * - prg_oe_sched
     - connections closing and reopening, random heads and verdicts, frame
       ends in grant order from two frame slots, steady phases in which every
       connection and the host keep asking
     - 39,649 connection grants, 20,647 grant loads while a live connection
       was held back, and 9,991 grant loads after connection 0 had waited
       for four or more
   * - prg_oe_txframe_out
     - frames of 1 to 6 beats, verdicts changing around each last beat,
       closes, MAC stalls in phases
     - 14,733 good frames, 12,356 marked and 2,854 late, and 12,414 cycles
       of a marked last beat held by the MAC
   * - prg_oe_txin
     - messages of one to three beats (some short, long or paused), mostly
       speculative, phases with verdicts withheld, closes and reopens
     - 2,372 tracked verdicts, 2,371 tracked entries freed, and 66,039
       cycles with all 32 verdicts owed
   * - prg_oe_conn
     - OPEN at random sequence numbers (a quarter of them just below 2^32),
       grants up to the send buffer, good and aborted frame ends and
       rollbacks within the granted bytes, ACKs around snd_una and snd_nxt
       every other cycle at most, a timer that expires, rare ABORTs, resets
       held for two cycles
     - 42,509 advancing ACKs, 64,346 good frame ends, and 32,118 rollbacks
       and aborted frames

The frame-end, discard and close ports of the verdict table are free in the
proof, but the Verilator run drives only closes, because the table's own
assertions require that a frame end or discard names a held entry.

These are not proved:

- The send buffer and its walk (descriptor order, no overwrite of a live
  descriptor, one release per message), the receive parser and the receive
  output's realignment have no proof.
- The connection table is proved for its send sequence fields only, and
  with events of one connection. That snd_nxt stays within snd_una plus the
  peer's window, the receive sequence, the timers and the lifecycle are
  tested in simulation.
- The frame builder is proved at its output register only. That the builder
  offers every beat of a frame without a gap, which depends on the payload
  sum arriving in time, is assumed there and tested in simulation.
- The scheduler's bound is counted in grants, for a connection whose request
  stays up. Eligibility itself (due time, window, retransmission order) and
  the specification's bound in cycles are tested in simulation, not proved.
  Frame ends are matched to unresolved frames by descriptor.
- The verdict queue is proved for 13 cycles after reset. The due time,
  payload sum and message end events of prg_oe_txin are not proved.
- CONNECTIONS is 4 in every harness, and the package fixes VERDICTS and the
  widths. The receive FIFO is proved at 4 words (the shipped one has 256).
  An 8-word proof took 6 minutes 23 seconds on the loaded machine and was
  dropped.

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
     - dv/oe/run.py on all five sets with ``--coverage``, 258 test runs and
       the model self-tests, TEST_JOBS at a time
   * - ``make test-oe-unit``
     - dv/oe_unit/run.py with ``--coverage``, 88 runs (txbuf 3, txframe 24,
       rxpath 14, connsched 36 and conn 11)
   * - ``make test``
     - both of the above beside the gate's tests
   * - ``make coverage``
     - the engine's line, branch and cover-point check on the data that
       ``make test`` left, beside the gate's
   * - ``make formal``
     - the engine's ten SymbiYosys tasks and five Verilator runs beside
       the gate's, FORMAL_JOBS at a time; a single piece runs as, for
       example, ``make formal-proof-prg_oe_txin-bounded`` or
       ``make formal-sim-prg_oe_sched``
   * - ``make model``
     - the protocol model runs, outside CI

dv/oe/run.py takes ``--only`` with module or module.test names, ``--sets``,
``--jobs``, ``--build``, ``--rtl``, ``--coverage`` and ``--list``, and prints
a table of results and of the measured targets. dv/oe_unit/run.py takes
``--only`` with bench names, ``--jobs``, ``--build``, ``--rtl`` and
``--coverage``, and the runner of each bench also takes ``--config``,
``--test``, ``--seed`` and ``--coverage``. Both runners end
with ``N passed, N failed``. A failing test listed in dv/known_issues.txt
(``oe.`` or ``unit.connsched.`` names) counts as neither. Setting PRG_SEED
moves the seeds of the mixed, stress and impairment tests, to explore beyond
the fixed ones.

Results
-------

We ran ``python3 dv/oe/run.py --jobs 3`` on every set with the final RTL and
model. It ended with 243 passed, 0 failed and no known issue: 73 on small, 79
on default, 32 on large, 19 on deep, 39 on wide, and the model self-tests (91
cases) as one run. The figures below come from that run.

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
     - 1,018, 118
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
     - 1,080
     - 34 cycles

The random tests of test_traffic gave these counts on default:

.. list-table::
   :header-rows: 1

   * - Counter
     - mixed_traffic
     - mixed_traffic_window_changes
     - stress
   * - VERDICT_PASS, VERDICT_CANCEL
     - 495, 274
     - 285, 129
     - 312, 319
   * - LATE_VERDICT, LATE_PASS, LATE_CANCEL
     - 41, 25, 16
     - 17, 12, 5
     - 313, 163, 150
   * - TX_MESSAGE_FRAMES, TX_ABORTED_FRAMES
     - 1,356, 130
     - 720, 49
     - 708, 327
   * - TX_ACK_FRAMES
     - 205
     - 88
     - 179
   * - RX_DELIVERED, RX_TRIMMED
     - 169, 16
     - 88, 7
     - 56, 4
   * - RX_OUT_OF_ORDER, RX_OLD
     - 22, 36
     - 3, 13
     - 4, 140
   * - RX_BAD_CHECKSUM, RX_BAD_FCS
     - 8, 7
     - 3, 4
     - 1, 6

Over all sets, the 33 runs of test_impair applied 1,759 impairments (among
them 158 lost, 179 duplicated, 156 reordered, 333 delayed and 151 corrupted
engine frames, 347 dropped engine ACKs, 62 closed windows and 19 peer
resets). The engine answered with 2,968 retransmission frames, 365 fast
retransmissions, 293 timeouts and 95 window probes, and every run ended with
the peer's and the app's streams and every counter equal to the model's.
Over every test that prints its counters, 2,085 frames were aborted for a
late verdict, 1,105 of their messages were sent again after a pass and 980
discarded after a cancel.

Coverage
--------

Both engine runners take ``--coverage``, which builds with Verilator's
``--coverage-line`` and ``--coverage-user`` and writes one data file per
simulation (per module and set at the top level, per test in the unit
benches, per size for txbuf). ``make test`` passes it to both. The top-level
coverage builds also bind the cover points of dv/oe/tb/prg_oe_cover.sv into
prg_oe_top. Plain builds, which the mutants use, leave them out.

``make coverage`` runs dv/coverage/check.py, which merges the engine's data
apart from the gate's and counts lines and branch arms of rtl/prg_oe_*.sv by
the gate's rules (see the Albany-PTR verification plan, Coverage). The shared
files (prg_fifo.sv and the RAM wrappers) count in the gate's figure only. The
engine's table ends with its own total line, and the check fails when:

- either engine total is below 90%;
- a run planned in dv/oe/run.py or one of the txbuf, txframe, rxpath,
  connsched and conn benches left no data;
- any engine data is older than an RTL file or the cover points;
- a cover point has fewer than 10 hits, has no data, or the data names a
  point that the source lacks.

Exclusions are matched by the text of the source line, so they do not depend
on line numbers. The engine has two, the lines of the parameter range
function in prg_oe_top.sv, which is evaluated only during elaboration.

Figures
~~~~~~~

These figures come from the ``make coverage`` step of a ``.ci/run`` on a
clean clone of this tree, after its ``make test`` had run every engine test
and bench on coverage builds. The gate's figures were 1209 of 1209 lines and
457 of 457 arms in the same run.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branch arms
   * - prg_oe_conn.sv
     - 249 of 249
     - 89 of 89
   * - prg_oe_conn_timer.sv
     - 103 of 105
     - 33 of 34
   * - prg_oe_csr.sv
     - 298 of 298
     - 113 of 113
   * - prg_oe_csr_counters.sv
     - 81 of 81
     - 11 of 12
   * - prg_oe_pkg.sv
     - 8 of 8
     - none
   * - prg_oe_rxfifo.sv
     - 24 of 24
     - 11 of 11
   * - prg_oe_rxout.sv
     - 101 of 101
     - 33 of 34
   * - prg_oe_rxparse.sv
     - 278 of 278
     - 101 of 101
   * - prg_oe_sched.sv
     - 176 of 176
     - 61 of 61
   * - prg_oe_txbuf.sv
     - 171 of 171
     - 52 of 52
   * - prg_oe_txbuf_walk.sv
     - 265 of 265
     - 110 of 110
   * - prg_oe_txframe.sv
     - 251 of 251
     - 69 of 69
   * - prg_oe_txframe_csum.sv
     - 57 of 57
     - 8 of 8
   * - prg_oe_txframe_host.sv
     - 57 of 57
     - 15 of 15
   * - prg_oe_txframe_out.sv
     - 61 of 61
     - 24 of 24
   * - prg_oe_txin.sv
     - 186 of 186
     - 66 of 66
   * - engine total
     - 2366 of 2368 (99.9%)
     - 796 of 799 (99.6%)

prg_oe_top.sv has no coverage point left after its two excluded lines. On
the RTL before the owed ACK and the resend-owed flag, test_closure raised the
total from 2317 of 2320 lines and 775 of 782 arms. It took the zero-timeout
arm of the timer, the stalled write and read responses of prg_oe_csr.sv and
the close in the cycle of a message's last beat in prg_oe_txin.sv, and
brought cover_open_meets_first_beat, cover_command_meets_tick,
cover_drain_end and cover_retry_failure to their minimum. As for the gate, line coverage says little on its own,
since most of a pipeline runs in every cycle.

Three arms are not taken, and none is excluded:

- prg_oe_conn_timer.sv, the timer at an expiry with snd_una = snd_nxt and no
  probe wanted, in the cycle in which a message frame ends good. The
  specification now states that the frame end wins and the timer is started,
  as the RTL does, but no test places the two in one cycle yet.
- prg_oe_csr_counters.sv, the saturation of a counter at 0xFFFFFFFF. It needs
  2^32 events of one kind, and no register presets a counter.
- prg_oe_rxout.sv, the all-ones keep of a flush beat, which needs 16 or more
  bytes left when a segment's stored words run out. We found no stimulus
  that reaches it and did not prove that none exists.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` on prg_oe_top's own nets and ports,
so it does not depend on the units' internals. It does depend on the names
of those nets and of the struct fields it reads, and a rename makes the
coverage builds fail to compile rather than pass unnoticed. An ACK is taken as applied in
the cycle before snd_una of the connection view changes, a segment as
accepted in the cycle before rcv_nxt changes, and an expiry as c's tick
(TIME[7:0] = c) with one tick left on a running timer. An event that meets
one of these is delayed by a cycle in the cover module to line up with it. A
point counts cycles, so a condition that lasts (a full verdict queue, a full
send buffer, a go-back across 2^32) counts every cycle it holds. Every point
needs 10 hits over the merged runs.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Point
     - Counted when
     - Hits
   * - cover_grant_meets_ack
     - a grant of c in the cycle in which an ACK of c is applied
     - 490
   * - cover_grant_meets_accepted_segment
     - a grant of c in the cycle in which a segment of c is accepted
     - 229
   * - cover_verdict_during_last_beat
     - a speculative frame ends late and its verdict is known at its end
     - 341
   * - cover_frame_end_meets_grant
     - a frame end of c and a grant of c in one cycle
     - 241
   * - cover_frame_end_meets_ack
     - a frame end of c in the cycle in which an ACK of c is applied
     - 667
   * - cover_frame_end_meets_pending_set
     - a good frame end of c that carried rcv_nxt, and the pending ACK still
       set after it
     - 554
   * - cover_open_meets_first_beat
     - OPEN of c takes effect in the cycle of a first beat for c
     - 18
   * - cover_open_of_live_connection
     - OPEN of a live connection answered SLVERR
     - 25
   * - cover_first_beat_meets_verdict
     - a verdict transferred in the cycle after its first beat
     - 27
   * - cover_expiry_meets_ack
     - c's timer expires in the cycle in which an ACK of c is applied
     - 5 (below)
   * - cover_third_duplicate_in_go_back
     - the duplicate ACK count of c reaches three during a go-back
     - 104
   * - cover_ack_passes_resend
     - an ACK of c passes the whole message waiting to be resent
     - 70
   * - cover_cancel_meets_ack
     - a cancel of a message of c in the cycle in which an ACK of c is applied
     - 41
   * - cover_close_meets_frame
     - a close of c while a frame of c is granted or on the MAC stream
     - 130
   * - cover_close_meets_message
     - a close of c while a message of c is in progress at the input
     - 15
   * - cover_command_meets_segment
     - a command and a segment summary of the same connection in one cycle
     - 12
   * - cover_command_meets_tick
     - a command for c on c's tick with its timer running
     - 10
   * - cover_verdict_queue_full
     - 32 speculative first beats wait for their verdicts
     - 115,545
   * - cover_send_buffer_full
     - an established connection without room
     - 80,831
   * - cover_app_room_drop, cover_host_room_drop
     - a segment or host frame dropped for receive FIFO room
     - 56, 70
   * - cover_message_gap
     - a message dropped for a gap
     - 40
   * - cover_fast_retransmission, cover_timeout, cover_window_probe
     - a fast retransmission, an expiry with data outstanding, a probe grant
     - 421, 549, 117
   * - cover_recovery_across_wrap
     - a go-back whose recover point lies across 2^32 from snd_una
     - 7,368
   * - cover_close_abort, cover_peer_reset, cover_drain_end,
       cover_retry_failure
     - a close by ABORT, by the peer's RST, at the end of a drain, at the
       retry limit
     - 572, 34, 59, 77
   * - cover_reopen
     - OPEN of a connection opened before
     - 543
   * - cover_reset_with_frame_on_wire
     - reset asserted while a frame was on the MAC stream
     - 54

One point is below its minimum and is listed in dv/known_issues.txt with its
reason, so ``make coverage`` counts it as a known issue rather than a
failure. A point that the file lists and that reaches its minimum
passes, and a point below its minimum that the file does not list fails.

- cover_expiry_meets_ack. test_closure.expiry_meets_partial_ack sweeps an ACK
  across one expiry tick per set, and the random tests seldom place an ACK
  in that cycle. It had 11 hits before the resend-owed flag and the close
  fixes changed the timing of these runs.

cover_close_meets_message (15 hits) and cover_command_meets_segment (12)
were below their minimum too, until the close tests of test_closure were
added and abort_meets_segment ran its whole sweep.

Closure tests
~~~~~~~~~~~~~

dv/oe/tests/test_closure.py holds the directed tests written for the holes
above. Each tests a rule of the specification, the model checks every
response, frame and counter, and each asserts the following on top.

.. list-table::
   :header-rows: 1
   :widths: 26 42 32

   * - Test
     - Stimulus
     - Asserted beyond the model
   * - register_responses_stalled
     - BREADY and RREADY low in 60% of cycles under writes and reads answered
       OKAY and SLVERR, with messages beside them
     - each response held unchanged until taken, and both kinds stalled
   * - zero_timeout_taken_as_one
     - RETRANSMIT_TIMEOUT 0, BACKOFF_LIMIT 0, every data frame lost
     - the resends one tick apart, and the connection failed
   * - open_meets_first_beat_each_connection
     - six OPENs answered in the cycle of a first beat for the connection
     - each message dropped for its closed connection
   * - drain_of_idle_connection
     - DRAIN of a connection with nothing queued, three times
     - closed within a tick, STATE closed, reopened
   * - expiry_meets_partial_ack
     - an ACK of the first of two messages placed from ten cycles before to
       four after the expiry tick
     - the timer still running when the ACK wins, expiries in one run of
       offsets ending at the last, the boundary within the five cycles
       allowed
   * - abort_meets_tick
     - ABORT answered 1 to 5 cycles around c's tick with a message
       outstanding, five rounds
     - the timer stopped after the close
   * - abort_at_each_message_beat
     - ABORT placed from before the first beat to after the last beat of a
       four-beat message
     - the sweep crossed the close
   * - abort_meets_segment
     - ABORT placed around the arrival of segments of 1 to 300 bytes
     - the sweep crossed the close
   * - failure_meets_frame_end_and_grant
     - RETRANSMIT_TIMEOUT 1, RETRY_LIMIT 0, no ACK; a 64-byte message's
       first beat swept from 16 cycles before to 2 after the failing tick
     - every frame of the connection whose last beat is first offered in
       the tick or later carries the abort mark, no frame is granted from
       the tick on, counters equal to the model's
   * - abort_meets_segment_application
     - a 20-byte in-order segment, ABORT with BVALID 1 to 6 cycles after its
       last beat, twice each
     - app bytes, RCV_NXT and RX_DELIVERED all applied or all unchanged,
       applied only with the ABORT after the application cycle
   * - drain_end_meets_segment_application
     - DRAIN of an idle connection, a 20- or 60-byte segment ending 0 to 6
       cycles before the drain's tick
     - a segment applied in or before the tick holds the drain and is
       acknowledged before a later tick ends it; a later one has no effect
       and the drain ends in that tick
   * - failure_meets_segment_application
     - a failing tick with a segment that does not acknowledge the
       outstanding message ending 0 to 6 cycles before it, twice each
     - the segment applied whole only when applied before the tick,
       otherwise without effect
   * - close_in_last_beat_stall
     - a 97-byte frame whose last beat is held by the MAC for two cycles,
       with an ABORT or a peer RST closing the connection in the stall; pass,
       cancel and non-speculative variants, then a reopen
     - the frame ends as its latched mark says, the engine runs on, and the
       reopened connection sends and is checked normally

abort_at_each_message_beat failed until the scheduler stopped granting a
connection in the cycle in which its ABORT takes effect. The last five tests
failed on the RTL before the close of a failure or drain end was taken in its
own cycle, before a segment's delivery, writes and counts were taken in one
cycle, and before the scheduler's pass check left out stale frame ends.
Every test in the table now passes.

Run time
~~~~~~~~

We timed the engine's part of ``make test`` at TEST_JOBS=2, first on plain
builds and then on coverage builds of the same tree before test_closure. The
machine was shared with other builds, with a load average of 7 to 15, so the
figures are rough.

.. list-table::
   :header-rows: 1

   * - Target
     - Plain
     - Coverage
   * - ``make test-oe-unit``
     - about 717 s
     - 897 s
   * - ``make test-oe``
     - 790 s
     - 1,051 s
   * - both
     - 1,507 s
     - 1,948 s (+441 s, +29%)

The largest part of the top-level increase is the build of the large and
wide sets (440 and 512 s against 180 and 155 s). test_closure, timed alone on
its existing builds, took 9 s for both of its sets. The plain unit figure is the whole run less the
top-level runner's own time. We did not time TEST_JOBS=4, which CI uses.

A second ``make test-oe`` on the final tree, test_closure included and the
coverage builds already in place, took 622 s and ended with 255 passed, 0
failed and 4 known issues (the two known tests on small and default). The
coverage figures above did not change.

Owed ACK, host marks and resend order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The figures above predate the owed ACK, the host receive marks and the host
discard count. With the scheduler's owed ACK and resend-owed flag and the host
marks and discard count in the RTL, we ran every module on every set of its
plan with ``--jobs 2``, in several runs of ``--only`` over the same RTL. All
267 runs passed, with the model self-tests (102 cases) in each run.

On the RTL with the host marks but without the owed ACK, the model's owed
ACK check failed mixed_traffic and stress of test_traffic on small and
default, mixed_traffic_window_changes on small, five tests of test_impair on
each of small and default, and test_owed.cancelled_frames_beside_other_traffic
on small, each with a message frame granted after an aborted frame that owed
an ACK. test_owed.owed_ack_in_state_and_after_close failed there on STATE bit
14. test_owed.cancelled_frames_with_peer_data and the go-back tests of
test_recovery passed on that RTL too, so they do not tell the two designs
apart.

.. list-table::
   :header-rows: 1

   * - Figure
     - small
     - default
   * - aborted frames that owed an ACK, alone and beside other traffic
     - 60, 70
     - 60, 70
   * - longest answer to a segment in test_owed (bound)
     - 99 (620)
     - 99 (1,080)
   * - new message after the last resend's first beat (bound)
     - 10 (558)
     - 10 (1,018)
   * - host receive frames with the FCS mark, cut, plain
     - 31, 9, 31
     - 31, 9, 31

We ran the whole plan again on a later RTL, which also moves the
retransmission timers into a unit of their own and discards host transmit
frames over 95 beats. Of the 267 runs, 241 passed and 26 failed, every failure
because a host transmit frame of 96 to 128 beats (2,048 bytes in these tests)
was not sent: test_host.transmit_discards on small and default,
test_drops.host_transmit and the three tests of test_traffic on all five sets,
test_reset.reset_in_mid_traffic on small, default and large, and
test_targets.frames_back_to_back on default. They are listed in
dv/known_issues.txt.

What is not covered yet
-----------------------

- Coverage. Three branch arms are not taken, and three cover points are
  below their minimum and listed as known issues (see Coverage).
- Formal. Five units have proofs, and the verdict queue's is bounded at 13
  cycles (see Formal proofs). The send buffer, the receive parser and
  output, the registers and the top have none, and the connection table's
  proof covers its send sequence fields only.
- Layout. Two runs of ``make pnr-oe`` stopped in detailed placement after
  clock tree synthesis, and the engine has no routed layout and no
  gate-level run (see the layout notes, Order-entry engine layout).
- Mutants. dv/mutants/oe_mutants.tsv holds the engine's rows, and ``make
  mutants`` runs them beside the gate's. Their results on the current RTL are
  in the README.
- The four counterexamples of the retransmission and lifecycle runs are
  tested in the unit benches only, with no top-level test yet (see Protocol
  models).
- The connsched bench never lets a timer expire or a connection close. The
  conn bench covers those rules for the table alone.
- test_targets runs on the default set only, test_registers not on large
  and deep, test_reset not on deep and wide, test_meets, test_protocol and
  test_rxerrors only on small and default, and test_recovery, test_impair
  and test_lifecycle on three sets each.
- The model accepts a range of cycles where the specification leaves a
  latency to the design (``RX_LAG``, ``RELEASE_LAG``), and either outcome
  where two events may be applied in either order within it, so a slower
  legal path is not flagged.
- There is no gate-level simulation of the engine.
- The model takes an ACK as owed only when the segment that set the pending
  ACK ended ``RX_LAG`` cycles before the aborted frame's end, and leaves STATE
  bit 14 uncompared otherwise. test_owed checks the owed ACK with the
  specification's 5 cycles instead, but only for connection 0 of its own
  stimulus.
- test_owed places peer segments relative to an aborted frame's end as
  predicted at its second beat, which holds only while the MAC is ready
  through the frame. With the MAC stalls of the second test the offsets are
  approximate.
- Which messages of a partly acknowledged go-back are skipped depends on when
  the engine grants the resend after the first, so only the skip of the third
  message is required.
- STATE bit 14 is read against the model directly in one test. Elsewhere it is
  compared only at quiet points, where it is normally clear.
