Order-entry TCP engine interface specification
==============================================

The order-entry TCP engine (``prg_oe_top``) carries order messages from the
strategy to exchange gateways over TCP connections that software has already
opened, and hands each connection's received byte stream back to the session
layer. One message is sent as one TCP segment. A message can be marked
speculative, in which case its frame may start before a verdict on the message
is known. The verdict arrives later on its own port. A passed message's frame
ends normally, and a cancelled message's frame ends with the MAC's abort mark,
so the MAC corrupts the FCS and the exchange never sees the order. A cancelled
message takes no sequence space.

The engine is usable alone. It has one clock (``i_clk``, 360 MHz target) and
one synchronous active-low reset (``i_rst_n``). This document states what is
seen at the ports and registers, and it is what the reference model and the
tests are written from.

The engine handles established connections only. Software performs the
three-way handshake through the host streams, writes the connection's
addresses, ports, sequence numbers and windows into the registers, and issues
OPEN. Window scaling is supported. TCP options, timestamps and SACK are not,
so software must not negotiate timestamps or SACK. There is no congestion
window, so sending is bounded only by the peer's advertised window.

The engine sends messages, acknowledges and delivers received data,
retransmits on duplicate ACKs and on its retransmission timer, probes a closed
window, and handles the peer's RST, SYN and FIN. Software opens, drains,
aborts and reopens connections with commands. Every generation of a
connection is kept apart from the next, so an old verdict, ACK or frame end
never acts on a reopened connection.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - CONNECTIONS
     - 8
     - 4 to 32, a power of two
     - connections in the table
   * - SEND_BUFFER
     - 4096
     - 2048 to 16384, a power of two
     - send-buffer bytes per connection

Elaboration stops with a message on any other value. Fixed sizes:

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - DESCRIPTORS
     - 64
     - messages held per connection, sent or not, until acknowledged
   * - VERDICTS
     - 32
     - speculative messages awaiting a verdict or their end, engine-wide
   * - Message length
     - 1 to 256 bytes
     - one message per segment, never split or merged
   * - App FIFO
     - 256 words of 16 bytes, 32 segments
     - payload of received segments awaiting delivery
   * - Host receive FIFO
     - 128 words
     - frames for the host
   * - Host transmit buffer
     - 128 words
     - host frames of up to 95 beats (1,520 bytes), each buffered whole before
       it is sent

Ports
-----

Every stream is AXI4-Stream with 128-bit ``tdata``. Byte ``k`` of a beat is
``tdata[8k+7:8k]``, and byte 0 of a frame or message is byte 0 of its first
beat. Multi-byte header fields are big-endian on the wire, as TCP/IP defines.
A transfer happens in a cycle in which valid and ready are both high.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``i_msg_tvalid``, ``o_msg_tready``, ``i_msg_tdata``, ``i_msg_tlast``
     - in/out/in/in
     - 1/1/128/1
     - message input
   * - ``i_msg_tkeep``
     - in
     - 16
     - ignored; the length in ``tuser`` decides the bytes of the last beat
   * - ``i_msg_tuser``
     - in
     - 16
     - on the first beat of a message: [8:0] length in bytes, [13:9]
       connection, [14] speculative, [15] ignored; ignored on other beats
   * - ``i_verdict_valid``, ``o_verdict_ready``, ``i_verdict_pass``
     - in/out/in
     - 1/1/1
     - one verdict per speculative message: 1 pass, 0 cancel
   * - ``o_conn_ready``
     - out
     - CONNECTIONS
     - bit c: connection c is established and has room for a 256-byte message
   * - ``o_app_tvalid``, ``i_app_tready``, ``o_app_tdata``, ``o_app_tkeep``, ``o_app_tlast``
     - out/in/out/out/out
     - 1/1/128/16/1
     - received in-order payload, one packet per delivered segment
   * - ``o_app_tuser``
     - out
     - 8
     - [4:0] connection, on every beat; [7:5] zero
   * - ``o_mac_tx_tvalid``, ``i_mac_tx_tready``, ``o_mac_tx_tdata``, ``o_mac_tx_tkeep``, ``o_mac_tx_tlast``
     - out/in/out/out/out
     - 1/1/128/16/1
     - frames to the MAC, without FCS and without padding
   * - ``o_mac_tx_tuser``
     - out
     - 1
     - on the last beat: abort mark; zero on other beats
   * - ``i_mac_rx_tvalid``, ``i_mac_rx_tdata``, ``i_mac_rx_tkeep``, ``i_mac_rx_tlast``
     - in
     - 1/128/16/1
     - frames from the MAC, FCS removed, no ready
   * - ``i_mac_rx_tuser``
     - in
     - 1
     - on the last beat: the FCS was bad
   * - ``i_host_tx_tvalid``, ``o_host_tx_tready``, ``i_host_tx_tdata``, ``i_host_tx_tkeep``, ``i_host_tx_tlast``
     - in/out/in/in/in
     - 1/1/128/16/1
     - raw frames from software, sent as they are
   * - ``o_host_rx_tvalid``, ``i_host_rx_tready``, ``o_host_rx_tdata``, ``o_host_rx_tkeep``, ``o_host_rx_tlast``
     - out/in/out/out/out
     - 1/1/128/16/1
     - received frames that the engine does not consume, whole
   * - ``o_host_rx_tuser``
     - out
     - 2
     - on the last beat: [0] the frame had the FCS mark, [1] the frame was
       cut after its 95th beat; zero on other beats
   * - ``i_csr_*``, ``o_csr_*``
     - 
     - 
     - AXI4-Lite slave, 12-bit address, 32-bit data, with ``wstrb``
   * - ``o_irq``
     - out
     - 1
     - level, high while any enabled interrupt status bit is set

Every ``tkeep`` that the engine drives has its ones contiguous from byte 0 and
is all ones on every beat but the last of a packet. On ``i_mac_rx_tkeep`` and
``i_host_tx_tkeep`` the engine relies on the same form.

Timing model
------------

Cycles are counted from the cycle in which a message's first beat is
transferred, which is cycle 0. A message of L bytes has n = ceil(L / 16)
beats, and its frame has fb = ceil((54 + L) / 16) beats. A value written by an
event in cycle t is seen by every rule from cycle t + 1.

* The MAC transmit stream never has a gap inside a frame. Once a frame's first
  beat is valid, ``o_mac_tx_tvalid`` stays high until its last beat is
  transferred.
