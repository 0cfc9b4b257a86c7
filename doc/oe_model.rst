Order-entry protocol models
===========================

The sequence rules of the order-entry engine are checked in two Murphi models
before prg_oe_conn and prg_oe_sched are written. The message model has one
connection, a lossy network that reorders in both directions, and the peer,
with one atomic rule per event. The pipeline model has the transmit and receive
pipelines of one connection, with one rule per clock edge that advances every
stage. Both run under ``make model`` with rumur, outside CI, and the target
fails if a model finds an error or cannot run. The rules that the models
showed to be wrong or missing are listed under Decisions and are meant for the
Order-entry TCP engine interface specification.

Message model
-------------

The engine side holds, per message, its state (unsent, granted, sent, and the
end states acknowledged, cancelled, dropped and reset), the speculative flag,
the verdict and the message end event. The connection holds snd_una, the
granted pointer snd_gnt, snd_nxt, snd_wnd with SND.WL1 and SND.WL2, rcv_nxt,
the pending ACK, the duplicate-ACK count, a fast retransmission request and a
go-back pointer. One frame is in flight at a time. It is granted with the
sequence number and acknowledgement number captured, and it ends good or with
the abort mark by the rule of the specification. An aborted frame never
reaches the network.

Each direction of the network is an unordered set of two segment slots, so
any two segments can arrive in either order, and any segment can be lost
(a full network loses the new one). The peer is an ordinary TCP receiver
without reassembly. It applies the acceptability test of RFC 9293 section
3.10.7.4 with a receive buffer of two bytes that its application drains at any
time, acknowledges at once every data segment that it accepts and every
segment that it rejects, sends a window update when its application reads, and sends its own data bytes with
retransmission from its snd_una. It can also send one RST, either exactly at
its snd_nxt (and then answer a challenge ACK with a RST at the ACK number, as
RFC 5961 section 3.2 describes) or one byte past it.

Messages are small ids in arrival order, 1, 2 and 1 bytes long, and sequence
numbers are taken modulo 8 with the engine's first sequence number at 6, so
the stream wraps. Events that the engine does not expect are explicit errors:
an ACK of bytes never sent, a retransmission with no sent message at its
sequence number, a segment that straddles the peer's rcv_nxt, and a good
frame past the peer's window.

The checks are:

- the peer accepts each message once, in message order, and only a passed or
  non-speculative message (checked at every acceptance);
- no good frame carries a cancelled or dropped message, and a good frame
  starts at snd_nxt;
- snd_una ≤ snd_nxt ≤ snd_gnt, and snd_gnt never passes the peer's right edge
  (its rcv_nxt plus its free buffer), in modulo arithmetic;
- every message reaches exactly one end state (a second one is an error);
- from every reachable state a state can be reached in which every message
  has its end state, every verdict has been consumed and the peer's bytes are
  acknowledged with no ACK pending (rumur liveness property), and no reachable
  state is stuck (rumur deadlock check).

Pipeline model
--------------

The pipeline model follows the cycle numbering of the interface specification.
Each rule is one clock edge. Its inputs are chosen freely every cycle: a first
beat (plain or speculative, one or two beats, or a speculative message that
fails its first-beat checks), a valid beat or a gap inside a message, a
verdict (pass or cancel) while the port is ready, a peer segment summary
(one data byte, or an ACK with the window closed or open), and the MAC's
ready while a frame is on the stream.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - descriptor per message
     - state, speculative, length, verdict index, age since the first beat,
       complete, dropped
   * - verdict queue
     - two entries (state waiting, pass, cancel or free, and message done),
       allocation pointer, binding pointer
   * - message end event register
     - message, dropped; applied by the connection in the cycle it is valid
   * - connection table
     - snd_una, snd_gnt, snd_nxt, snd_wnd, rcv_nxt, pending ACK
   * - grant register
     - kind, message, captured sequence and acknowledgement numbers
   * - frame stages
     - the frame being prepared and the frame on the MAC stream (beat count,
       first offer of the last beat, mark at the first offer)
   * - frame done register
     - the ended frame and its mark; applied by the connection in the cycle it
       is valid

