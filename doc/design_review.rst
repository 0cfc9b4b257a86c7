Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had not
written it and read only the requirements and the plan. Each worked concrete
cases through it: events that meet on one piece of state, full queues, errors
and resets in mid-operation, and the timing and memory budgets. A second review
of the plan added five cases later. Every case below was checked against the
plan, the plan was fixed where the case held, and the fix is in the interface
specification and the design notes.

The last column names the test or run that covers the case. Top-level tests are
``module.test`` in dv/tests, unit tests are in dv/unit, and runs are make
targets.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The pipeline enable made as the AND of both output treadys transfers a
       forward beat while only the reject stream is stalled, then transfers
       it again (a five-beat order). Gating tvalid instead breaks the stream
       protocol.
     - high
     - The enable is low only when the output register holds a beat whose own
       stream is not ready. The idle stream's tready has no effect.
     - test_random.random_mixed_traffic (independent random backpressure, idle
       stream held low for long stretches, beat counts and latency checked)
   * - A window tick in a stalled cycle drops a bucket refill.
     - high
     - Lazy refill from window numbers read at stage 4, no tick events.
     - test_stateful.rate_window_rollover
   * - Open-order rows are rewritten whole but forwarding compared tokens, so
       an install in one way is erased by a report for another token of the
       same set that commits one slot later from a stale row.
     - high
     - Forwarding by set index and whole row, newest first.
     - test_stateful.one_set_in_consecutive_slots, unit test_oot.back_to_back
   * - One-beat orders in every cycle took every commit slot and starved
       reports.
     - high
     - Orders that fail framing or a beat-0 check take no slot.
     - test_stateful.one_beat_orders_with_report_stream
   * - At ACCOUNTS 4, INSTRUMENTS 256, OPEN_ORDERS 8192 the open-order table
       is deeper than the ledger, so a sweep sized to the ledger leaves random
       rows.
     - high
     - Initialisation ends only when every table's sweep has ended.
     - the corner_a parameter set of dv/run.py, from random initial state
   * - A saturated position understates the true exposure and a breaching buy
       passes.
     - high
     - Per-entry saturation flag, and every later order on the entry is
       rejected with LEDGER_SATURATED.
     - test_stateful.ledger_saturation, unit test_ledger.saturation
   * - The report commit path in series (forwarded row, way select, fill
       against leaves, 48-bit update) is about 3.3 ns against 2.78 ns.
     - high
     - Every candidate update is computed in parallel with the compare and
       then selected.
     - make synth (commit stage paths in the timing report)
   * - The notional stage 1 formed as magnitude then 16x16 multiply leaves no
       margin.
     - high
     - Signed partial products in stage 1, compare by stage 5.
     - make synth (multiply stage paths)
   * - The unknown-report window was three slots but the open-order read misses
       four with registered writes, so a report four slots after its install
       read the ledger with a wrong key.
     - medium
     - The window equals the read's miss window (four slots) and is fixed in
       the specification.
     - test_stateful.report_distance_after_install, unit test_oot.random_mixed
   * - RAM outputs are not held while the read strobe is low, so a read
       followed by a stall hands X to the next stage.
     - medium
     - A hold register behind each read port, loaded when the cycle after the
       read is stalled.
     - test_corners.stalls_after_each_stage, with RAM models that drive X when
       not read
   * - At ACCOUNTS 64 the account table is a macro and a parallel refill of
       every bucket at each tick cannot read it.
     - medium
     - Lazy refill with the account record read per order at stage 1.
     - the corner_b parameter set of dv/run.py
   * - Table writes from the register port during the initialisation sweep
       are lost.
     - medium
     - Table commands and COMMIT answer SLVERR until initialisation is done.
     - test_registers.table_commands_at_init_end
   * - Four long-lived tokens in one set block every later token of that set,
       so sequential tokens do not always reach OPEN_ORDERS open orders.
     - medium
     - The capacity rule is stated as four live tokens per set.
     - test_stateful.full_set_and_token_cases

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A large order at a negative price has a signed notional far below the
       maximum and passes.
     - high
     - The check is on the absolute notional, as two compares against plus
       and minus the maximum.
     - test_review.negative_price_notional
   * - After an output stall the report queue holds many reports, and an order
       accepted later takes its slot before them, so it misses a fill that
       arrived long before it.
     - high
     - At most three reports wait for a slot, so every report accepted before
       an order's first beat commits before that order.
     - test_review.reports_during_long_stall,
       test_stateful.reports_during_stall_then_order
   * - A COMMIT held off while the copy runs could stall the register port and
       keep the kill bit out of reach, and one-beat orders in every cycle
       could stop the copy for ever.
     - high
     - Commands answer SLVERR at once while busy, and an order whose first
       beat carries tlast issues no limit read.
     - test_review.commit_busy_never_stalls
   * - A reset clears real positions and nothing can restore them.
     - high
     - LEDGER_WRITE restores an entry while CONTROL.KILL is set and no event is
       in flight; software keeps kill set until positions are restored.
     - test_review.restore_after_reset, unit test_ledger.restore
   * - Capturing RAM data in the cycle after every read overwrites a stalled
       event's data with the next event's.
     - high
     - A hold register for the stage where the data arrives; the next stage
       loads only on advance.
     - test_review.stall_between_read_and_use