* While a stream's output is valid and not ready, its data, ``tkeep``,
  ``tlast`` and ``tuser`` do not change.
* The MAC receive input may carry a beat in every cycle, and the engine takes
  every beat.

A frame end is applied in the cycle after its last beat is transferred, and
every rule that names a frame end (snd_nxt, the pending ACK, the timer, the
recover point) uses that cycle.

The latencies that the tests measure are stated as targets. On an idle engine
(no frame on the MAC stream, no other message queued, MAC ready every cycle)
a message's frame starts as follows:

.. list-table::
   :header-rows: 1

   * - Message
     - First frame beat valid in cycle
   * - not speculative
     - max(4, n)
   * - speculative
     - max(4, n, VERDICT_LATENCY + 2 - fb), with VERDICT_LATENCY as it stood
       at the message's first beat

So a 64-byte message (n = 4, fb = 8) starts in cycle 4, and a speculative one
with VERDICT_LATENCY 12 in cycle 6. The frame of a message never starts
earlier than these cycles, whatever else is happening, because the TCP
checksum in frame beat 3 needs the whole payload and because the last beat of
a speculative frame must not be offered before its verdict can be known.

With the MAC ready every cycle and frames eligible, the MAC stream carries a
frame's first beat in the cycle after the previous frame's last beat. The
message input takes one beat per cycle while the connection has room. The
receive path takes one beat per cycle indefinitely. A delivered segment's
first payload beat is valid on the app stream at most 4 cycles after the
frame's last beat on the MAC receive input, when the app stream is ready and
nothing is queued ahead of it and the segment is not trimmed. A segment
trimmed by k old bytes starts at most 4 + floor(k / 16) cycles after the last
beat when k is a multiple of 16, and at most 6 + floor(k / 16) otherwise.

Message input
-------------

A message is 1 to 256 bytes. Its first beat carries ``tuser``; its bytes fill
the beats in order from byte 0, and in the last beat only the first
``L - 16 (n - 1)`` bytes are payload. The other bytes of the last beat and
``tkeep`` are ignored. The beats of a message must be transferred in
consecutive cycles once the first beat is transferred, and ``o_msg_tready``
stays high from a first beat up to that message's expected last beat.

``o_msg_tready`` is low while the verdict queue is full (VERDICTS
speculative messages held) and in reset. Otherwise it is high. It does not
depend on the connection or the flags of the waiting beat.

At its first beat a message is checked, and if it fails it is dropped whole:
no byte of it is ever sent. The checks, in order of priority, and their
counters:

.. list-table::
   :header-rows: 1

   * - Check
     - Counter
   * - length 0 or over 256
     - MSG_DROP_LENGTH
   * - connection at or above CONNECTIONS, or not established (a draining
       connection takes no new messages)
     - MSG_DROP_CONN
   * - no room: fewer than 16 free words (256 bytes) or no free descriptor
       in the connection's send buffer; a message of L bytes holds
       ceil(L / 16) words of a ring of SEND_BUFFER / 16 words and may wrap
       its end
     - MSG_DROP_ROOM

``o_conn_ready[c]`` is the conjunction of the last two checks for connection
c, so a source that sends only while the bit is high is never dropped for
them. The bit reflects every earlier message: it may fall in the cycle after
a first beat.

After a first beat that passed, the message is dropped if one of these
happens, and its beats are discarded up to and including the next beat with
``tlast``:

.. list-table::
   :header-rows: 1

   * - Event
     - Counter
   * - a cycle without a transfer before the expected last beat (gap)
     - MSG_DROP_GAP
   * - ``tlast`` on a beat before the expected last beat (short)
     - MSG_DROP_SHORT
   * - no ``tlast`` on the expected last beat (long)
     - MSG_DROP_LONG

A message whose connection closes (see Connection lifecycle) after its first
beat and before its last beat is dropped the same way and counted in
MSG_DROP_CONN, also when a gap or a wrong ``tlast`` falls in the same cycle.
A close in the cycle of a message's last beat does not drop it: the message
is accepted and then discarded by the close.

A message whose last beat arrives without a drop is accepted (MSG_ACCEPTED).
The first beat after a dropped message's discarded beats is a new first beat.
Every message that fails a check sets IRQ_STATUS bit 0.

A dropped message takes no sequence space. Because a frame may be granted
before the message's last beat arrives, a message that is dropped after its
frame was granted still produces a frame. That frame is gapless, its content
after the header is unspecified, and it ends with the abort mark.

Verdicts
--------

Every speculative first beat takes the next verdict, in order, including one
whose message is then dropped, because the source of verdicts cannot know of
the drop. The n-th verdict transferred on the verdict port applies to the n-th
speculative first beat transferred on the message port. The verdict source
must be reset with the engine. A reset of either one alone while
speculative first beats or verdicts are in flight shifts every later binding
until both are reset. A verdict is
accepted only after its first beat: ``o_verdict_ready`` is high while at least
one speculative first beat has no verdict yet, and low otherwise and in
reset. A verdict offered in the cycle of its own first beat is therefore
transferred in the next cycle at the earliest.

