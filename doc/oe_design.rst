Order-entry TCP engine design notes
===================================

These notes describe how the engine is built. What is seen at the ports is in
the Order-entry TCP engine interface specification, and the rules stated there
are not repeated here. Names of units, signals and registers match the RTL.
Cycle 0 is the cycle in which a message's first beat is transferred, as in the
specification's "Timing model" section.

Units
-----

prg_oe_top only connects the units and forms ``o_conn_ready`` from the
established connections and the send buffer's room, so a draining connection
takes no message.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - State it owns
   * - prg_oe_txin
     - message framing and first-beat checks, due time, payload sum, verdict
       port and verdict table, drop of a message in progress at a close
     - verdict table with each entry's connection and generation, and its
       order queue
   * - prg_oe_txbuf
     - send buffer, descriptor rings, head register per connection, payload
       reads, retransmission walks and their resend-owed flags, release on
       acknowledgement with its hold, room, empty flag, discard counts at a
       close
     - payload, descriptor and length RAMs, ring pointers, walk registers
   * - prg_oe_sched
     - eligibility of each frame kind, arbitration, grant register and its
       kill mark, head discards, rollback, unresolved-frame tracking, owed
       ACKs, window room
     - grant register, per-connection wait flags
   * - prg_oe_txframe, with prg_oe_txframe_csum, _host and _out
     - two frame slots, header beats and checksums, payload realignment, host
       transmit buffer, MAC output register, abort mark and kill, frame-end
       report
     - slots, payload queue, host transmit RAM, output and mark registers
   * - prg_oe_rxparse, with two prg_oe_rxfifo
     - input register, classification, checksums, truncated and oversize
       frames, four-tuple match, app and host FIFO writes, segment summary
     - both receive FIFOs, segment count
   * - prg_oe_rxout
     - decision queue, range delivery with trim, both output streams
     - decision queue, output FIFOs
   * - prg_oe_conn, with prg_oe_conn_timer
     - connection states and commands, ACK and window processing, duplicate
       ACKs, RST, SYN and FIN, delivery decisions, retransmission timers,
       go-back and fast retransmission starts, probes
     - the sequence fields, pending ACK, timers, recover point
   * - prg_oe_csr
     - AXI4-Lite registers, time base, setup fields, commands, timer
       settings, counters, interrupt
     - registers, counters

Transmit
--------

Message input
~~~~~~~~~~~~~

prg_oe_txin checks a message at its first beat and passes a start event
(connection, length, speculative flag, verdict index, due time) to
prg_oe_txbuf in the same cycle. Each beat goes to the send buffer as it
arrives. One cycle after the last beat, or after the cycle that drops a
started message, an end event carries the connection, a good flag and the
folded payload sum. ``o_msg_tready`` holds high up to the expected last
beat, so a message that has started is not stalled.

The due time is the earliest arbitration cycle. Arbitration comes three
cycles before the first frame beat (``START_LEAD``), so the due time is the
latest of cycle 1, cycle n - 3 and, for a speculative message, cycle
VERDICT_LATENCY + 2 - fb - 3. The length is split as 16 h + l, and the
time-base terms come from registers, so only one add follows the length
field. The head of a connection shows ``due`` once the 16-bit time base
reaches this value.

Cycle by cycle
~~~~~~~~~~~~~~

A 64-byte message (n = 4, fb = 8) on an idle engine, not speculative:

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - Cycle
     - Unit
     - Step
   * - 0
     - txin, txbuf
     - First beat checked, due time 1. The start event pushes the message
       straight into the empty head register and writes its length RAM
       entry.
   * - 1
     - txbuf, sched
     - Head valid and due, payload word 0 written. Arbitration picks the
       connection and loads the grant register with seq = snd_gnt and
       ack = rcv_nxt.
   * - 2
     - sched, txframe
     - Grant register valid and taken into a free slot. The grant event
       takes the head in txbuf and adds 64 to snd_gnt in prg_oe_conn.
   * - 3
     - txframe, csum
     - Connection fields selected from a one-hot register, IP checksum and
       TCP header terms (stage A), beat 0 loaded into the MAC output
       register, first payload read. The message's last beat arrives.
   * - 4
     - MAC, txin, csum
     - Beat 0 valid on the MAC stream. The end event brings the payload sum
       to the slot and the descriptor RAM. Header sum (stage B).
   * - 5
     - csum
     - TCP checksum from the header sum and the payload sum (stage C),
       written to the slot.
   * - 6
     - txframe
     - Beat 3 built with the checksum and payload bytes 0 to 9.
   * - 11
     - MAC
     - Last beat, mark low.
   * - 12
     - txframe_out, conn
     - Frame-end report. snd_nxt advances by 64, and the pending ACK clears
       if the frame carried the current rcv_nxt.

A speculative 64-byte message with VERDICT_LATENCY 12 has due time 3. It is
arbitrated in cycle 3, taken by the builder in cycle 4 together with its end
event, and its first beat is valid in cycle 6. Its last beat is loaded in
cycle 12 and is first valid in cycle 13. A verdict transferred in cycle 12 is
in the verdict table in cycle 13 and decides the mark.

A longer message is arbitrated in cycle n - 3, before its last beat. Its end
event reaches the slot in cycle n, and stage C runs in cycle n + 1, the first
cycle in which the sum is there. Beat 3 follows in cycle n + 2. The assertion
``payload_sum_before_checksum`` holds this alignment.