Later findings
--------------

These cases came from reading the finished block against the requirements.
The fixes changed the register interface, the parameter handling and the
verification, and the specification was changed before the RTL.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A processor's byte store to CONTROL or to a staging register overwrote
       the other three bytes, because WSTRB was ignored.
     - high
     - Read-write registers change only the strobed bytes. A command written
       with a strobe other than 0xF answers SLVERR and has no effect. A read-only
       register ignores every strobe.
     - test_registers.byte_lanes_of_read_write_registers,
       test_registers.command_strobes_refused,
       test_registers.zero_and_read_only_strobes, strobed staging writes in
       test_random.random_mixed_traffic
   * - A ledger debug read that loads LEDGER_DATA in the cycle a strobed write
       to LEDGER_DATA takes effect had no defined result.
     - low
     - The strobed bytes take the written value and the others the loaded
       value, as stated in the interface specification.
     - test_registers.ledger_data_write_meets_the_load, prg_csr assertions
   * - A build with ACCOUNTS, INSTRUMENTS or OPEN_ORDERS outside its range or
       not a power of two elaborated silently and computed wrong index widths.
     - medium
     - prg_top stops elaboration with a message naming the parameter and its
       range. Simulation builds treat that message as an error.
     - ``make lint`` (lint-params, one bad value of each parameter in
       Verilator, slang and Yosys)
   * - Ledger and open-order state was compared with the model only at quiet
       points, so a wrong write that a later write repaired went unseen at the
       top level.
     - medium
     - A commit monitor compares every ledger and open-order write with the
       model's commit record, through the observation points in the design
       notes.
     - every top-level test (per-event compare counts in the test plan)
   * - The first mutant draw labelled rows control or data by a name
       heuristic, and the random traffic reached the forwarding, hold and
       refresh logic least.
     - low
     - Rows are labelled by reading each line, and a second draw of 30 is
       weighted to that logic.
     - ``make mutants`` (60 rows, 59 killed, one waived)
   * - The open-order proofs were bounded at depths 19 and 16, so a deeper
       ownership fault could be missed, and no proof covered ledger
       forwarding.
     - medium
     - Unbounded k-induction proofs of row forwarding by set, tag ownership
       and token tracking, and of ledger forwarding for one watched key.
     - ``make formal`` (prg_oot/prove, prg_ledger/prove and their wide
       variants)

Review of the register changes
------------------------------