The verdict port is registered once. A verdict transferred in cycle V is
known to the frame builder from cycle V + 1. The abort mark of a speculative
frame is decided in the cycle in which its last beat is first valid, and is
then held until that beat is transferred. The mark is set unless the verdict
is known and is pass. Because the mark must follow a verdict known in that
same cycle, ``o_mac_tx_tuser`` is driven through one multiplexer from the
verdict register rather than straight from a flop, and the port has its own
output delay budget in the layout constraints. With the frame start rule above, a verdict transferred
no later than cycle VERDICT_LATENCY (counted from the message's first beat) is
always in time, and the frame ends according to it.

Outcomes for one speculative message:

.. list-table::
   :header-rows: 1

   * - Verdict, and when it is known
     - Outcome
   * - pass, before the frame is granted
     - the message is sent as an ordinary message
   * - cancel, before the frame is granted
     - the message is discarded without a frame (MSG_CANCELLED)
   * - pass, after the grant and by the last beat
     - the frame ends good
   * - cancel, after the grant and by the last beat
     - the frame ends with the abort mark; the message is discarded
       (MSG_CANCELLED)
   * - not known at the last beat
     - the frame ends with the abort mark (LATE_VERDICT, IRQ_STATUS bit 1)
       and the message stays queued at the head of its connection until its
       verdict arrives
   * - pass, after a late abort
     - the message is sent again as an ordinary message (LATE_PASS, counted at
       its grant)
   * - cancel, after a late abort
     - the message is discarded (MSG_CANCELLED and LATE_CANCEL)

A cancelled message without a frame is discarded when it becomes the oldest
unsent message of its connection. Until then it holds its entry and its room
and counts as that oldest unsent message, so it can start the window-probe
timer, and a close before then discards it by the close's reason.

A speculative message holds one of the VERDICTS entries from its first beat
until both its verdict has been transferred and the message is done: its
frame ended good, it was discarded, it was dropped (at its first beat, or
later, once its frame if any has ended), or its connection closed. A verdict
for a message of a closed connection is still transferred and counted, and
then has no effect. The entry is free within four cycles of the later of the
two. ``o_msg_tready`` is low while all entries are held. Entries are shared
by all connections, so speculative messages held behind a head that the
peer's window blocks, passed or cancelled, can hold them all and keep
``o_msg_tready`` low for every connection.

A frame is granted at the latest three cycles before its first beat, so a
cancel that arrives in those three cycles still produces a frame with the
abort mark. A discarded or aborted message leaves its connection's sequence
numbers as they were, so the next message takes the sequence number that the
cancelled one had.

Frames written
--------------

Every frame of a connection has a 54-byte header, then the payload:

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Value
   * - 0-5
     - destination MAC
     - the connection's REMOTE_MAC
   * - 6-11
     - source MAC
     - LOCAL_MAC
   * - 12-13
     - EtherType
     - 0x0800
   * - 14
     - version, IHL
     - 0x45
   * - 15
     - TOS
     - IP_CONFIG.TOS
   * - 16-17
     - total length
     - 40 + payload bytes
   * - 18-19
     - identification
     - 0
   * - 20-21
     - flags, fragment offset
     - 0x4000 (DF)
   * - 22
     - TTL
     - IP_CONFIG.TTL
   * - 23
     - protocol
     - 6
   * - 24-25
     - header checksum
     - RFC 791
   * - 26-29
     - source IP
     - LOCAL_IP
   * - 30-33
     - destination IP
     - the connection's REMOTE_IP
   * - 34-35
     - source port
     - the connection's local port
   * - 36-37
     - destination port
     - the connection's remote port
   * - 38-41
     - sequence number
     - see Sequence numbers
   * - 42-45
     - acknowledgement number
     - rcv_nxt when the frame was granted
   * - 46
     - data offset
     - 0x50
   * - 47
     - flags
     - 0x18 (ACK, PSH) with payload, 0x10 (ACK) without
   * - 48-49
     - window
     - the connection's RCV_WINDOW
   * - 50-51
     - checksum
     - RFC 9293, over the pseudo-header, the header and the payload
   * - 52-53
     - urgent pointer
     - 0
   * - 54-
     - payload
     - the message's bytes

MAC addresses are 48-bit register values whose bits [47:40] go first on the
wire. The frame has 54 + L bytes, and ``tkeep`` of its last beat marks them.
The MAC adds padding and the FCS. A pure ACK frame and a window probe are
the header alone, 54 bytes in four beats, with flags 0x10. The abort mark is ``o_mac_tx_tuser`` on the last beat
of a frame. It is zero on every other beat and on every frame that is not
aborted.

Host frames from ``i_host_tx_*`` are sent byte for byte. A host frame is
buffered whole and starts only when its last beat is in the buffer, so it is
gapless on the MAC stream whatever the host does. The buffer holds 128 beats,
besides up to three beats read ahead for the MAC stream, and at most 8
frames, and ``o_host_tx_tready`` is low while either limit is
reached. A host frame longer than 95 beats is never sent. From its 96th beat
on, ``o_host_tx_tready`` stays high and its beats are dropped, its earlier
beats are freed, and it counts in TX_HOST_DISCARDS at its last beat. Host
frames are never aborted.

Sequence numbers
----------------

Each connection keeps these sequence fields, all modulo 2^32:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - snd_una
     - oldest byte not yet acknowledged by the peer
   * - snd_gnt
     - granted pointer: the end of the last message frame granted
   * - snd_nxt
     - end of the last message frame that ended good
   * - rcv_nxt
     - next byte expected from the peer
   * - snd_wnd
     - the peer's window, already scaled

A message frame carries sequence number snd_gnt at its grant, and the grant
advances snd_gnt by L, so the next message frame of the connection can be
granted before this one ends and still gets the right number. A good end of
a message frame advances snd_nxt by L. A message frame that ends with the
abort mark moves snd_gnt back by L, and changes nothing else, except when the
abort is the result of a drop, in which case snd_gnt moved back already when
the drop was known. A pure ACK carries snd_gnt as its sequence number. The
invariants snd_una ≤ snd_nxt ≤ snd_gnt hold in modulo 2^32 order at every
cycle boundary. The window bound holds at every grant: a message frame is
granted only if snd_gnt + L - snd_una ≤ snd_wnd in that cycle. It need not
hold later, because the peer may shrink its window, and because two
window-only ACKs with the same SEG.SEQ and SEG.ACK that arrive reordered both
pass the update test, so the older, smaller window is taken last.

At most one unresolved frame per connection exists. A frame is unresolved
from its grant until the cycle after its end has been applied to the
sequence fields if it is speculative, and until the message's end has been
applied if it was granted before that beat arrived. Releasing the connection
any earlier lets a pure ACK be granted with the sequence number of an aborted
frame. While a connection has
an unresolved frame, no other frame of that connection is granted, pure ACKs
included. This keeps every later sequence number right when the frame's
message turns out cancelled, late or dropped.

Transmit scheduling
-------------------

A connection presents at most one frame at a time, chosen by this priority:
a retransmission, an owed ACK, a new message, a window probe, then a pure
ACK. A connection
that is established or draining is live, and only a live connection presents
frames.

A retransmission is eligible when the connection is live, has no unresolved
frame, and has a message to resend (see Retransmission).

A new message is eligible when all of these hold:

* the connection is live and has no unresolved frame;
* the message is the oldest unsent message of the connection;
* its start time has come (the first beat cannot be earlier than stated in
  the timing model);
* it is not speculative, or its verdict is pass, or its verdict is not yet
  known and no frame of it has ended with the abort mark;
* the peer's window holds it: snd_gnt + L - snd_una ≤ snd_wnd.

A window probe is eligible when the connection is live, has no unresolved
frame and has a probe requested (see Window probes).

An owed ACK is a pure ACK frame. It is eligible when the connection is live,
owes an ACK (see Pending ACK) and has no frame between its grant and its end.

A pure ACK is eligible when the connection is live, has its pending
ACK set, has no frame between its grant and its end, and no new message of it
is eligible. A frame in flight carries the acknowledgement itself, and a
second ACK with the same number would count at the peer as a duplicate ACK,
so the pure ACK waits for that frame's end, at most one frame more than the
bound below.

Connections are served round robin by index. Host frames and connection
frames alternate while both are waiting. The worst-case wait of an eligible
frame, counted from the cycle it becomes eligible to its first beat with the
MAC ready every cycle, is therefore at most the rest of the frame on the
wire, plus the frame already granted behind it (which can be the waiting
connection's own previous frame), one frame of every other connection, and
one host frame before each connection frame:

.. list-table::
   :header-rows: 1

   * - Frame kind
     - Frames ahead at most
     - Cycles at most
   * - connection frame
     - CONNECTIONS connection frames and CONNECTIONS host frames
     - 95 + 20 CONNECTIONS + 95 CONNECTIONS + 3
   * - host frame
     - one connection frame
     - 95 + 20 + 3

Here 20 beats is the longest message frame and 95 beats the longest host
frame. With eight connections a connection frame waits at most 1,018 cycles.
The bound holds for the frame that a connection presents. A new message
behind an owed ACK or behind retransmissions of its connection waits up to
one such bound for each frame ahead of it.

Pending ACK
~~~~~~~~~~~

A connection's pending ACK is set by every received segment that the engine
must acknowledge (see Receive). It is cleared only when a frame of the
connection ends good and the acknowledgement number that the frame carried
equals rcv_nxt at that moment. A frame that ends with the abort mark clears
nothing, because the peer never sees it. So a segment accepted while a frame
is on the wire keeps the ACK pending, and the next frame of the connection,
or a pure ACK, carries the newer number.

A connection owes an ACK from the end of a frame of it with the abort mark,
if its pending ACK is set when that end is applied, to the next good end of
any frame of it, and it owes none after a close or an OPEN. A segment reaches
the pending ACK up to five cycles after its last beat (see Receive), so a
segment that ends within five cycles before the aborted end may or may not
make the ACK owed, and either outcome is correct. The owed ACK goes ahead of
new messages, so after a frame of the connection has ended with the abort
mark and the ACK pending, the next frame granted to it carries the
acknowledgement, whatever the verdicts. Frames granted before that end are
not held back and can end with the abort mark too. Without it a
connection fed only speculative messages that are cancelled after their grant
would never acknowledge received data.

Retransmission
--------------

Retransmission resends whole messages from the send buffer, each with the
sequence number it was first sent with and the current rcv_nxt as its
acknowledgement number. Only messages whose frame ended good are resent, so a
retransmission never carries a speculative message without a pass, a
cancelled message or a dropped one. A retransmission frame changes no
sequence field. It clears the pending ACK like any other frame.

Each live connection has a retransmission timer. It counts ticks, and the
tick of connection c is every cycle in which TIME[7:0] equals c, so it comes
every 256 cycles and no two connections tick in the same cycle. The timeout is
RETRANSMIT_TIMEOUT shifted left by the connection's backoff, at most 65,535
ticks, and a timer expires in the tick that brings it to zero. So a timer
started with T ticks expires in its T-th tick after the start, between
256 (T - 1) + 1 and 256 T cycles after it.

.. list-table::
   :header-rows: 1

   * - Event
     - Timer
   * - a message frame ends good while the timer is stopped
     - started
   * - an ACK advances snd_una
     - backoff and retries become 0; restarted if snd_una ≠ snd_nxt, with
       snd_nxt taken after a frame end of the same cycle, else stopped unless
       a probe is wanted
   * - expiry with snd_una ≠ snd_nxt
     - retries + 1; if retries then exceeds RETRY_LIMIT the connection fails,
       otherwise a go-back starts, backoff becomes min(backoff + 1,
       BACKOFF_LIMIT) and the timer restarts (TIMEOUTS, also for the expiry
       that fails the connection)
   * - a window probe is wanted while the timer is stopped
     - started
   * - expiry with snd_una = snd_nxt and a probe wanted
     - a probe is requested, backoff becomes min(backoff + 1, BACKOFF_LIMIT)
       and the timer restarts; retries are not counted
   * - expiry with snd_una = snd_nxt and no probe wanted
     - stopped
   * - the connection closes or is opened
     - stopped; backoff and retries become 0

Go-back. At an expiry the recover point becomes snd_nxt (as it stood before a
frame end of the same cycle), and OPEN sets it to SND_START. The engine then
resends, in message order, every message that ended good and is not wholly
acknowledged, from the message that holds snd_una up to the recover point.
A message that an ACK covers before its retransmission is granted is
skipped. New messages, probes and pure ACKs of the connection can be sent
while a go-back is in progress, after the retransmissions before them. A
go-back is in progress while snd_una is below the recover point, and a
further expiry starts it again from snd_una.

Fast retransmission. The third duplicate ACK (see Receive) resends the message
that holds snd_una once (FAST_RETRANSMITS), unless a go-back is in progress.
No other fast retransmission starts until an ACK advances snd_una, and such
an ACK withdraws a fast retransmission that has not yet been granted.

Window probes
-------------

A live connection wants a probe when nothing is outstanding (snd_una =
snd_nxt = snd_gnt), no frame of it is unresolved, and its oldest unsent
message is complete and does not fit the peer's window. The message waits, and
at each expiry of the timer a probe is sent: a frame without payload and with
sequence number snd_una - 1 (TX_PROBE_FRAMES). The peer answers it with an
ACK that carries its current window, and the window update reopens sending.
A connection stops wanting a probe as soon as its head message fits or
nothing is queued.

Receive
-------

Every frame on the MAC receive input is classified from its first three
beats. It is a segment of a connection when all of these hold, and otherwise
it goes whole to the host receive stream:

* EtherType 0x0800, destination MAC equal to LOCAL_MAC;
* IP version 4, IHL 5, protocol 6, destination IP equal to LOCAL_IP, MF
  clear and fragment offset zero, and an IP total length from 40 to 1,500;
* TCP data offset 5 (no options);
* source IP, source port and destination port equal to the remote IP, remote
  port and local port of a live connection.

Bytes of the frame beyond the IP total length are padding and are ignored.
The classification is made before the frame's end is known, so a segment
whose frame ends before its IP total length is found at its last beat and
discarded like a segment with a bad checksum (RX_BAD_CHECKSUM). A frame of
fewer than three beats goes to the host stream.

A segment is first stored in the app FIFO, a host frame in the host receive
FIFO, each from the first beat on. The two FIFOs are independent, so a
stalled host stream never holds up segments. A frame that finds no room in
its FIFO is dropped whole (RX_DROP_APP_ROOM or RX_DROP_HOST_ROOM, IRQ_STATUS
bit 2). Room is 95 free words and, for the app FIFO, fewer than 32 segments
held. It is judged for a segment at its third beat, from the fill of the
cycle before, and for a host frame at its first beat. The beats already in
the output stage (two) are not part of the FIFO. A segment with payload holds
its words and one of the 32 segment places from its admission until the app
stream's output passes it, delivered or not. A segment without payload
stores nothing, needs no room and is never dropped for room. A host frame longer than 95 beats is cut after its 95th beat,
which then carries ``tlast`` and ``o_host_rx_tuser[1]``. The FCS mark of a cut
frame is not known when its last host beat is written, so
``o_host_rx_tuser[0]`` is zero on it.
A segment dropped for room still passes its ACK and window to the
connection, if its checksums and FCS are good, and its data is treated as not
accepted.

A segment whose IP header checksum or TCP checksum is wrong, or whose FCS
mark is set, is discarded without effect on the connection (RX_BAD_CHECKSUM
or RX_BAD_FCS, IRQ_STATUS bit 3). RX_BAD_FCS counts every frame with the FCS
mark, segment or not, and RX_BAD_CHECKSUM counts segments whose FCS mark is
clear. A host frame is forwarded from its third beat on, before its FCS mark
is known, so a host frame with the mark reaches the host stream with
``o_host_rx_tuser[0]`` on its last beat (unless it is cut) and is counted in
both RX_BAD_FCS and RX_HOST_FRAMES. Software discards it. A host frame with
the mark that is dropped for room counts in RX_BAD_FCS and RX_DROP_HOST_ROOM
and sets IRQ_STATUS bits 2 and 3. A segment with payload and a receive error
that also finds no room counts in its error counter and in
RX_DROP_APP_ROOM, and sets IRQ_STATUS bits 2 and 3.

A good segment is processed in arrival order, in two steps. A segment is
applied in the third cycle after its frame's last beat, a RST's close
included.

ACK and window. If the segment has ACK set and snd_una < SEG.ACK ≤ snd_nxt,
snd_una becomes SEG.ACK, and the send buffer releases the messages that are
now wholly acknowledged, oldest first, one per cycle. Messages of a
connection are released only while no retransmission frame of that
connection is granted or on the MAC stream, and a message is not released
while it is offered for a retransmission, because a frame granted before the
ACK may still read its bytes. Its room returns to ``o_conn_ready`` after the
release. If SEG.ACK is above snd_nxt the segment is ignored
except that the pending ACK is set. If snd_una ≤ SEG.ACK ≤ snd_nxt the window
is updated as RFC 9293 section 3.10.7.4 describes, with SND.WL1 and SND.WL2:
snd_wnd becomes SEG.WND shifted left by the connection's peer scale. The
window is also taken from every segment whose ACK advances snd_una, whatever
SND.WL1 says, and SND.WL1 and SND.WL2 are then set from it. Without this, a
segment reordered ahead of an older one can leave SND.WL1 past the older
segment, and the older segment's ACK then advances snd_una while its smaller
window is ignored, so a message could be sent past the peer's right edge.
The ACK and window of out-of-order and wholly old segments are processed
like those of any other good segment.

Data. With P payload bytes and rcv_nxt = R:

.. list-table::
   :header-rows: 1

   * - Segment
     - Delivered
     - Pending ACK
   * - P > 0, SEG.SEQ = R
     - all P bytes; rcv_nxt += P
     - set
   * - P > 0, SEG.SEQ < R < SEG.SEQ + P
     - the bytes from R on, the older ones trimmed; rcv_nxt = SEG.SEQ + P
     - set
   * - P > 0, SEG.SEQ + P ≤ R (wholly old)
     - nothing
     - set
   * - P > 0, SEG.SEQ > R (out of order)
     - nothing
     - set
   * - P = 0, SEG.SEQ = R
     - nothing
     - unchanged
   * - P = 0, SEG.SEQ ≠ R (for example a keepalive at R - 1)
     - nothing
     - set
   * - dropped for room
     - nothing
     - set

The data step does not depend on the ACK flag (RFC 9293 would drop such a
segment, and a conforming peer always sets ACK). Comparisons of sequence
numbers are modulo 2^32. A segment's effect on
rcv_nxt, snd_una, snd_wnd and the pending ACK is visible to the transmit
scheduler at most five cycles after the frame's last beat. Out-of-order segments are
not kept. The pending ACK they set sends a duplicate ACK at once, so that the
peer retransmits. Each delivered segment is one packet on the app stream,
with the connection in ``o_app_tuser`` and ``tlast`` on its last beat.

RST, SYN and FIN
~~~~~~~~~~~~~~~~

A good segment with RST or SYN set is handled as RFC 5961 describes, before
and instead of the two steps above. With W the connection's RCV_WINDOW field
(as written, unscaled):

.. list-table::
   :header-rows: 1

   * - Segment
     - Outcome
   * - RST, SEG.SEQ = rcv_nxt
     - the connection is reset (RX_RESETS, IRQ_STATUS bit 5, see Connection
       lifecycle)
   * - RST, 0 < SEG.SEQ - rcv_nxt < W (modulo 2^32)
     - challenge ACK: the pending ACK is set (RX_CHALLENGES)
   * - RST, any other SEG.SEQ
     - no effect
   * - SYN without RST, any SEG.SEQ
     - challenge ACK: the pending ACK is set (RX_CHALLENGES)

A FIN is in order when the segment is delivered or has no payload and
SEG.SEQ = rcv_nxt, so that its payload ends at the new rcv_nxt. An in-order
FIN advances rcv_nxt by one more, sets the pending ACK, sets FIN received in
the connection's STATE register and raises IRQ_STATUS bit 7 (RX_FINS). A FIN
that is not in order is handled as the data table says, so a retransmitted FIN
is wholly old and answered with an ACK. After a FIN the connection can still
send. Payload of later segments is never delivered. Such a segment sets the
pending ACK, and counts in RX_OUT_OF_ORDER or RX_OLD only when its sequence
number makes it out of order or wholly old. After FIN received, a FIN at
rcv_nxt without payload changes nothing.

Duplicate ACKs
~~~~~~~~~~~~~~

A good segment is a duplicate ACK when it has ACK set and no SYN, FIN or RST,
carries no payload, SEG.ACK = snd_una, its window shifted by the peer scale
equals snd_wnd, and snd_una ≠ snd_nxt (DUP_ACKS). The count is cleared by
every ACK that advances snd_una, and saturates at three. The third duplicate
ACK starts a fast retransmission (see Retransmission).

Receive errors
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Frame
     - Outcome
     - Counters
   * - FCS mark set
     - a segment is discarded; a host frame is forwarded with
       ``o_host_rx_tuser[0]`` on its last beat
     - RX_BAD_FCS
   * - IP header or TCP checksum wrong
     - segment discarded
     - RX_BAD_CHECKSUM
   * - segment whose frame ends before its IP total length
     - discarded
     - RX_BAD_CHECKSUM and RX_TRUNCATED
   * - frame longer than 95 beats (1,520 bytes)
     - a segment is discarded; a host frame is cut after its 95th beat, which
       carries ``o_host_rx_tuser[1]``
     - RX_OVERSIZE, and RX_BAD_CHECKSUM for a segment
   * - IHL other than 5, a fragment, TCP options, any other protocol or
       address
     - forwarded whole to the host stream
     - RX_HOST_FRAMES
   * - no room in its FIFO (see above)
     - dropped whole
     - RX_DROP_APP_ROOM or RX_DROP_HOST_ROOM

A discarded segment has no effect on the connection.

Connection lifecycle
--------------------

.. list-table::
   :header-rows: 1

   * - State
     - Value
     - Meaning
   * - closed
     - 0
     - after reset, after ABORT, and after a drain has ended
   * - established
     - 1
     - opened; takes messages, sends, receives
   * - draining
     - 2
     - takes no new messages; sends and resends the messages it holds and
       keeps receiving
   * - reset
     - 3
     - closed by a RST from the peer
   * - failed
     - 4
     - closed because the retry limit was passed

A connection is live while it is established or draining, and only a live
connection takes part in sending and receiving. Segments of a connection that
is not live go to the host stream.

Software moves a connection with commands. OPEN makes a closed, reset or
failed connection established with a generation one higher. DRAIN makes an
established connection draining. A draining connection is closed once its
send buffer holds no message, that is once every message it accepted is
acknowledged or cancelled, and no ACK is pending. The close happens in the
connection's first tick in which its send buffer is empty and its pending ACK
clear, and raises IRQ_STATUS bit 4. Waiting for the pending ACK keeps a drain
from ending with the peer's last bytes unacknowledged. A draining
connection that passes the retry limit fails instead. ABORT closes an
established or draining connection at once.

A close is the change from live to closed, reset or failed. It takes effect
in its close cycle: the cycle of the ABORT's BVALID, the cycle in which a RST
at rcv_nxt is applied, or the tick in which the drain ends or the retry limit
is passed. From the close cycle on, the connection is not granted and takes
no part in sending or receiving. At a close:

* every message the connection holds, sent or not, is discarded and counted
  by the reason (MSG_DISCARDED_ABORT, MSG_DISCARDED_RESET or
  MSG_DISCARDED_FAILED);
* a frame of the connection that is granted or on the MAC stream is sent
  whole and ends with the abort mark, and its bytes after the header are
  unspecified, unless its last beat was first offered before the close
  cycle (its mark is then already latched, and the frame can end good, so
  the peer can hold a message that is counted as discarded);
* the end of such a frame changes nothing, whatever its mark;
* a message in progress on the input is dropped (MSG_DROP_CONN, IRQ_STATUS
  bit 0);
* a segment of the connection that would be applied in the close cycle or
  later (see Receive) has no effect: nothing of it is delivered, and
  rcv_nxt, the ACK and window fields, RX_DELIVERED and the pending ACK keep
  their values;
* the verdicts of its speculative messages are still taken in order and then
  have no effect;
* the timer stops, and the pending ACK, duplicate ACK count, FIN received,
  go-back and probe are cleared.

A segment applied in the tick of a drain end or a failure is taken before the
tick is judged. If its ACK advances snd_una the expiry has no effect, and if
it sets the pending ACK the drain does not end in that tick. Only when the
tick still closes the connection does the segment have no effect.

A reset raises IRQ_STATUS bit 5 and a failure bit 6. The sequence fields keep
their values until the next OPEN, so software can read where the connection
stopped.

Every accepted message ends in exactly one of these states, each counted:
acknowledged (MSG_ACKED), cancelled (MSG_CANCELLED) or discarded at a close
(by reason). A message counts as acknowledged when the send buffer releases
it, a few cycles after the ACK that covers it (one message per cycle). A
message covered by an ACK but not yet released when its connection closes
counts as discarded, so MSG_ACCEPTED equals the sum of the end-state counters
and the messages still held. A frame end, message end, verdict or segment of
an earlier generation never changes a connection that has been opened again.
After an ABORT, SND_NXT is a lower bound of what the peer may hold, because
the command takes effect before frames in flight end.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests in one cycle
     - Outcome
   * - a grant of connection c and an ACK of c
     - the grant captures the fields as they were before the ACK; the ACK
       takes effect for later grants
   * - a grant of c and a segment accepted for c
     - the frame carries the older rcv_nxt, so the pending ACK stays set
   * - a verdict and the last beat of its frame
     - the verdict is known from the next cycle, so it is late; the frame
       ends with the abort mark
   * - a frame end of c and a grant of c
     - cannot happen for a frame that changes sequence state, because a
       connection with an unresolved frame is not granted; a good end of a
       non-speculative frame and a grant of the next message meet freely
   * - a frame end of c and an ACK of c
     - both take effect
   * - a good frame end of c that would clear the pending ACK, and a segment
       of c that sets it
     - the pending ACK stays set, because the frame carried the older
       rcv_nxt
   * - OPEN of c and a message for c
     - a first beat is checked against the state before the OPEN
   * - OPEN of c while c is live (established or draining)
     - refused with SLVERR
   * - a first beat and a verdict for it
     - the verdict is transferred in the next cycle at the earliest
   * - the retransmission timer of c expires in the cycle in which an ACK of
       c that advances snd_una is applied
     - the ACK wins: the timer restarts, or stops if nothing is outstanding,
       and the expiry has no effect
   * - the timer of c expires with snd_una = snd_nxt and no probe wanted, in
       the cycle in which a message frame of c ends good
     - the frame end wins: the timer is started, as for a good end while
       the timer is stopped
   * - the third duplicate ACK of c while a go-back of c is in progress
     - no fast retransmission; the go-back resends the message at snd_una
   * - an ACK that advances snd_una past a message waiting to be resent
     - the message is not resent; a fast retransmission not yet granted is
       withdrawn
   * - a cancel verdict of c's message in the cycle in which an ACK of c's
       previous message is applied
     - both take effect; the cancel discards the message (or aborts its
       frame), and the ACK advances snd_una
   * - a close of c (abort, reset, failure, end of drain) while a frame of c
       is granted or on the MAC stream
     - the frame is sent whole and ends with the abort mark, unless its last
       beat was first offered before the close cycle; its end changes nothing
   * - a close of c and a message for c in progress
     - the message is dropped (MSG_DROP_CONN), its beats discarded up to its
       last beat
   * - a command and a segment or timer event for the same connection in one
       cycle
     - the command goes first; an event for a connection that the command
       closed has no effect

Registers
---------

The register port follows the same rules as the risk gate's register port:
32-bit registers chosen by address bits [11:2], byte strobes on read-write
registers (a write with no strobe answers OKAY and changes nothing), commands
written with all four strobes or answered SLVERR and ignored, unmapped
addresses answered SLVERR with zero read data, writes to read-only registers
answered OKAY and ignored, and bits outside the fields not stored and read as
zero. One read and one write are handled at a time. A write takes effect in
the cycle in which BVALID is first asserted for it.

The read address is captured at the AR handshake and the read data is formed
from it in the next cycle. A read returns the register's value in the cycle
after its AR handshake, and RVALID is first asserted in the cycle after that.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields and reset value
   * - 0x000
     - ID
     - RO
     - 0x50524F01: [31:8] 0x50524F, [7:4] major 0, [3:0] minor 1
   * - 0x004
     - CONFIG
     - RO
     - [7:0] CONNECTIONS, [15:8] log2 SEND_BUFFER, [23:16] DESCRIPTORS,
       [31:24] VERDICTS
   * - 0x010
     - LOCAL_MAC_HI
     - RW
     - [15:0] MAC bits 47:32; 0
   * - 0x014
     - LOCAL_MAC_LO
     - RW
     - MAC bits 31:0; 0
   * - 0x018
     - LOCAL_IP
     - RW
     - 0
   * - 0x01C
     - IP_CONFIG
     - RW
     - [7:0] TTL, 64; [15:8] TOS, 0
   * - 0x020
     - VERDICT_LATENCY
     - RW
     - [7:0] cycles from a message's first beat to its verdict; 12
   * - 0x024
     - TIME
     - RO
     - [15:0] cycle counter, zero in the first cycle after reset
   * - 0x028
     - RETRANSMIT_TIMEOUT
     - RW
     - [15:0] first timeout in ticks of 256 cycles, 0 taken as 1; 1,406
       (about 1 ms)
   * - 0x02C
     - RETRANSMIT_LIMITS
     - RW
     - [3:0] BACKOFF_LIMIT, doublings of the timeout at most, 6; [11:8]
       RETRY_LIMIT, expiries without an advancing ACK before the connection
       fails, 8
   * - 0x030
     - IRQ_STATUS
     - RW1C
     - [0] message dropped, [1] late verdict, [2] receive frame dropped for
       room, [3] receive error (checksum, FCS, truncated or oversize), [4]
       drain ended, [5] peer reset, [6] connection failed, [7] peer FIN; 0
   * - 0x034
     - IRQ_ENABLE
     - RW
     - same bits; 0
   * - 0x040
     - COMMAND
     - WO
     - [3:0] opcode, [12:8] connection
   * - 0x100 + 4k
     - COUNTER k
     - RO
     - event counter k, see Counters; 0
   * - 0x800 + 64c
     - connection c
     - 
     - see Connection registers; c below CONNECTIONS, other blocks unmapped

Commands:

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Effect
   * - 1
     - OPEN
     - refused with SLVERR unless the connection is below CONNECTIONS and
       not live; otherwise the connection becomes established with its setup
       registers, its generation is incremented, and its send buffer is
       emptied
   * - 2
     - COUNTER_CLEAR
     - every counter becomes zero
   * - 3
     - DRAIN
     - refused with SLVERR unless the connection is established; otherwise
       it becomes draining
   * - 4
     - ABORT
     - refused with SLVERR unless the connection is live; otherwise it
       closes at once
   * - other
     - 
     - SLVERR, no effect

At OPEN, snd_una, snd_gnt and snd_nxt become SND_START, rcv_nxt becomes
RCV_START, snd_wnd becomes the window field shifted by the scale, SND.WL1
becomes RCV_START - 1 and SND.WL2 becomes SND_START, so the first segment from
the peer updates the window. The pending ACK, FIN received, the duplicate ACK
count, retries and backoff are clear, and the timer is stopped. A command
takes effect in the cycle in which its BVALID is first asserted. A command is
judged on the state of the cycle before its BVALID, and a DRAIN or ABORT of a
connection that closes by itself in that cycle is answered OKAY and has no
effect.

An interrupt status bit is set by its event and cleared by writing one to it.
The clear takes effect at the clock edge that starts the write's BVALID cycle,
so an event in the cycle before that BVALID leaves the bit set. ``o_irq`` is
registered, so it follows the status one cycle later. The event of each cause
falls in the cycle given below, counted from the cycle of what causes it.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause, in cycle 0
     - Event cycle
   * - 0
     - a first beat that fails a check, the first cycle without a transfer
       before the expected last beat, or a beat with a wrong ``tlast``
     - 1
   * - 0
     - a close of the message's connection while the message is in progress
     - 2
   * - 1
     - transfer of the last beat of a frame aborted for a late verdict
     - 2
   * - 2, 3
     - the frame's last beat on the MAC receive input
     - 2
   * - 4, 6
     - the tick in which the drain ends or the connection fails
     - 1
   * - 5, 7
     - the last beat of the segment with the RST or FIN
     - 4

Connection registers
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x00
     - STATE
     - RO
     - [2:0] state (see Connection lifecycle), [5:4] generation, [8]
       pending ACK, [9] FIN received, [10] go-back in progress, [11] probe
       wanted, [13:12] duplicate ACK count, [14] ACK owed, [19:16] retries, [23:20] backoff
   * - 0x04
     - REMOTE_MAC_HI
     - RW
     - [15:0] MAC bits 47:32
   * - 0x08
     - REMOTE_MAC_LO
     - RW
     - MAC bits 31:0
   * - 0x0C
     - REMOTE_IP
     - RW
     - 
   * - 0x10
     - PORTS
     - RW
     - [31:16] local port, [15:0] remote port
   * - 0x14
     - SND_START
     - RW
     - sequence number of the first byte to send
   * - 0x18
     - RCV_START
     - RW
     - next sequence number expected from the peer
   * - 0x1C
     - SND_WINDOW
     - RW
     - [15:0] the peer's window field, [19:16] the peer's window scale;
       software writes 0 to 14, and the engine shifts by the field as
       written
   * - 0x20
     - RCV_WINDOW
     - RW
     - [15:0] window field of every frame sent
   * - 0x24
     - SND_UNA
     - RO
     - live value
   * - 0x28
     - SND_NXT
     - RO
     - live value
   * - 0x2C
     - SND_GNT
     - RO
     - live value
   * - 0x30
     - RCV_NXT
     - RO
     - live value
   * - 0x34
     - SND_WND
     - RO
     - live value, scaled
   * - 0x38
     - TIMER
     - RO
     - [15:0] ticks left, [16] running
   * - 0x3C
     - RECOVER
     - RO
     - recover point of the last go-back

The setup registers (0x04 to 0x20) reset to zero. A write to them answers
SLVERR and changes nothing while the connection is live, also when no
strobe is set. The live fields (0x24 to 0x3C) of a connection that has not
been opened since reset are undefined.

LOCAL_MAC_HI, LOCAL_MAC_LO, LOCAL_IP and IP_CONFIG go into frame headers
whose checksum parts are prepared up to two cycles ahead, so software must not
write them while any connection is live. A frame sent during such a
write can carry a header that disagrees with its checksum.

Counters
~~~~~~~~

Counters are 32 bits and saturate at 0xFFFFFFFF. COUNTER_CLEAR takes effect
at the clock edge that starts its BVALID cycle, so an event in the cycle
before its BVALID is lost, and events from the BVALID cycle on are counted.

.. list-table::
   :header-rows: 1

   * - k
     - Name
     - Counts
   * - 0
     - MSG_ACCEPTED
     - messages whose last beat arrived without a drop
   * - 1-6
     - MSG_DROP_LENGTH, MSG_DROP_CONN, MSG_DROP_ROOM, MSG_DROP_GAP,
       MSG_DROP_SHORT, MSG_DROP_LONG
     - messages dropped, by reason (see Message input)
   * - 7, 8
     - VERDICT_PASS, VERDICT_CANCEL
     - verdicts transferred
   * - 9
     - MSG_CANCELLED
     - speculative messages discarded because of a cancel
   * - 10
     - MSG_DROPPED_HEAD
     - dropped messages that the scheduler removes before any frame of
       theirs; a message dropped by a close is not counted here
   * - 11
     - LATE_VERDICT
     - speculative frames aborted because the verdict was not known
   * - 12-15
     - TX_MESSAGE_FRAMES, TX_ACK_FRAMES, TX_HOST_FRAMES, TX_ABORTED_FRAMES
     - frames sent, by kind; aborted frames also count in their kind
   * - 16-18
     - RX_FRAMES, RX_APP_SEGMENTS, RX_HOST_FRAMES
     - frames received: all, classified as segments, sent to the host
       stream
   * - 19, 20
     - RX_DROP_APP_ROOM, RX_DROP_HOST_ROOM
     - frames dropped for room
   * - 21, 22
     - RX_BAD_CHECKSUM, RX_BAD_FCS
     - segments with a bad checksum, frames with the FCS mark
   * - 23-26
     - RX_DELIVERED, RX_TRIMMED, RX_OUT_OF_ORDER, RX_OLD
     - segments with new bytes, of which trimmed; segments out of order;
       wholly old segments
   * - 27
     - ACKS
     - segments whose ACK advanced snd_una
   * - 28
     - MSG_ACKED
     - accepted messages released after their ACK
   * - 29-31
     - MSG_DISCARDED_ABORT, MSG_DISCARDED_RESET, MSG_DISCARDED_FAILED
     - accepted messages discarded at a close, by reason
   * - 32, 33
     - LATE_PASS, LATE_CANCEL
     - messages aborted for a late verdict, then granted after a pass or
       discarded after a cancel
   * - 34, 35
     - TX_RETRANSMIT_FRAMES, TX_PROBE_FRAMES
     - frames sent, by kind (not counted in 12 or 13)
   * - 36-38
     - DUP_ACKS, FAST_RETRANSMITS, TIMEOUTS
     - duplicate ACKs (every one, also past three), fast retransmissions
       started, expiries with data outstanding
   * - 39-41
     - RX_RESETS, RX_CHALLENGES, RX_FINS
     - connections reset by the peer, challenge ACKs, in-order FINs
   * - 42, 43
     - RX_TRUNCATED, RX_OVERSIZE
     - segments ending before their IP total length, frames over 95 beats
   * - 44
     - TX_HOST_DISCARDS
     - host transmit frames over 95 beats, discarded without being sent

Reset
-----

The engine has one clock domain, so a reset resets the whole block. In every
cycle in which ``i_rst_n`` is low, every ready and valid output is low, so no
transfer happens on any port, and every frame, message and segment in flight
is discarded. Every connection is closed with generation 0, every register
takes its reset value, the send buffers and FIFOs are empty and no verdict is
pending. Every port accepts transfers from the first cycle after reset. The
first beat on the MAC receive input after reset is taken as the first beat of
a frame, so the rest of a frame that reset cut off is classified like any
other frame and normally reaches the host stream.

Limits
------

The engine keeps no out-of-order segments, has no congestion window and sends
no SYN or FIN of its own. Software opens a connection through the host
streams, and after a drain or an abort it can close the connection there with
the sequence numbers that the connection registers show.