A message of one beat makes a frame of 4 beats and one of two beats a frame of
6 beats (8 and 32 bytes behind the 54-byte header). VERDICT_LATENCY is 8, the
smallest value at which the speculative start rule is later than the earliest
arbitration for a one-beat message. The scheduler arbitrates from the state
registered before the edge. The connection applies in one edge the grant
(snd_gnt += L), a frame end (snd_nxt += L on a good end, snd_gnt -= L on an
aborted speculative end, the pending-ACK clear), a message end event
(snd_gnt -= L for a message dropped after its grant) and a peer segment
(snd_una, snd_wnd, rcv_nxt and the pending-ACK set). A frame is unresolved, and
blocks every grant of its connection, from its grant until its frame done or
message end event has been applied. A pure ACK waits while a frame of the
connection is between its grant and its end.

The checks are:

- every good frame starts at the peer's rcv_nxt, that is at the stream
  position of its message among the messages that ended good, and a pure ACK
  carries that position too (E1 in the design review);
- no good frame carries a cancelled or dropped message, and good frames come
  in message order;
- the abort mark of a last beat never changes after its first offer;
- a frame whose message had a pass accepted no later than VERDICT_LATENCY
  cycles after its first beat ends good, unless the message was dropped (E5);
- each verdict binds to the speculative first beat of the same rank, and a
  verdict entry is never allocated while it is in use;
- snd_una ≤ snd_nxt ≤ snd_gnt, with at most one unresolved frame;
- progress (E2): from any state the environment can turn cooperative (no new
  messages or peer bytes, every verdict a pass at once, the window open, the
  MAC ready). From then on every message must end good or discarded, every
  frame must end and every accepted peer byte must be acknowledged by a good
  frame, with no more than 24 cycles between two steps of progress.

We used this bounded progress check instead of a rumur liveness property
because rumur's liveness proof took longer than the state search itself at
these sizes. It is stronger in one respect (a bound) and weaker in another
(one cooperative environment, not every fair one).

Results
-------

``make model`` builds each run into build/model, compiles it with
``cc -O2 -mcx16`` and runs it with two threads and a limit of 300 seconds.
Each size is obtained by rewriting constant lines of the model, so the
committed models keep their largest constants. The whole target took 7
minutes 22 seconds of wall time on a shared machine.

.. list-table::
   :header-rows: 1

   * - Run
     - Size
     - States
     - Rules fired
     - Time
     - Result
   * - messages_transmit
     - 3 messages, no peer data, no RST
     - 1,351,009
     - 10,310,721
     - 49 s
     - no error
   * - messages_receive
     - 1 message, 2 peer bytes, 1 RST
     - 4,103,788
     - 39,859,344
     - 154 s
     - no error
   * - pipeline_transmit
     - 3 messages, no peer data
     - 4,002,318
     - 21,533,532
     - 167 s
     - no error
   * - pipeline_receive
     - 2 messages, 1 peer byte
     - 1,544,688
     - 7,984,180
     - 58 s
     - no error

What was cut
------------

Every size below was chosen so that each run stays under five minutes. The
models leave out:

- A second connection. Verdict binding across connections is covered only
  through messages dropped at the first beat, which take verdict entries the
  way another connection's messages would. Abort, drain and reopen with a new
  generation are not modelled.
- In the message model, peer data and RST together with more than one
  message. With three messages and peer data the search passed 50 million
  states. Two messages with one peer byte and no RST were run once by hand
  (10,380,293 states, no error, 540 s with one thread).
- In the message model, overlap of two frames of one connection. The
  pipeline model covers it. A drop after the first beat is allowed for the
  first message only.
- The retry limit, backoff, FIN and the drain timeout. The retransmission
  timer can expire at any time while data is outstanding.
- In the pipeline model, retransmission frames, host frames, the receive
  FIFOs and rxout, and data or windows between closed and fully open. Peer
  segments arrive in order and are never lost. Checksum and FCS failures are
  not modelled, because they only discard a segment.
- Sizes beyond two verdict entries, three messages and two-byte messages.
  Sequence numbers wrap, but only modulo 8 and 16.

Decisions
---------

These rules were not stated, or were stated otherwise, and the models depend
on them. The first four come from counterexamples (listed below).

- The window is taken from every segment whose ACK advances snd_una, in
  addition to RFC 9293's SND.WL1 and SND.WL2 test. Then SND.WL2 equals
  snd_una after every advance and the check snd_gnt + L - snd_una ≤ snd_wnd
  uses a right edge that the peer advertised.