The write-strobe, version and parameter changes were reviewed as a plan, from
the requirements and the interface specification alone, by a reviewer who had
not written them. The four cases below held and were fixed in the
specification, then in the RTL and the model.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A byte store to byte 2 of CONTROL arrives as AWADDR 0x00E with WSTRB
       0x4, which is how an AXI manager marks the first byte. The port
       answered SLVERR for an unaligned address, so only byte 0 of any
       register could be stored.
     - high
     - The register is selected by address bits [11:2], bits [1:0] are
       ignored on reads and writes, and the strobes alone choose the bytes.
     - test_registers.sub_word_stores,
       test_registers.sub_word_reads_return_the_word,
       test_registers.access_rules
   * - The stored width of the read-write registers was not given, so a
       byte store to WINDOW_LENGTH, a write of all ones to ACCOUNT_KILL_HI
       with 16 accounts, or a store to byte 3 of LEDGER_KEY had no defined
       result.
     - medium
     - Bits outside the fields, and kill bits of accounts at or above
       ACCOUNTS, are not stored and read as zero. Range checks look only at
       the fields. OOT_SET is a 32-bit field.
     - test_registers.stored_bits
   * - A store to LEDGER_KEY or OOT_SET while a debug read waits for the
       table's read port left open which entry the read returns.
     - medium
     - A debug read takes its key or set in the cycle before its BVALID, so
       a later store affects only the next read.
     - test_registers.debug_read_keeps_its_key
   * - The register table said "any write" for the commands, against the
       strobe rule.
     - low
     - The table says a write with WSTRB 0xF.
     - test_registers.command_strobes_refused

Order-entry TCP engine
----------------------

