Order-entry protocol models
===========================

The sequence, retransmission and lifecycle rules of the order-entry engine are
checked in two Murphi models. The message model has one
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

Software can drain, abort and reopen the connection, each at most once a run.
A drain stops new messages and closes the connection once no message is held,
no ACK is pending and no frame is in flight. An abort, or the peer's RST at
rcv_nxt, closes it at once: every held message ends discarded (or dropped, if
its last beat has not arrived), the frame in flight is aborted and the pending
ACK, duplicate count and retransmission requests are cleared. A reopen starts
a new connection with other sequence numbers and an empty network, because
the new handshake keeps old segments out. Verdicts and message ends of the
closed connection still arrive after the reopen.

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
- every message reaches exactly one end state (a second one is an error),
  and a closed connection holds no message;
- a drain ends with no ACK pending and no frame in flight;
- from every reachable state a state can be reached in which every message
  has its end state, every verdict has been consumed, no drain is in progress
  and, on a connection still established, the peer's bytes are acknowledged
  with no ACK pending (rumur liveness property), and no reachable state is
  stuck (rumur deadlock check).

Pipeline model
--------------

The pipeline model follows the cycle numbering of the interface specification.
Each rule is one clock edge. Its inputs are chosen freely every cycle: a first
beat (plain or speculative, one or two beats, or a speculative message that
fails its first-beat checks), a valid beat or a gap inside a message, a
verdict (pass or cancel) while the port is ready, a peer segment summary
(one data byte, or an ACK with the window closed or open), the MAC's
ready while a frame is on the stream, the loss of a good frame, an expiry of
the retransmission timer while it runs, and an ABORT or OPEN command. The ACK
number of a summary is the peer's rcv_nxt, so an ACK sent while a segment is
missing is a duplicate ACK when its window is unchanged.

.. list-table::
   :header-rows: 1

   * - State
     - Contents
   * - descriptor per message
     - state (queued, granted, ended good, acknowledged and released,
       discarded), speculative, length, verdict index, sequence number from
       the grant, age since the first beat, complete, dropped
   * - verdict queue
     - two entries (state waiting, pass, cancel or free, and message done),
       allocation pointer, binding pointer
   * - message end event register
     - message, generation, dropped; applied by the connection in the cycle
       it is valid
   * - connection table
     - live, generation, snd_una, snd_gnt, snd_nxt, snd_wnd, rcv_nxt,
       pending ACK, timer running, duplicate ACK count, fast retransmission
       request, go-back flag, recover point, go-back walk position
   * - grant register
     - kind (new message, retransmission, pure ACK), message, generation,
       captured sequence and acknowledgement numbers
   * - frame stages
     - the frame being prepared and the frame on the MAC stream (beat count,
       first offer of the last beat, mark at the first offer, in flight at a
       close)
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

Retransmission follows the Retransmission section of the interface
specification. A good end of a message frame starts the timer if it is
stopped. An ACK that advances snd_una clears the duplicate count, withdraws a
fast retransmission not yet granted, ends the go-back once snd_una reaches the
recover point, and restarts or stops the timer, and an expiry in the same
cycle has no effect. An expiry with data outstanding sets the recover point
to snd_nxt and starts the go-back walk from the oldest message. In each cycle
the walk presents the first message from its position on that ended good,
lies below the recover point and is not wholly acknowledged by snd_una as
registered, and the scheduler grants it ahead of new messages, with its
first sequence number and the current rcv_nxt. The third duplicate ACK asks
for the message that holds snd_una unless a go-back is in progress. The send
buffer releases the oldest wholly acknowledged message, one a cycle, while no
frame reads it.

An ABORT closes the connection in the cycle it is applied, and it goes first
among the events of that cycle. Held messages are discarded, and every frame
in a stage whose last beat has not been offered is marked as in flight at the
close, so its mark is set from then on. An OPEN increments the generation and
starts new sequence numbers. Frame done and message end events carry the
generation of their frame or message and are applied only while it is the
connection's live generation. The peer starts over at the OPEN.