- The invariant snd_nxt ≤ snd_una + snd_wnd does not hold at every cycle even
  when the peer never shrinks its window, because a window-only ACK that is
  reordered behind a later one has the same SEG.SEQ and SEG.ACK and passes
  RFC 9293's test. A testbench checks instead that every new-message frame
  ends at or below the largest SEG.ACK + SEG.WND (scaled) received before its
  grant, and that snd_gnt + L - snd_una ≤ snd_wnd at the grant.
- A fast retransmission that is not yet granted is withdrawn by an ACK that
  advances snd_una, and a retransmission is granted only for a sequence number
  below snd_nxt.
- A persist probe is needed whenever nothing is outstanding and the oldest
  unsent message is eligible except for the window. Since a message is never
  split, this covers a window that is too small for the message, not only a
  zero window. The probe is a pure ACK with sequence number snd_una - 1, which
  lies outside every receive window, so the peer must answer it with its
  current window. A probe at snd_una is acceptable to a peer with an open
  window and is not answered.
- Verdict entries are not allocated by a counter that wraps over entries in
  use. An entry is allocated from the free entries and the binding order is
  kept apart (a queue of entry indices in first-beat order), so that "full"
  means every entry held. With an allocation counter the queue would have to
  count as full while the entry at the counter is held.
- A frame blocks the grants of its connection until the cycle after its frame
  done event has been applied, so that the rollback of snd_gnt is visible to
  the next arbitration. Ending the block in the cycle after the last beat
  sends a pure ACK with a stale sequence number.
- When a frame's good end and a segment that sets the pending ACK reach the
  connection in the same cycle, the pending ACK stays set. The frame carried
  the older rcv_nxt in that case, and the set must win over the clear.
- The engine processes the ACK and window of every good non-RST segment,
  including out-of-order and wholly old ones, as the Receive section of the
  interface specification states. A segment that fails acceptability, or is
  dropped for room, sets the pending ACK.
- A frame granted before its message was complete stops blocking when the
  message end event is applied. The model found no case in which an earlier
  release (at the last beat) gives a wrong sequence number, because a pure ACK
  waits while that frame is in flight and the next message is not visible to
  the scheduler before the rollback.

Counterexamples
---------------

Each counterexample below is reproduced by setting the named constant of the
model to the old rule. The message model uses bytes and small windows. The
test for the engine scales them to messages of 64 and 128 bytes.

**Window past the peer's right edge** (``WINDOW_ON_ADVANCE`` false, message
model, 2 messages and 2 peer bytes). The engine sends message A (1 byte at
ISS). The peer sends bytes P and P + 1, both with ACK ISS and window 2, and
P + 1 arrives first, so the window update sets SND.WL1 to P + 1. The peer gets
A, whose byte it has not yet read, and retransmits P with ACK ISS + 1 and
window 1. The ACK advances snd_una, but the window update fails RFC 9293's
test (P is before SND.WL1), so snd_wnd stays 2 and message B (2 bytes) is
granted one byte past the peer's right edge. The fix is the first decision above.

**Window invariant after reordered ACKs** (message model, with an invariant
snd_nxt ≤ snd_una + snd_wnd that the model no longer carries). A is sent and acknowledged by an ACK with window 1. The peer's
application reads and the peer sends the same ACK with window 2, which
arrives first, and the engine sends B (2 bytes). The older ACK then arrives,
passes the test and sets snd_wnd to 1 with 2 bytes outstanding. The fix is the second
decision above.

**Fast retransmission after the ACK** (``WITHDRAW_FAST_RTX`` false, message
model). Three window-probe answers arrive as duplicate ACKs while B is
outstanding and request a fast retransmission. Before it is granted, the ACK
for B arrives and snd_una reaches snd_nxt. The request still stands and no
sent message is at snd_una. In the engine the descriptor at that position is
the next unsent message, which may be speculative with no verdict. The fix is the third
decision above.

**Lost window update** (``PROBE`` false, message model). A is sent and
acknowledged with window 1 while the peer holds A's byte. The peer's
application reads it and the window update (window 2) is lost. B needs 2
bytes, nothing is outstanding, and no segment will ever arrive, so the run is
stuck. The fix is the fourth decision above.