The engine's plan was reviewed in the same way before its RTL was written,
by one reviewer who read only the requirements and the plan. The protocol
models of the engine (see the order-entry protocol model notes) then found
four more cases before the connection table and the scheduler were written,
and three rules for events that meet in one cycle. Their runs with
retransmission and the connection lifecycle found four more, the last four
rows below. Top-level tests of the engine are ``module.test`` in dv/oe/tests,
its unit benches are in dv/oe_unit, and model runs are named as in ``make
model``.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Back-to-back 64-byte messages A and B on one connection: B is granted
       at A's tail, before A's good end advances snd_nxt, so both frames
       carry the same sequence number and the peer drops B. A pure ACK
       granted then carries a stale number too.
     - high
     - A granted pointer beside snd_nxt, advanced at the grant and used for
       the sequence numbers of new messages and pure ACKs and for the window
       check, and moved back on an abort. Later frames of a connection wait
       while its speculative frame is unresolved.
     - test_review.e1_back_to_back_one_connection; unit connsched
       back_to_back and rollback; pipeline_transmit
   * - A peer segment sets the pending ACK and the connection's next frame is
       a speculative order that is cancelled. Cleared at the grant, the ACK
       is never sent. Cleared at any frame end, a second segment accepted
       during the frame loses its ACK.
     - high
     - The pending ACK is cleared only at a good frame end whose carried
       acknowledgement equals rcv_nxt at that moment.
     - test_review.e2_cancelled_frames_with_peer_data; unit connsched
       pending_ack; pipeline_receive (fails with the clear at the grant or at
       any good end)
   * - The engine's ACK is lost and the peer retransmits bytes wholly before
       rcv_nxt. Nothing is delivered and nothing is sent, so the peer retries
       to its limit.
     - high
     - Every good non-RST segment that is wholly old or fails acceptability
       sets the pending ACK (RFC 9293, section 3.10.7.4), keepalives at
       rcv_nxt - 1 included.
     - test_review.e3_old_segments_answered,
       test_rxerrors.out_of_order_and_old, test_impair.engine_acks_lost;
       unit connsched receive_table
   * - One receive FIFO in frame order: an ARP frame waits at its head while
       the host stream is stalled, and exchange segments behind it are
       dropped for room.
     - medium
     - Frames are classified over beats 0 to 2 into separate app and host
       FIFOs. The ACK and window of a good segment dropped for room still
       reach the connection.
     - test_drops.host_stall_keeps_segments_flowing,
       test_drops.receive_room_drops; unit rxpath host_fifo_full
   * - The verdict passed through the verdict queue, the descriptor and the
       frame builder, so with the gate's 12-cycle verdict every speculative
       frame started in cycle 6 would end aborted.
     - medium
     - The verdict port is registered once and the abort mark is one
       multiplexer from that register, selected by the frame's verdict index.
       The deadline is VERDICT_LATENCY plus one, and the mark is latched at
       the first offer of the last beat.
     - test_review.e5_verdict_at_the_deadline,
       test_meets.verdict_meets_last_beat; unit txframe abort_mark, unit
       connsched late_cancel_stall
   * - A speculative message's verdict must stay bound to it through every
       later event, so that a stale verdict never applies to another
       message.
     - medium
     - Every speculative first beat takes the next verdict, also one whose
       message is dropped or whose connection closes, and descriptors,
       frame ends and verdict entries carry the connection's generation.
     - test_review.verdict_binding (dropped speculative messages),
       test_lifecycle.abort_in_flight,
       test_lifecycle.reopen_ignores_old_generation; messages_lifecycle,
       pipeline_lifecycle
   * - A window-only segment reordered ahead of an older one moves SND.WL1
       past it. The older segment's ACK then advances snd_una, its smaller
       window fails RFC 9293's update test, and the next message is sent past
       the peer's right edge.
     - high
     - The window is also taken from every segment whose ACK advances
       snd_una.
     - messages_receive (fails with the RFC test alone); unit connsched
       ack_window
   * - Verdict entries allocated by a counter: with one entry free but the
       counter's entry still held, a new speculative message takes the held
       entry, and a pass in time ends its frame aborted.
     - high
     - Entries are allocated from the free ones and the binding order is kept
       in a queue of entry indices.
     - pipeline_transmit (fails with the counter); test_drops.verdict_queue_full
   * - A speculative frame ends aborted and its connection is released at the
       last beat, before the rollback of snd_gnt is applied, so a pure ACK
       is granted with the aborted frame's sequence number.
     - high
     - A frame blocks its connection's grants until the cycle after its end
       has been applied.
     - pipeline_transmit (fails with the early release)
   * - A good frame end that would clear the pending ACK meets a segment that
       sets it in one cycle, and the clear wins, so the segment is never
       acknowledged.
     - high
     - The set wins over the clear.
     - pipeline_receive (fails with the clear winning); unit connsched
       pending_ack
   * - A go-back grants A's retransmission in the cycle in which the ACK
       covering A is applied. The send buffer then releases A before the
       frame has read its payload, and a message written into the freed
       space goes out under A's header and checksum.
     - high
     - A message is released only when snd_una has passed its end and no
       frame that is granted or on the MAC stream reads it.
     - pipeline_retransmit (fails with the release not waiting); unit txbuf
       release hold scenario; test_recovery.expiry_meets_covering_ack places
       the ACK around the resend, but no top-level test yet writes a message
       into the freed space
   * - B's frame ends good in the cycle in which the ACK of A is applied. The
       ACK compares with snd_nxt from before B's end, stops the timer, and B
       is lost and never resent.
     - high
     - The timer is decided on the fields after every event of the cycle,
       so it restarts when snd_una differs from snd_nxt after the frame end.
     - pipeline_retransmit (fails with the old compare); unit conn
       ack_meets_frame_end; no top-level test yet
   * - An ABORT comes in the cycle in which a speculative frame's last beat
       is first offered with its mark latched clear, while the MAC is not
       ready. The frame must end with the mark and the beat must not change,
       and both cannot hold.
     - medium
     - A close marks every frame whose last beat has not been offered by the
       end of the close cycle. A frame offered earlier keeps its latched
       mark and may end good, and its message counts as discarded.
     - pipeline_lifecycle (fails with either rule); unit txframe kills; no
       top-level test yet
   * - A peer data byte sets the pending ACK of a connection that holds no
       message, and DRAIN follows. The drain ends at once, the close clears
       the pending ACK, and the byte is never acknowledged.
     - medium
     - A drain ends only in a tick in which the send buffer is empty and the
       pending ACK is clear.
     - messages_drain (fails with the old rule); unit conn
       drain_waits_for_ack; no top-level test yet

Review of the owed ACK, the resend order and the host marks
-----------------------------------------------------------