Payload sum and checksums
~~~~~~~~~~~~~~~~~~~~~~~~~

prg_oe_txin adds the eight big-endian words of a beat to the running sum
with carry-save rows that rotate the carry out of bit 15 into bit 0, which
is exact modulo 2^16 - 1. The running pair and the beat's eight words reduce
to a pair in five carry-save rows, and the end event resolves the pair with
one end-around add behind its register. Bytes past the length in the last
beat count as zero, which also pads an odd length.

prg_oe_txframe_csum keeps the constant parts of both checksums in
registers: the local terms, and for each connection its IP header sum apart
from the payload length. These may trail a register write by two cycles,
which is why the specification forbids writing the local addresses while a
connection is established. In stage A the IP checksum is one end-around add
of the length and an inversion, and eleven TCP terms (sequence and
acknowledgement halves, length with the PSH flag, remote IP halves, ports,
window and the constant) are reduced to a pair in five carry-save levels.
Stage B resolves the pair and stage C adds the payload sum and inverts.
Each end-around add computes both carry-in results and selects one. Grants
of connection frames are at least four cycles apart, so a frame enters stage
A only when B and C are empty.

Verdicts and the abort mark
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The verdict port is registered once, in the verdict table of prg_oe_txin.
Each speculative first beat takes the lowest free entry, and a queue of
entry indices (prg_fifo, 32 deep) keeps the order in which verdicts bind.
``o_verdict_ready`` is high while that queue is not empty. An entry also
records the connection and its generation at the first beat, and a frame end
or a head discard ends an entry only when its index, connection and
generation all match. An entry left behind by a closed connection can then
never be ended by a message of the reopened one that took the same index.

.. list-table::
   :header-rows: 1

   * - Entry state
     - Entered when
   * - FREE
     - reset, or the verdict is known and the message is done
   * - WAITING
     - a speculative first beat allocates it
   * - PASS, CANCEL
     - the verdict for the oldest waiting entry is transferred

A message is done when it is dropped at its first beat, when its head is
discarded, when a frame of it ends good or ends as a dropped message, or when
its connection closes. The verdict of a closed connection's message is still
taken in order and then frees its entry. ``o_msg_tready`` is low outside a
message while all 32 entries are held.

prg_oe_txframe_out decides the mark in the cycle the last beat is first
valid. When the builder loads the last beat of a speculative frame it also
loads ``mark_select_r``, the one-hot of the frame's verdict index. The mark
is then ``mark_forced_r`` OR the AND-OR of that one-hot with the table's
not-pass vector, one level of logic from the table registers. While the MAC
stalls, the mark is copied into ``mark_forced_r`` and the select is cleared,
so the mark holds whatever the table does. A frame is reported late when its
entry was still waiting at that first offer. A message dropped after its
grant forces the mark, and so does a close of the frame's connection (see
Kill and stale marks). A killed frame is never reported late.

Frame sequence
~~~~~~~~~~~~~~

The MAC output is a register, and only its load enable reaches the builder.
The builder has two slots. ``o_grant_ready`` is a register that is high
while the current frame's last beat waits to be loaded, so the next grant is
taken then and its beat 0 is loaded in the cycle after the last beat. With
the MAC ready, the new frame's connection fields are looked up in that same
cycle, which is why beat 0 takes the remote MAC from the lookup rather than
from the slot. Frames follow each other with no idle cycle.

The grant register in prg_oe_sched loads when it is empty or being taken.
With work queued it is refilled in the cycle the builder takes it, so a grant
can be captured up to one frame before its slot is free. The header fields
it carries do not change after capture.

Payload words are read in frame order, and a read is issued only while the
four-word payload queue has room for all words in flight. The send-buffer
read has two cycles of latency (RAM and register). Beat 3 carries payload
bytes 0 to 9, and each later beat takes the upper six bytes of one word and
the lower ten of the next.

Host frames are buffered whole in prg_oe_txframe_host (128 words of data
and tkeep, at most 8 frames). A frame longer than the buffer gives its words
back at the first beat that does not fit, by moving the write pointer back
to the last commit, and tready stays high so that the rest of it is taken
and discarded up to tlast. A register marks the cycle after the last beat
of such a frame, and prg_oe_txframe passes it with the frame events to the
TX_HOST_DISCARDS counter. Committed words are read ahead into a
three-word stage, so a host frame starts two cycles after it is taken like
any other frame.

Granted pointer and rollback
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A message frame carries snd_gnt, and its grant event adds its length. The
grant, a rollback and an aborted frame end of one connection are summed
into a signed delta first, so all three take effect in one add.

- A message granted before its end event that then ends dropped sends a
  rollback of its length in the next cycle. Its frame still goes out, gapless
  and with the mark forced, and its frame end changes no pointer.
- A message frame that ends with the mark and was not dropped subtracts its
  length at its frame end. prg_oe_txbuf restores that descriptor as the head
  (``restored_r``), so the message is offered again or discarded.
- A good message frame end adds its length to snd_nxt through one shared
  adder, since one frame ends per cycle.

Retransmission and probe frames change no pointer.

Unresolved frames
~~~~~~~~~~~~~~~~~

prg_oe_sched keeps two flags per connection. ``spec_wait_r`` is set when a
speculative message is granted without a known pass and is cleared by that
frame's end. ``part_wait_r`` is set when a message is granted before its end
event and is cleared by the end event. While either is set the connection is
not granted, pure ACKs included.