**Verdict entry reused** (``RING_FULL`` false, pipeline model, 3 cycles). In
cycle 0 speculative message A takes entry 0. In cycle 1 speculative message B
fails its first-beat check and takes entry 1, and A's pass is accepted. In
cycle 2 B's verdict is accepted and entry 1 is freed. In cycle 3 A is granted
and speculative message C arrives. One entry is free, so the queue is not
full, but the allocation counter points at entry 0, which A still holds.
C would take it, so A's frame would read C's waiting state and end with the
abort mark although A's pass was in time, and C's verdict would later decide
A. The fix is the fifth
decision above.

**Stale pure ACK after an abort** (``HOLD_TO_APPLY`` false, pipeline model).
Speculative A (1 byte) has no verdict when its last beat is accepted in cycle
X, so the frame ends with the abort mark, and a peer byte arrives in the same
cycle. In cycle X + 1 the frame done event is in its register and snd_gnt
still includes A. With the block released at the last beat, the scheduler
grants a pure ACK with sequence ISS + 1 in that cycle, while the peer's
rcv_nxt is ISS. The fix is the sixth decision above.

**Pending ACK lost in a collision** (``SET_OVER_CLEAR`` false, pipeline
model). A non-speculative frame that carried ACK R ends good in the cycle in
which a peer byte is accepted. The clear (carried ACK equals rcv_nxt R) and
the set reach the pending ACK together. With the clear winning, no later
frame carries R + 1 and the byte is never acknowledged. The fix is the seventh decision
above.

The pipeline model also fails, as it should, with the rules that the design
review replaced: clearing the pending ACK at the grant or at any good end
(``ACK_CLEAR`` 2 and 1) loses a peer byte's ACK, and an abort mark that is
not latched at the first offer (``MARK_LATCH`` false) changes while the MAC
stalls.

Tests
-----

Each counterexample maps onto a top-level test. Scaling is 64-byte messages
and windows in bytes with a window scale of 0.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
     - With the old rule
   * - window past right edge
     - peer window 192. Send A (64 bytes). Peer sends D2 (10 bytes at R + 10,
       ACK ISS, window 192), then D1 (10 bytes at R, ACK ISS + 64, window 128,
       A still unread). Then send B (192 bytes)
     - B waits until an ACK advertises a right edge of at least ISS + 256
     - B is sent ending at ISS + 256, 64 bytes past the right edge
   * - reordered window-only ACKs
     - the peer sends ACK (ISS + 64, window 64) and later ACK (ISS + 64,
       window 192). Deliver the second, send B (128 bytes), then deliver the
       first
     - the scoreboard accepts B, whose end is within the edge advertised
       before its grant
     - a scoreboard that checks snd_nxt ≤ snd_una + snd_wnd flags an error
   * - fast retransmission withdrawn
     - B outstanding. Three duplicate ACKs for snd_una, then in the next cycles
       the ACK covering B while the MAC stalls on a long host frame. A
       speculative message C waits for its verdict
     - no retransmission frame. C is sent only as a new frame after its pass
     - a frame at snd_una carrying C's bytes, or released bytes
   * - persist probe
     - A acknowledged with window 100, B of 128 bytes queued, the peer's
       window update (window 192) dropped
     - at timer expiry a pure ACK with sequence snd_una - 1. The peer's answer
       opens the window and B is sent
     - no frame, and B is never sent
   * - verdict entry reuse
     - connection 0 window 0. Speculative A to connection 0 and its pass. Then
       VERDICTS - 1 speculative messages of length 0 and their verdicts. Then
       speculative C and its cancel, and an ACK that opens connection 0
     - C is accepted, A is sent once with a good end, C is counted as
       cancelled
     - C takes A's entry, A's frame ends with the abort mark, and A is
       discarded by C's cancel
   * - abort then ACK
     - speculative A with its verdict one cycle late, and a peer data segment
       whose summary reaches the connection in the cycle of A's last beat
     - the pure ACK that follows carries sequence ISS and ACK R + length
     - the pure ACK carries sequence ISS + 64
   * - end and set in one cycle
     - a non-speculative frame ends good in the cycle in which a peer data
       segment's summary reaches the connection
     - a pure ACK (or the next frame) carries the new rcv_nxt within the
       specification's bound
     - the peer's segment is never acknowledged