The owed ACK, the host receive marks and the host transmit discard count were
added to the engine's specification and reviewed as a plan, by a reviewer who
read only the requirements, the plan and the changed specification, before
their RTL was merged. The exact resend-owed flag, which implements a rule that
already stood, was reviewed with them. The engine's closure tests and formal
harnesses then found the last three rows.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A host transmit frame of 129 beats fills the 128-beat buffer without
       its last beat. ``o_host_tx_tready`` goes low, the frame can never be
       sent, and the port hangs, so the discard rule and the ready rule
       cannot both hold as written.
     - high
     - The specification states that the ready stays high from the beat that
       makes a frame too long, its beats are dropped and its earlier beats
       freed. The RTL already did this.
     - test_host.transmit_discards; unit txframe host_frames
   * - Host transmit frames of 96 to 128 beats are sent, but the size table
       and the scheduling bound assume 95 beats (1,514 bytes), so the bound
       is short by up to 297 cycles.
     - medium
     - Host transmit frames over 95 beats are discarded and counted in
       TX_HOST_DISCARDS.
     - test_host.transmit_discards; test_drops.host_transmit; unit txframe
       host_frames
   * - A non-speculative message dropped for a gap ends with the abort mark
       after a speculative message of the same connection was granted behind
       it. Both end aborted while the ACK is pending, which breaks the
       claim that at most one aborted frame lies between a pending ACK and
       the frame that carries it.
     - medium
     - The claim now reads that the next frame granted after the aborted end
       carries the acknowledgement, and frames granted before are not held.
     - test_owed.cancelled_frames_with_peer_data and
       cancelled_frames_beside_other_traffic; the model checks every grant
       after an owed ACK in every test
   * - A new message waits behind an owed ACK or behind the retransmissions
       of its connection, so its wait is longer than the scheduling table's
       bound for one frame.
     - medium
     - The bound holds for the frame a connection presents, and a new message
       waits up to one bound for each frame ahead of it in its connection.
     - test_recovery.new_message_after_go_back,
       new_message_after_partly_acknowledged_go_back and
       new_message_after_go_back_with_duplicate_acks
   * - "A segment of the same cycle counts" needs the cycle in which a
       segment is applied, which the specification only bounds, so a test
       cannot tell whether a segment just before an aborted end makes the
       ACK owed.
     - low
     - A segment that ends within five cycles before the aborted end may or
       may not make the ACK owed, and either outcome is correct.
     - test_owed.cancelled_frames_with_peer_data places segments from 14
       cycles before to 4 after each aborted end; the model leaves the
       window undecided
   * - A host frame over 95 beats with the FCS mark is cut and gets the cut
       mark only, against the sentence that gives every marked frame bit 0.
       The counts of a marked frame dropped for room are not stated.
     - low
     - Bit 0 is given unless the frame is cut. A marked frame dropped for
       room counts in RX_BAD_FCS and RX_DROP_HOST_ROOM and sets IRQ_STATUS
       bits 2 and 3.
     - test_host.receive_marks; unit rxpath host_marks; the drop case only
       through the model's counters where a test drops such a frame
   * - An ABORT takes effect in the cycle of its BVALID, but the scheduler
       reads the table, which shows the close a cycle later. A message or
       pure ACK of the connection is granted in the close cycle, and a frame
       whose last beat is first offered then ends good.
     - high
     - The close of the current cycle (ABORT from the command registers, RST
       from the segment's registers) masks grants and marks such a frame,
       straight from flops. A close by failure is not in that mask (see the
       README's known issues).
     - test_closure.abort_at_each_message_beat; test_closure.abort_meets_segment
       (known issue for a segment applied in the close window)
   * - A one-cycle reset while a connection is established fires the
       assertion that pairs a state change with a close pulse, because the
       flop it compares against is not reset.
     - low
     - The flops that assertions compare against are reset with the table.
     - the Verilator run of the connection table's formal harness with
       one-cycle resets (a copy, not in CI); test_reset holds reset longer
   * - A timer expiry with nothing outstanding meets a good message frame end
       of the same connection. The specification gives both "stopped" and
       "started".
     - low
     - The frame end wins and the timer is started, as the RTL does.
     - no test reaches it; its branch is listed as not taken in the engine's
       coverage