A connection is also held in the cycle of each grant event or rollback and
in the cycle after it (``settle_r``), because the new snd_gnt reaches the
view one cycle later and the registered window room one cycle after that.
The cycle after an aborted frame end is held too. A connection can thus be
arbitrated at most every third cycle.

A pure ACK further waits until no frame of its connection is between grant
and frame end (``flight_r``). Each such frame carries an acknowledgement,
and a second ACK of the same number would count at the peer as a duplicate.
An owed ACK is such a pure ACK, requested ahead of new messages and probes.
It is granted once ``flight_r`` is zero, and the view shows it cleared in the
same cycle as ``flight_r`` drops after its good end, so it is never granted
twice for one debt.

A head whose frame was aborted for a late verdict is offered again only after
a pass (``retry_held``), because a second speculative frame would most likely
be late too. A cancel discards it.

A close or an OPEN, seen as a new generation in the view, clears every wait
flag and the room register of the connection (``restart``). Frames of the
earlier generation still count in ``flight_r`` until they end.

Arbitration and discards
~~~~~~~~~~~~~~~~~~~~~~~~

A live connection presents one frame kind at a time, in this order:

- a retransmission, when the send buffer shows a retransmission head of the
  live generation and no frame is unresolved;
- an owed ACK, as a pure ACK frame, when the connection table shows the ACK
  owed and no frame of the connection is in flight;
- a new message, when it is not held, its head is valid, current and due,
  not cancelled or dropped, and the window room holds it;
- a window probe, when the connection table requests one;
- a pure ACK, when the pending ACK is set and no frame of the connection is
  in flight.

While the send buffer flags resends owed for the connection, only a
retransmission is presented.

The window room is snd_una + snd_wnd - snd_gnt, registered from the view, so
the check in the arbitration cycle is one small compare. The arbiter sees a
single OR of the four requests per connection. Connections are served round
robin from the one after the last served, and host and connection frames
take turns while both wait.

Cancelled and dropped heads are discarded separately, one per cycle, round
robin and independent of the grant register. A head is not discarded in the
cycle in which the send buffer sees its take, discard or restore, because
the head shown in that cycle is the old one.

Send buffer
-----------

Each connection has a region of SEND_BUFFER bytes in one payload RAM, and a
descriptor ring of 64 entries in one descriptor RAM. A message starts on a
word boundary and takes ceil(L / 16) words, so a frame reads whole words and
realigns them. The region is used as a ring of words and a message may wrap
its end. Beats are registered once before the RAM, so a word written by beat
k can be read from cycle k + 2. The assertion ``read_never_meets_write``
holds that no read meets the write to its word.

Each ring has four pointers with a lap bit: push, send (next unsent),
release, and fetch (lengths read ahead). A descriptor is written to the RAM
once, at the message's end event, from a register that holds the message in
progress, so the push and the end do not compete for the write port. A copy of
the lengths is written at the push.

The head register of each connection shows the oldest unsent message.

.. list-table::
   :header-rows: 1

   * - Head state
     - Meaning
   * - HEAD_EMPTY
     - no unsent message
   * - HEAD_NEED
     - to be refilled, from the register of the message in progress if it
       is the target, otherwise by a descriptor read
   * - HEAD_LOADING
     - descriptor read in flight
   * - HEAD_VALID
     - head shown to the scheduler

A message pushed when no other unsent message is left goes straight into the
head register and is shown in the next cycle. Descriptor reads are granted
one per cycle over the connections, a refill after a take first. The end
event of the message in progress reaches the head in the same cycle as the
RAM.

The due flag is sticky. Due times are 16 bits and lie less than 256 cycles
after the push, so a descriptor already held at the tick before last (ticks
are 256 cycles apart) is taken as due when it is loaded. This keeps the
messages behind a head that waited past a wrap of the time base due.

The release walk frees one message per cycle per connection. An ACK adds
SEG.ACK - snd_una to a byte credit, and the message at the release pointer
goes when the credit covers its length or it is void. A message is void when
its head was discarded or when the frame of a dropped message has ended.
Lengths are fetched ahead into a three-entry queue per connection, so the
walk reads registers only. Unsent and in-flight messages are never covered,
because acknowledged bytes never pass the good frame ends. The release walk
also keeps the sequence number of the message at the release pointer
(``release_seq_r``), adding the length of every message it frees that is not
void. The retransmission walk starts from there.

``o_room`` is high when at most SEND_BUFFER / 16 - 16 words are used and
fewer than 64 messages are held. ``o_empty`` is registered and is high when
the ring holds no message and no message of the connection is in progress.
An OPEN or a close empties the rings. An OPEN also increments the
connection's 2-bit generation, which descriptors and frame ends carry.

Retransmission
--------------

Timer
~~~~~

