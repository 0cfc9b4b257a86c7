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
established connections and the send buffer's room.

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - State it owns
   * - prg_oe_txin
     - message framing and first-beat checks, due time, payload sum, verdict
       port and verdict table
     - verdict table and its order queue
   * - prg_oe_txbuf
     - send buffer, descriptor rings, head register per connection, payload
       reads, release on acknowledgement, room
     - payload, descriptor and length RAMs, ring pointers
   * - prg_oe_sched
     - eligibility, arbitration, grant register, head discards, rollback,
       unresolved-frame tracking, window room
     - grant register, per-connection wait flags
   * - prg_oe_txframe, with prg_oe_txframe_csum, _host and _out
     - two frame slots, header beats and checksums, payload realignment, host
       transmit buffer, MAC output register, abort mark, frame-end report
     - slots, payload queue, host transmit RAM, output and mark registers
   * - prg_oe_rxparse, with two prg_oe_rxfifo
     - input register, classification, checksums, four-tuple match, app and
       host FIFO writes, segment summary
     - both receive FIFOs, segment count
   * - prg_oe_rxout
     - decision queue, range delivery with trim, both output streams
     - decision queue, output FIFOs
   * - prg_oe_conn
     - connection table, ACK and window processing, delivery decisions
     - the sequence fields, pending ACK
   * - prg_oe_csr
     - AXI4-Lite registers, time base, setup fields, OPEN, counters,
       interrupt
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
``o_verdict_ready`` is high while that queue is not empty.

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
discarded, or when a frame of it ends good or ends as a dropped message.
``o_msg_tready`` is low outside a message while all 32 entries are held.

prg_oe_txframe_out decides the mark in the cycle the last beat is first
valid. When the builder loads the last beat of a speculative frame it also
loads ``mark_select_r``, the one-hot of the frame's verdict index. The mark
is then ``mark_forced_r`` OR the AND-OR of that one-hot with the table's
not-pass vector, one level of logic from the table registers. While the MAC
stalls, the mark is copied into ``mark_forced_r`` and the select is cleared,
so the mark holds whatever the table does. A frame is reported late when its
entry was still waiting at that first offer. A message dropped after its
grant forces the mark.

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
and discarded up to tlast. Committed words are read ahead into a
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

A head whose frame was aborted for a late verdict is offered again only after
a pass (``retry_held``), because a second speculative frame would most likely
be late too. A cancel discards it.

Arbitration and discards
~~~~~~~~~~~~~~~~~~~~~~~~

A connection requests a message frame when it is established, not held, its
head is valid and due, not cancelled or dropped, and the window room holds
it. Otherwise it requests a pure ACK when its pending ACK is set. The window
room is snd_una + snd_wnd - snd_gnt, registered from the view, so the check
in the arbitration cycle is one small compare. Connections are served round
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
because acknowledged bytes never pass the good frame ends.

``o_room`` is high when at most SEND_BUFFER / 16 - 16 words are used and
fewer than 64 messages are held. An OPEN empties the rings and increments the
connection's 2-bit generation, which descriptors and frame ends carry.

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
       against each established connection (class and admission
       registered)
   * - 3
     - window field, payload bytes 0 to 9

Four-tuples are kept distinct by software. Should two connections match, the
lower index wins.

The checksums are kept as residue pairs modulo 2^16 - 1 in carry-save form,
so no carry propagates and the final zero test (0 + 0, x + ~x or all ones
twice) needs no adder. The IP sum is closed at beat 2. The TCP sum takes the
pseudo-header from beats 1 and 2 and covers only the bytes inside the IP
total length, so padding is ignored. A frame that ends before its total
length is marked truncated and fails its checksum.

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
- Host FIFO, 128 words of data, tkeep and last. A frame is written from
  its first beat if at most 33 words are used then. A frame that is not a
  segment is committed at beat 2 and then beat by beat, so the host stream
  starts before the frame ends. A segment's three beats are rewound in the
  cycle after beat 2. A frame is cut after 95 words.

The two FIFOs are independent, so a stalled host stream does not hold up
segments.

Summary, decision and output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At the last beat of a segment the summary (connection, sequence,
acknowledgement, window, flags, payload length, checksum and FCS results,
stored flag) is registered and goes to prg_oe_conn. prg_oe_conn applies it
in one cycle and registers a decision (deliver, connection, bytes to skip,
bytes to deliver) for each stored segment, in frame order.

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
writer. The segment step reads the selected connection's fields as they
stood before the cycle and forms all differences in parallel, so each rule of
the specification's "Receive" section is a sign or zero test.

.. list-table::
   :header-rows: 1

   * - Field
     - Written by
   * - state, generation
     - OPEN (generation + 1)
   * - snd_una
     - a segment whose ACK advances it
   * - snd_gnt
     - grant event, rollback, aborted message frame end, in one add
   * - snd_nxt
     - good message frame end
   * - rcv_nxt
     - a delivered segment (SEG.SEQ + P)
   * - snd_wnd, snd_wl1, snd_wl2
     - a segment that updates the window
   * - pending ACK
     - set by a segment that must be answered, cleared by a good frame end
       that carried the current rcv_nxt (a set wins over a clear)
   * - scale
     - OPEN

OPEN loads all fields from the setup registers. A release of SEG.ACK -
snd_una bytes goes to the send buffer one cycle after the advance.

Registers
---------

prg_oe_csr performs a write when its address and data are both held, and
answers in the next cycle. The OPEN pulse is in the BVALID cycle, and a
register (``opening_r``) marks the connection as open until the view shows
it, so a second OPEN or a setup write is refused in between. The 28
counters saturate. The 16-bit TIME counter is also the time base of the due
times.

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
     - 128 x 145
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
     - the sequence captured at grant equals snd_nxt at a good frame end
   * - sched
     - ``good_speculative_frame_passed``
     - a speculative frame ends good only with a pass in the table
   * - sched
     - ``window_holds_grant``
     - a granted message fits the window room
   * - conn
     - ``sequence_order``
     - snd_nxt - snd_una <= snd_gnt - snd_una <= 16384
   * - txbuf
     - ``release_behind_send``
     - the release walk stays behind the send pointer
   * - txframe
     - ``payload_sum_before_checksum``
     - stage C runs only with the payload sum in the slot
   * - txframe_out
     - ``no_gap_inside_frame``, ``mark_only_on_last_beat``
     - the MAC stream rules
   * - rxparse
     - ``app_writes_fit_room``, ``app_frames_bounded``
     - the admission rule keeps the app FIFO within 256 words and 32
       segments
   * - rxout
     - ``range_inside_segment``
     - a decided range ends inside its segment's stored bytes

Not in this version
-------------------

The specification's "Not in this version" section lists what comes next, and
none of it is built: retransmission (fast retransmit and go-back on a timer
with backoff), zero-window probes, the connection lifecycle (drain, abort,
peer reset, failure, reopen), RST, SYN and FIN handling, the receive error
outcomes, and their counters and interrupts. A connection whose frame is lost
is not recovered, and a connection stays established until reset.

Some hooks are in place. The package names the retransmission and probe
frame kinds and the draining, reset and failed states, and the frame builder
already treats a retransmission like a message frame. Descriptors and frame
ends carry the connection's generation, and the send buffer and connection
table ignore a frame end of an older generation.