The checks are:

- every good message frame starts at the stream position of its message
  among the messages that ended good, and a pure ACK carries that position
  too (E1 in the design review);
- every good retransmission carries a message that ended good and is still
  held, at the sequence number of its first frame, and the peer never sees a
  segment that straddles its rcv_nxt;
- the send buffer never releases a message while a frame that is granted or
  on the MAC stream reads it;
- a frame in flight at a close ends with the abort mark, and nothing of a
  closed generation changes the connection after the OPEN (the stream
  position checks above run on the new connection);
- no good frame carries a cancelled or dropped message, and good frames come
  in message order;
- the abort mark of a last beat never changes after its first offer;
- a frame whose message had a pass accepted no later than VERDICT_LATENCY
  cycles after its first beat ends good, unless the message was dropped (E5);
- each verdict binds to the speculative first beat of the same rank, and a
  verdict entry is never allocated while it is in use;
- snd_una ≤ snd_nxt ≤ snd_gnt, with at most one unresolved frame;
- progress (E2): from any state the environment can turn cooperative (no new
  messages, peer bytes, losses or commands, every verdict a pass at once, the
  MAC ready, the peer answering each segment it receives with an ACK that
  opens the window, and the timer expiring only when nothing else is left to
  happen). From then on every message must be acknowledged and released or
  discarded, every frame must end and every accepted peer byte must be
  acknowledged by a good frame, with no more than 40 cycles between two steps
  of progress.

We used this bounded progress check instead of a rumur liveness property
because rumur's liveness proof took longer than the state search itself at
these sizes. It is stronger in one respect (a bound) and weaker in another
(one cooperative environment, not every fair one).

Results
-------

``make model`` builds each run into build/model, compiles it with
``cc -O2 -mcx16`` and runs it with two threads and a limit of 300 seconds.
Each size is obtained by rewriting constant lines of the model. The committed
models keep their largest message and sequence constants, and their feature
constants (the commands, RETRANSMIT) off, so a run switches features on. The
runs below were made one at a time on a shared machine with a load average
of about 11 on 8 cores, so the times are long and vary by some tens of
percent. Together they took 14 minutes 40 seconds of verifier time.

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
     - 55 s
     - no error
   * - messages_receive
     - 1 message, 2 peer bytes, 1 RST
     - 4,009,772
     - 38,727,236
     - 143 s
     - no error
   * - messages_lifecycle
     - 2 messages, no peer data, 1 RST, 1 drain, 1 abort, 1 reopen
     - 4,162,593
     - 33,373,025
     - 129 s
     - no error
   * - messages_drain
     - 1 message, 1 peer byte, 1 drain, 1 abort, 1 reopen
     - 493,580
     - 4,715,500
     - 15 s
     - no error
   * - pipeline_transmit
     - 3 messages, no peer data
     - 4,458,486
     - 23,483,751
     - 183 s
     - no error
   * - pipeline_receive
     - 2 messages, 1 peer byte
     - 1,623,189
     - 8,288,186
     - 61 s
     - no error
   * - pipeline_retransmit
     - 2 messages, no peer data, timer, 1 loss, 2 expiries
     - 2,090,561
     - 10,011,617
     - 170 s
     - no error
   * - pipeline_lifecycle
     - 2 messages, no peer data, timer, 1 expiry, 1 abort, 1 reopen
     - 819,229
     - 4,397,262
     - 81 s
     - no error
   * - pipeline_lifecycle_receive
     - 1 message, 1 peer byte, timer, 1 loss, 1 expiry, 1 abort, 1 reopen
     - 249,923
     - 1,049,983
     - 43 s
     - no error

What was cut
------------

Every size below was chosen so that each run stays under five minutes. The
models leave out:

- A second connection. Verdict binding across connections is covered only
  through messages dropped at the first beat, which take verdict entries the
  way another connection's messages would.
- In the message model, peer data and RST together with more than one
  message, and peer data with the lifecycle commands and more than one
  message. With three messages and peer data the search passed 50 million
  states, and two messages with one peer byte, a drain and an abort passed
  16 million in five minutes. Two messages with one peer byte and no RST or
  commands were run once by hand (10,380,293 states, no error, 540 s with
  one thread).
- In the message model, overlap of two frames of one connection. The
  pipeline model covers it. A drop after the first beat is allowed for the
  first message only. The timer is not modelled there: a go-back may start
  at any time while data is outstanding.
- The retry limit, the failed state, backoff, FIN and window probes in the
  pipeline model. A failure closes the connection like an abort. Backoff
  only changes when the timer expires, and the pipeline model lets it expire
  in any cycle while it runs (twice at most before the cooperative phase).
- The timer's ticks and its tick at which a drain ends. A drain ends in the
  message model at any time after its condition holds.
- In the pipeline model, host frames, the receive FIFOs and rxout, and peer
  windows between closed and fully open. Peer segment summaries arrive in
  order. One good frame of a run can be lost, and an ACK the peer owes can
  be withheld until the cooperative phase. Checksum and FCS failures are not
  modelled, because they only discard a segment.
- In the pipeline model, more than one close and one reopen, and a
  generation counter that wraps. With GENERATIONS at 4 and one reopen, no
  event can meet a connection of the same generation number from before the
  close. Run pipeline_lifecycle has the timer but no loss and one expiry,
  and pipeline_lifecycle_receive has one message, one loss and one expiry.
- Ring indices. Descriptors and verdict entries are addressed by message, so
  the reuse of a descriptor slot after a reopen is not modelled, only the
  generation check on events.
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

The retransmission and lifecycle runs added the rules below. The first four
come from counterexamples and change the interface specification.

- The send buffer releases a message only when snd_una has passed its end and
  no frame that is granted or on the MAC stream reads it. Releases are taken
  oldest first, one a cycle, so a held message delays the ones behind it.
- The timer is decided on the fields after every event of the cycle. An ACK
  that advances snd_una restarts the timer if snd_una differs from snd_nxt
  after the frame end of the same cycle, and stops it otherwise. Comparing
  with snd_nxt before that frame end loses the timer of the frame that just
  ended.
- A close sets the abort mark of every frame of the connection whose last
  beat has not been offered by the end of the cycle of the close. A frame
  whose last beat was offered earlier keeps the mark latched at that offer,
  because a beat that waits for ready must not change, so it can end good
  after the close. Its message is counted as discarded although the peer may
  receive it, and its frame end changes no field of the closed or reopened
  connection.
- A drain ends in the first tick in which the send buffer is empty, no ACK is
  pending and no frame of the connection is granted or on the MAC stream.
  Otherwise the close clears a pending ACK, or aborts the pure ACK that
  carries it, and the peer's last bytes, already delivered to the app, are
  never acknowledged.
- An expiry with snd_una equal to snd_nxt and no probe wanted stops the timer.
- The recover point is snd_nxt as registered before the frame end of the
  cycle of the expiry. A message whose frame ends good in that cycle is not
  part of the go-back, and the restarted timer covers it.
- The go-back walk and the fast retransmission test coverage against snd_una
  as registered in the cycle of the grant. So a message that an earlier ACK
  covered is never granted, and one granted in the cycle of its ACK is kept
  by the release rule above until its frame has read it.
- Frames of a closed generation do not block the grants of a reopened
  connection, and their frame ends are ignored.
- A message whose last beat has not arrived when its connection closes ends
  dropped (MSG_DROP_CONN), not discarded, because it was never accepted.
- Because a command goes first, an ABORT in the cycle in which a good frame
  end is applied keeps snd_nxt below the end of that frame, although the
  frame reached the wire. SND_NXT after an abort is therefore a lower bound
  of what the peer may hold.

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