prg_oe_conn_timer, which sits inside prg_oe_conn, keeps per connection a
16-bit tick count, a running flag, a 4-bit backoff and a 4-bit retry count,
together with the probe request. It also decides the end of a drain, because
that is taken in the same tick. prg_oe_conn gives it the events of the cycle
and acts on the expiries, failures and drain ends it reports. The tick of
connection c is the cycle in which TIME[7:0] equals c, so exactly one
connection can tick in a cycle. The tick select and the next tick
connection's expiry, outstanding data and retry count are registered one
cycle ahead, from the timer's own next state and from the ACK and good
message end of the cycle before, so the failure and the drain end of a tick
come from flops through a few gates. Only the ACK and pending ACK of the
tick's own segment, the send buffer's empty flag and the retry-limit compare
are taken in the tick cycle, so a RETRANSMIT_LIMITS write takes effect in its
BVALID cycle. A timer expires in its tick while running with one tick left. The timeout of every backoff step
(RETRANSMIT_TIMEOUT shifted left by the step, 0 taken as 1, saturated at
65,535) is held in sixteen registers, so a timer load is one multiplexer. A
new setting reaches them one cycle after it is written.

The timer follows the first of these that applies in a cycle:

.. list-table::
   :header-rows: 1

   * - Event
     - Timer
   * - OPEN or a close of the connection
     - stopped, backoff and retries 0
   * - an ACK that advances snd_una
     - backoff and retries 0, restarted with the first timeout if a message
       frame ends good in the same cycle, SEG.ACK differs from snd_nxt or a
       probe is wanted, otherwise stopped; an expiry in the same tick has no
       effect
   * - expiry with data outstanding
     - retries + 1, backoff + 1 up to BACKOFF_LIMIT, restarted with the new
       timeout, a go-back started; the connection fails instead when the
       retries would pass RETRY_LIMIT
   * - expiry with nothing outstanding and a probe wanted
     - backoff + 1 up to BACKOFF_LIMIT, restarted, a probe requested
   * - other expiry
     - restarted with the same timeout if a message frame ends good in the
       same cycle, otherwise stopped
   * - stopped, and a good message frame end or a probe wanted
     - started with the timeout of the current backoff
   * - tick while running
     - one tick less

"Outstanding" compares snd_una and snd_nxt as registered, so a frame that
ends good in the cycle of the expiry is not part of the go-back, and the
restarted timer covers it.

Duplicate ACKs and the go-back start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A segment is found to be a duplicate ACK in its first cycle (see Connection
table) and counted in the second, in a 2-bit count that saturates at three
and is cleared by every advancing ACK. The third one starts a fast
retransmission unless a go-back is in progress, the connection's timer
expires with data outstanding in the same cycle, or the connection closes.

At a go-back start the recover point takes snd_nxt as registered, and the
go-back flag (STATE bit 10) is set. An advancing ACK at or past the recover
point clears the flag. Either start sends ``o_retransmit_start`` to the send
buffer one cycle later, with ``o_retransmit_single`` for a fast
retransmission.

Retransmission walk
~~~~~~~~~~~~~~~~~~~

Each connection of prg_oe_txbuf has a walk over its descriptor ring. A start
puts the cursor at the release pointer (after a release of the same cycle),
with the sequence number of that message, and sets the limit to the recover
point for a go-back or to snd_una + 1 for a fast retransmission. A later
start restarts the walk. The descriptor RAM is shared with the head refills:
a refill after a take goes first, and other refills and walk reads take
turns.

.. list-table::
   :header-rows: 1

   * - Walk state
     - Step
   * - WALK_IDLE
     - no walk
   * - WALK_NEED
     - read the descriptor at the cursor, or stop when the cursor reaches the
       send pointer, the message in progress or a restored head
   * - WALK_LOADING
     - descriptor read in flight
   * - WALK_CHECK
     - skip a void message; stop at the limit or at a dropped message; pass a
       message that snd_una covers; otherwise show it
   * - WALK_SHOW
     - the message is presented as the retransmission head until its grant
       event takes it or snd_una covers it, and the cursor then moves on

A walk in any state stops when snd_una reaches the limit.

The descriptor holds no sequence number, so the walk carries the number of
the message at its cursor and adds the length of every message it passes.
Every message below the limit has ended good, so its descriptor is written
and its length is right. The sequence number is picked by one AND-OR after
the adders, with the selects formed beside them, because the release add and
the coverage compare would not fit in series.

Coverage is tested against snd_una as the view shows it in the cycle, so a
message that an ACK covered before its grant is never resent.

Release hold
~~~~~~~~~~~~

The release walk frees nothing while a retransmission frame of the
connection may still read the buffer: from the cycle of its grant event to
its frame end (``flight_r``), and while the retransmission walk shows the
message at the release pointer, which a grant may be taking. The hold
delays the messages behind, because releases go oldest first. Message frames
need no hold, because acknowledged bytes never pass the good frame ends.

Scheduling
~~~~~~~~~~

A retransmission goes ahead of every other frame of its connection. The
retransmission head is refreshed through the descriptor RAM after a take, so
prg_oe_sched ignores it in the grant-event cycle and the two after it. The
walk shows no head between its messages and for a few cycles after its
start, so the head alone cannot tell whether resends are still owed.

Each walk therefore keeps a flag, ``owed_r``, and ``o_resend_owed`` is the
OR of the flag and the start input, so the scheduler holds the connection's
other frames from the cycle the start reaches the send buffer, the same
cycle in which the view first shows the go-back or the third duplicate ACK.
The flag clears in the cycle after any of these:

- the walk passes a message whose end is at or past the limit, because a
  grant event takes it or snd_una covers it;
- the walk goes idle, because snd_una reaches the limit, or the walk stops at
  the send pointer, the message in progress, a restored head or a dropped
  message;
- the connection opens or closes.

The messages below the limit are contiguous in sequence space, so covering
them all moves snd_una to the limit. The limit compare and the end compare
each take one 32-bit subtract from registers, and the flag is a register, so
nothing is added to the arbitration path. A walk that shows a head always
has its flag set (``shown_while_owed``).

A fast retransmission's limit is snd_una + 1, so any ACK that advances snd_una
stops its walk, also one that ends inside the message. A go-back walk sees no
change from that stop, because every message below the recover point is
covered once snd_una reaches it.

A retransmission frame carries the sequence number of the message's first
send, the current rcv_nxt and the payload sum from the descriptor. It is
built like a message frame but never speculative, so its mark is never taken
from the verdict table. It changes no sequence field and clears the pending
ACK like any other good frame end (TX_RETRANSMIT_FRAMES).

Window probes
~~~~~~~~~~~~~

A connection wants a probe when it is live, its head is valid, complete and
not dropped, snd_una = snd_nxt = snd_gnt, and the head's length exceeds
snd_wnd. With snd_gnt equal to snd_una this is the window check of the head.
The flag is registered and is shown in STATE bit 11. A wanted probe starts
the timer, and each expiry then requests a probe and raises the backoff.
prg_oe_sched grants a probe frame with sequence number snd_una - 1, held in
a register, since snd_una cannot move while nothing is outstanding. The
grant event clears the request, and so does a head that fits or leaves.
Probe frames count in TX_PROBE_FRAMES.

Connection lifecycle
--------------------

Commands
~~~~~~~~

prg_oe_csr checks a command against the view when the write is performed and
answers it in the next cycle. The command goes to prg_oe_conn in the BVALID
cycle, after the state that allowed it is checked again, because a
connection can close by itself in between. ``command_pending_r`` marks the
connection until the view shows the command's effect, and refuses another
command or a setup write meanwhile. prg_oe_conn applies the command before
any other event of the cycle:

- OPEN loads the fields from the setup registers, makes the connection
  established, increments its generation and stops its timer.
- DRAIN makes it draining. prg_oe_top then keeps ``o_conn_ready`` low, so
  the message input drops new messages for the connection.
- ABORT closes it.

Closes
~~~~~~