**Release under a retransmission** (``RELEASE_WAITS`` false, run pipeline_retransmit,
14 cycles). A (1 byte at ISS) ends good and the timer
starts. The timer expires before A's ACK arrives, so a go-back starts with
recover point ISS + 1. In the next cycle the scheduler grants A's
retransmission, and in the same cycle the peer's ACK of ISS + 1 is applied.
The grant captures the fields as they were before the ACK, as the
specification states. In the next cycle the send buffer releases A, because
snd_una has passed its end, while A's retransmission is still in the txframe
stage and has read none of A's payload. A message written into the freed
space then goes out under A's header and checksum. The fix is the first
decision above.

**Timer lost to a same-cycle ACK** (``TIMER_NEW_NXT`` false, run
pipeline_retransmit). A (1 byte) ends good and starts the timer, and B
(2 bytes, speculative, passed) is granted behind it. B's frame ends good in
the cycle in which the peer's ACK of A is applied. The ACK makes snd_una equal
to snd_nxt as it was before B's end, so the timer stops, and B's end does not
start it because it was running when the cycle began. The network loses B.
Nothing is outstanding to the timer, no segment will arrive, and B is never
resent, so the cooperative phase makes no progress. The fix is the second
decision above.

**Close after the last beat was offered** (``CLOSE_AFTER_OFFER`` true,
run pipeline_lifecycle). B's speculative frame has its last
beat first offered in the cycle of an ABORT, with its pass known, so the
mark is latched clear while the MAC is not ready. In the next cycle the MAC
takes the beat and the frame ends good after the close, against the rule that
every frame in flight at a close ends with the abort mark. With the mark
recomputed instead (``MARK_LATCH`` false), the mark rises while the beat
waits for ready, which the stream rules forbid. The two rules cannot both
hold. The fix is the third decision above.

**Drain ends with the peer unacknowledged** (``DRAIN_WAITS_ACK`` false,
run messages_drain). The connection holds no message. The peer sends a data
byte, which sets the engine's pending ACK (the trace has the byte dropped for
room, and a delivered byte does the same), and software issues DRAIN. The
send buffer is empty, so the drain ends at once, and the close clears the
pending ACK. The peer's byte is never acknowledged, and its retransmissions
go to the host stream of a closed connection. The fix is the fourth decision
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
   * - release under a retransmission
     - RETRANSMIT_TIMEOUT 1. Send A (64 bytes) and hold the peer's ACK. Sweep
       the delay of the ACK over the cycles around A's retransmission grant,
       and send B (64 bytes) right after the ACK
     - the retransmission carries A's bytes with a correct TCP checksum, and
       MSG_ACKED counts A once the retransmission has ended
     - the retransmission carries B's bytes under A's header, and the peer
       sees a bad checksum
   * - ACK and frame end in one cycle
     - send A, then B (64 bytes each) back to back. The peer acknowledges A so
       that the summary reaches the connection in the cycle of B's frame end,
       and the testbench drops B on the wire
     - TIMER shows the timer running after that cycle, and B is resent at the
       expiry
     - the timer stops and B is never resent
   * - abort while the last beat waits
     - speculative A with its pass in time. Hold ``i_mac_tx_tready`` low when
       A's last beat is first valid, and let ABORT's BVALID fall while it is
       low
     - the last beat keeps ``o_mac_tx_tuser`` low until it is taken, A's
       frame ends good, MSG_DISCARDED_ABORT counts A and SND_NXT does not
       include A
     - the abort mark rises while the beat waits for ready
   * - drain with an ACK pending
     - no message held. The peer sends a 10-byte segment, and DRAIN is written
       in the cycle after its summary
     - a pure ACK with the new rcv_nxt ends good before the drain ends and
       IRQ_STATUS bit 4 rises
     - the drain ends and the segment is never acknowledged