A live connection closes by ABORT, by a RST at rcv_nxt (applied in the
segment's second cycle), by the end of a drain or by a failure. The last two
are decided in the connection's tick. A drain ends in the first tick in which
the send buffer reports empty, the pending ACK is clear and no segment of the
same cycle sets it, so the peer's last bytes are acknowledged first. When two closes meet in one cycle the command
goes first, then the segment, then the tick. The close clears the pending ACK,
the ACK owed, FIN received, the go-back flag, the probe request and the
duplicate count, and stops the timer. ``o_close`` is a one-cycle pulse in the
next cycle, with the reason, and every other unit acts on it:

- prg_oe_txin drops a message in progress (MSG_DROP_CONN) and discards its
  beats up to its last, and marks the connection's verdict entries done.
- prg_oe_txbuf empties the rings and reports how many accepted messages it
  held, with the reason. Several connections can close in one cycle, so each
  keeps its count, and one count goes out per cycle, lowest connection
  first. Events of the connection are ignored until the next OPEN.
- prg_oe_sched marks a held grant of the connection killed and clears its
  records of the connection.
- prg_oe_txframe marks the connection's frames killed.

The pulse comes a cycle after the close has taken effect, and the view shows
the connection closed from that cycle too. The cycle of the close itself is
known from flops through a few gates for every kind: the command registers of
prg_oe_csr (``o_abort_select``), the second-cycle segment registers of
prg_oe_conn (``o_reset_select``) and the timer's registered tick state
(``o_tick_close``). prg_oe_top ORs them into ``close_now``. prg_oe_sched
grants no frame of a connection in its ``close_now`` cycle, because the grant
event would reach the table after the close.

A DRAIN command in a tick can end the drain at once, so ``o_tick_close``
takes it from the command fields that prg_oe_csr holds from the last
command, not from the command valid, whose reset and state terms made the
path to the abort mark miss its budget in ``make synth-oe``. For a live connection
the two agree (assertion ``last_command_drain_of_live``). A closed connection
can get a spurious bit, which neither the grant mask nor the mark acts on.
``o_tick_close`` also leaves out the live, ABORT and RST terms, as
``o_reset_select`` does.

Kill and stale marks
~~~~~~~~~~~~~~~~~~~~

A frame of a closing connection is sent whole and ends with the abort mark.
A close is taken in three places, so that every cycle up to the first offer
of the last beat is covered: the grant register while it holds the grant,
each frame slot from its acceptance until its last beat is loaded, and the
output stage in the cycle the last beat is first valid, where the close
pulse or ``close_now`` joins the forced mark through one AND-OR level from
flops. After that cycle the mark stays latched, so a frame whose last beat
was offered before the close can end good. A killed frame is reported
aborted and not late.

Frame ends and segment summaries carry a stale mark: a frame end when its
connection closed after the grant, a summary when its connection closed
after the frame was classified. The connection table ignores a marked event.
The scheduler and the send buffer ignore the end of a frame of a closed
connection by its generation and by the connection's closed state, which
they keep until the next OPEN.

Generations
~~~~~~~~~~~

prg_oe_conn and prg_oe_txbuf each count the opens of a connection in a
2-bit generation. Descriptors, heads, grants, frame ends and head discards
carry it, and the connection table, the scheduler and the send buffer apply a
frame end or a discard only while its generation is the live one. Verdict
entries keep the connection and generation of their message (see Verdicts and
the abort mark). Segments need no generation, because a frame is classified
against live connections only.

Receive
-------

Classification
~~~~~~~~~~~~~~

prg_oe_rxparse registers each input beat once and counts beats up to 4, so
beat 3 is where the header ends and the payload starts. A frame is
classified over beats 0 to 2:

.. list-table::
   :header-rows: 1

   * - Beat
     - Checked
   * - 0
     - destination MAC, EtherType, version and IHL
   * - 1
     - total length from 40 to 1,500, MF and fragment offset zero, protocol,
       upper half of the destination IP, and the source IP against each
       connection (registered per connection)
   * - 2
     - lower half of the destination IP, data offset 5, and the ports
       against each live connection (class and admission registered)
   * - 3
     - window field, payload bytes 0 to 9

Four-tuples are kept distinct by software. Should two connections match, the
lower index wins.

The checksums are kept as residue pairs modulo 2^16 - 1 in carry-save form,
so no carry propagates and the final zero test (0 + 0, x + ~x or all ones
twice) needs no adder. The IP sum is closed at beat 2. The TCP sum takes the
pseudo-header from beats 1 and 2 and covers only the bytes inside the IP
total length, so padding is ignored.

Two length errors are found at the last beat. A segment whose frame ends
before its IP total length is truncated (RX_TRUNCATED), and a frame with a
beat past the 95th is oversize (RX_OVERSIZE). Either fails the segment's
checksum, so it is discarded and counted in RX_BAD_CHECKSUM as well. A frame
of three beats is classified from the bytes it has, the missing ones taken
as zero. It is a segment only if it reaches the TCP data offset, and it then
ends truncated at beat 2, stores nothing and gives its host FIFO words back.

FIFOs and room
~~~~~~~~~~~~~~

Both FIFOs are prg_oe_rxfifo: a RAM with write, commit and read pointers, a
rewind to the last commit, and a three-word output queue that a committed
write to an empty FIFO bypasses.

- App FIFO, 256 words of payload with a byte count and a last flag per word.
  A segment is admitted at beat 2 when the registered room shows at most 161
  words used (room for a largest frame) and fewer than 32 segments held. The
  count runs from admission until prg_oe_rxout retires the segment, so it
  covers the output stage too. A delivered segment retires when its last
  beat leaves and a discarded one when its last word is popped, and two can
  retire in one cycle. A segment without payload stores nothing.
  Payload word j is bytes 6 to 15 of beat 3 + j and bytes 0 to 5 of beat
  4 + j, and a beat that completes two words writes the second in the next
  cycle, which the next frame leaves free.
- Host FIFO, 128 words of data, tkeep, last and the two receive marks. A
  frame is written from its first beat if at most 33 words are used then. A
  frame that is not a segment is committed at beat 2 and then beat by beat,
  so the host stream starts before the frame ends. A segment's three beats
  are rewound in the cycle after beat 2. A frame is cut after 95 words.

The two FIFOs are independent, so a stalled host stream does not hold up
segments.

The receive marks are written with the host word they belong to and leave
as ``o_host_rx_tuser``, so they stay with their beat through the cut-through
path. The last word takes the FCS mark from the MAC's tuser on that beat. A
cut frame's 95th word takes the cut mark alone, because its FCS mark comes
with a later beat that is never written.

Summary, decision and output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the last beat of a segment the summary (connection, sequence,
acknowledgement, window, flags, payload length, checksum and FCS results,
stored flag, stale mark) is registered and goes to prg_oe_conn. prg_oe_conn
decides it in one cycle and registers a decision (deliver, connection, bytes
to skip, bytes to deliver) for each stored segment, in frame order. A
discarded segment is decided not delivered, so its words are popped.

prg_oe_rxout starts a decision in its arrival cycle when idle, and otherwise
queues it (32 entries). It drops the skipped whole words, then rotates the
words by the remaining byte offset with a carry register. A range that starts
on a word boundary sends its first beat in the decision's arrival cycle. One
with a byte offset waits a cycle, because the rotation is driven from
registers only. A discarded segment's words are popped without output. Both
streams leave through two-beat FIFOs.

With the last frame beat on the input in cycle L, the summary is valid in
L + 2, the decision in L + 3 and the first payload beat in L + 4.

Connection table
----------------

The table is in flops (at most 32 connections). prg_oe_conn is its only
writer. A segment is handled in two cycles.

- In the summary cycle the selected connection's fields are read through
  one-hot AND-OR selects, all differences are formed in parallel, and each
  rule of the specification's "Receive" section becomes a sign or zero test.
  The RST window compare is formed here too, as one three-input difference
  (SEG.SEQ - rcv_nxt - W) beside the borrow of SEG.SEQ - rcv_nxt, so the
  pending ACK a segment sets is a flop in the next cycle. The decision is
  registered.
- The next cycle, three cycles after the frame's last beat, is the segment's
  one application cycle. The segment's ACK and pending ACK reach the tick
  first, and it is applied when its connection is live, no ABORT of it comes
  in this cycle and the tick neither fails the connection nor ends its drain.
  Delivery to prg_oe_rxout is the registered decision masked by that
  application, and the table writes, the release, the pending ACK and the
  receive counts (RX_DELIVERED, RX_TRIMMED, RX_OUT_OF_ORDER, RX_OLD) use the
  same mask, so a segment is applied whole or has no effect. An in-order FIN
  is resolved here.

Only segments write snd_una, snd_wnd, SND.WL1, SND.WL2, rcv_nxt and FIN
received, and a summary comes at most every other cycle, so those fields do
not change between the two cycles. snd_nxt and the recover point can, so the
second cycle reads them again.

.. list-table::
   :header-rows: 1

   * - Field
     - Written by
   * - state, generation
     - commands (OPEN increments the generation), a RST at rcv_nxt, the end
       of a drain, a failure
   * - snd_una
     - a segment whose ACK advances it
   * - snd_gnt
     - grant event, rollback, aborted message frame end, in one add
   * - snd_nxt
     - good message frame end
   * - rcv_nxt
     - a delivered segment (SEG.SEQ + P), plus one for an in-order FIN
   * - snd_wnd, snd_wl1, snd_wl2
     - a segment that updates the window, and every segment whose ACK
       advances snd_una
   * - pending ACK
     - set by a segment that must be answered and by a challenge ACK,
       cleared by a good frame end that carried the current rcv_nxt (a set
       wins over a clear) and by a close
   * - ACK owed
     - set by a frame end with the abort mark while the pending ACK is set
       after that cycle, cleared by any good frame end, a close or OPEN
   * - FIN received
     - an in-order FIN
   * - duplicate count, go-back flag, recover point
     - see Retransmission
   * - timer, backoff, retries, probe request
     - see Retransmission
   * - scale
     - OPEN

A segment with RST or SYN takes neither the ACK nor the data step. A RST
exactly at rcv_nxt resets the connection, a RST less than RCV_WINDOW ahead of
rcv_nxt and any SYN without RST set the pending ACK as a challenge ACK, and
any other RST has no effect. After a FIN, payload is never delivered again,
but the segment still sets the pending ACK. A discarded segment (bad
checksum, FCS mark, truncated, oversize) or one of a connection that is not
live changes nothing.

A release of SEG.ACK - snd_una bytes goes to the send buffer one cycle after
the table is written.

Registers
---------

prg_oe_csr performs a write when its address and data are both held, and
answers in the next cycle. Commands are described under Connection
lifecycle. The 45 counters saturate. Most step by one, and MSG_ACKED and the
three discard counters step by the count the send buffer reports in the
cycle. The 16-bit TIME counter is also the time base of the due times and of
the timer ticks. The STATE, TIMER and RETRANSMIT_LIMITS words are built from
the field positions in prg_oe_pkg, with the probe-wanted flag in STATE
bit 11 and the ACK owed in bit 14.

Memories
--------

Sizes are for the default build (CONNECTIONS 8, SEND_BUFFER 4096). Each RAM
is a prg_ram_1r1w, so a write from the message input and a frame read meet
without a conflict rule. With PRG_ASAP7_MACROS defined, each of these arrays
is above the wrapper's 4,096-bit limit and maps to fakeregfile_128x64
tiles.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Tiles
   * - payload (txbuf)
     - 2048 x 128 (CONNECTIONS x SEND_BUFFER / 16)
     - 32
   * - descriptors (txbuf)
     - 512 x 58 (CONNECTIONS x 64)
     - 4
   * - lengths (txbuf)
     - 512 x 9
     - 4
   * - host transmit buffer (txframe_host)
     - 128 x 144
     - 3
   * - app receive FIFO (rxparse)
     - 256 x 134
     - 6
   * - host receive FIFO (rxparse)
     - 128 x 147
     - 3

The descriptor holds the word offset (log2(SEND_BUFFER / 16) bits), length,
speculative flag, verdict index, due time, payload sum, dropped flag and
generation. The other queues are flops: the verdict table and its index
queue (32 entries each), the decision queue (32 x 28 bits), the payload queue
(4 x 128), the host read-ahead stage (3 x 144), the host frame queue (8
entries), the FIFO output queues and the connection table.

Assertions
----------

Every unit ends with concurrent assertions under ``ifndef SYNTHESIS``, on
its handshakes, queues, pointers and invariants. The top-level testbench
watches the ports only and reads the sequence fields through the connection
registers, so no internal signal is part of its contract. These assertions
hold the rules that the ports show least directly:

.. list-table::
   :header-rows: 1

   * - Unit
     - Assertion
     - Holds
   * - sched
     - ``one_unresolved_frame``
     - no grant of a connection with a wait flag set
   * - sched
     - ``good_frame_starts_at_snd_nxt``
     - the sequence captured at grant equals snd_nxt at a good frame end of
       the live generation
   * - sched
     - ``good_speculative_frame_passed``, ``frame_end_after_close_stale``,
       ``late_frame_aborted``
     - a speculative frame ends good only with a pass in the table unless a
       close pulse of its connection after its grant has freed the entry, an
       end after such a close is reported stale, and a late frame never ends
       good
   * - sched
     - ``window_holds_grant``
     - a granted message fits the window room
   * - sched
     - ``grant_only_when_live``
     - no grant for a connection that is closed or closing
   * - sched
     - ``retransmission_head_refreshed``
     - no retransmission grant from a head that a take has not yet refreshed
   * - sched
     - ``retransmission_complete_not_speculative``
     - a retransmission grant is complete, not speculative, not dropped and
       not empty
   * - sched
     - ``probe_one_below_snd_una``
     - a probe carries snd_una - 1 and no payload
   * - sched
     - ``killed_only_by_a_close``, ``grant_held_until_taken``
     - only the kill mark of a held grant changes, and only at a close
   * - sched
     - ``generation_state_cleared``, ``old_frame_end_ignored``
     - a close or OPEN clears the wait flags and room, and a frame end of an
       earlier generation changes none of them
   * - conn
     - ``sequence_order``
     - snd_nxt - snd_una <= snd_gnt - snd_una <= 16384
   * - conn
     - ``open_only_when_not_live``, ``drain_only_when_established``,
       ``abort_only_when_live``
     - each command reaches the table only in a state that allows it
   * - conn
     - ``opened_only_by_open``, ``drained_only_by_drain``,
       ``live_never_reopened``
     - the lifecycle moves only as the specification states
   * - conn
     - ``close_pulse_with_state_change``, ``state_change_with_close_pulse``
     - ``o_close`` pulses exactly when a live connection closes
   * - conn
     - ``timer_only_when_live``, ``one_tick_per_cycle``
     - a running timer belongs to a live connection and has ticks left, and
       one connection ticks per cycle
   * - conn
     - ``outstanding_data_timed``, ``ack_with_message_end_keeps_timer``
     - sent data not yet acknowledged always has a running timer, also after
       an ACK and a good message end in one cycle
   * - conn
     - ``drained_only_empty_without_pending``,
       ``drain_ends_at_first_quiet_tick``
     - a drain ends only in a tick with the buffer empty and no ACK pending,
       and in the first such tick without a segment or command
   * - conn
     - ``no_segment_applied_at_close``, ``receive_fields_kept_at_close``,
       ``delivery_only_when_applied``, ``delivered_counted_once``
     - no segment is applied to a connection that is closed or closes in the
       cycle, a close leaves rcv_nxt, snd_una and snd_wnd as they were, and
       delivery and RX_DELIVERED come only with an applied segment
   * - conn
     - ``tick_close_exact``, ``tick_close_covers_tick``,
       ``last_command_drain_of_live``
     - the close given out for a tick is exact where no ABORT or RST closes
       the connection, and the last command's DRAIN of a live connection
       means it is draining or being drained now
   * - conn
     - ``tick_retries_current``, ``tick_expiry_current``,
       ``tick_outstanding_current``, ``tick_of_time_base``
     - the tick state registered a cycle ahead equals the tick connection's
       own
   * - top
     - ``close_known_in_its_cycle``
     - every close pulse follows a ``close_now`` of the cycle before
   * - conn
     - ``go_back_only_with_data_outstanding``
     - a go-back starts only with the recover point away from snd_una
   * - conn
     - ``backoff_within_limit``, ``retries_within_limit``,
       ``fail_only_past_limit``
     - backoff and retries stay within their limits, and a failure comes
       only past RETRY_LIMIT
   * - txbuf
     - ``release_behind_send``
     - the release walk stays behind the send pointer
   * - txbuf
     - ``no_release_in_retransmission``
     - nothing is released while a retransmission of the connection may read
       the buffer
   * - txbuf
     - ``retransmit_behind_send``, ``cursor_from_release``
     - a shown retransmission head is a sent, complete, not void or dropped
       message below the limit, and the cursor never falls behind the
       release pointer
   * - txbuf
     - ``retransmit_take_of_shown``
     - a retransmission grant takes the head that was shown
   * - txbuf
     - ``close_count_sent``, ``accepted_within_ring``
     - a discard count is sent before the next close of its connection, and
       the accepted messages fit in the ring
   * - txbuf
     - ``read_never_meets_write``
     - no payload read meets the write to its word
   * - txin
     - ``close_drops_message``, ``held_entry_of_closed_connection_done``
     - a close drops the message in progress and ends the connection's
       verdict entries
   * - txframe
     - ``payload_sum_before_checksum``
     - stage C runs only with the payload sum in the slot
   * - txframe
     - ``killed_slot_stays_killed``, ``host_frame_never_killed``
     - a kill is never undone, and host frames are never killed
   * - txframe_host
     - ``discard_gives_words_back``, ``frame_within_buffer``
     - a frame over the buffer leaves no words behind when it ends, and no
       frame holds more than 128 words
   * - txframe_out
     - ``no_gap_inside_frame``, ``mark_only_on_last_beat``
     - the MAC stream rules
   * - txframe_out
     - ``kill_select_only_at_first_offer``, ``killed_frame_not_late``,
       ``killed_frame_reported_aborted``
     - a close at the first offer kills the frame, which is reported aborted
       and not late
   * - rxparse
     - ``app_writes_fit_room``, ``app_frames_bounded``
     - the admission rule keeps the app FIFO within 256 words and 32
       segments
   * - rxparse
     - ``short_segment_discarded``, ``oversize_segment_discarded``
     - a three-beat segment fails its checksum and stores nothing, and an
       oversize segment fails its checksum
   * - rxout
     - ``range_inside_segment``
     - a decided range ends inside its segment's stored bytes
   * - rxout
     - ``host_marks_only_on_last_beat``, ``host_cut_frame_without_fcs_mark``
     - the host receive marks appear on last beats only, and a cut frame
       never carries the FCS mark
   * - csr
     - ``counter_steps_by_its_count``, ``drain_discards_nothing``
     - each counter adds its step and saturates, and the end of a drain
       discards no message
