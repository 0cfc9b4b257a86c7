Albany-PTR design notes
=======================

These notes describe how the gate is built. What is seen at the ports is in
the interface specification. Names of units, signals and stages here match
the RTL.

Pipeline
--------

The gate is one stall-all pipeline with a single enable, ``advance``, made in
prg_egress from the output register and the two output treadys. A ready cycle
is a cycle with ``advance`` high. Every pipeline register, every order-path
RAM read strobe and every commit changes only in ready cycles. The
initialisation sweep, the time base, the register port and the write side of
the report queue do not depend on ``advance``.

A beat accepted in ready cycle t is in the *stage k register* during ready
cycle t + k. "At stage k" means in that cycle. Stage registers load on every
advance, whatever they carry, so all units stay aligned without their own
valid bits. A value is only meaningful where the notes say so (for example
fields of a first beat).

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - prg_ingress
     - order framing, beat-0 checks, first-beat pipeline to stage 4, report
       framing and queue, slot merge and the event pipeline (stages 4 to 7)
   * - prg_ref
     - instrument and account limit banks, commit and shadow refresh,
       reference table and side port
   * - prg_check
     - collar, maximum quantity, notional, halt, reference validity, kill,
       final verdict and reason
   * - prg_oot
     - open-order table, row forwarding, duplicate and full checks, report
       matching
   * - prg_ledger
     - position ledger, entry forwarding, exposure checks
   * - prg_rate
     - time base, window counter, account and global buckets
   * - prg_egress
     - delay line, output register, advance, reject record, output events
   * - prg_csr
     - AXI4-Lite registers, commands, counters, debug reads
   * - prg_ram_1rw, prg_ram_1r1w, prg_fifo
     - RAM wrappers and a small FIFO

Inter-unit signals
------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - Meaning
   * - s0_beat
     - ingress
     - the order beat accepted in this cycle (valid, first, last, data);
       combinational from the port
   * - s1_lookup
     - ingress
     - the beat at stage 1 is a first beat without tlast; prg_ref reads its
       tables when this and advance are high
   * - s1_order
     - ingress
     - beat-0 fields of the beat at stage 1
   * - s2_inst_limit, s2_acct_limit, s2_reference
     - ref
     - table data of the beat at stage 2, valid for as long as it stays there
       if it did a lookup
   * - s4_first, s4_reason
     - ingress
     - the beat at stage 4 is a first beat, and its framing or beat-0 reason
       (NONE when well-formed)
   * - event_s4 to event_s7
     - ingress
     - the event of the slot at each stage of the commit sequence
   * - s5_report_key
     - oot
     - for a report at stage 5, account, instrument and side of the way whose
       tag matches in the row read at stage 4
   * - s7_long_room, s7_short_room
     - check
     - long limit minus quantity and short limit minus quantity of the order at
       stage 7, signed, 50 bits
   * - s7_duplicate, s7_full, s7_saturated, s7_long_fail, s7_short_fail,
       s7_account_empty, s7_global_empty
     - oot, ledger, rate
     - failures of the order event at stage 7, low for anything else
   * - s7_pass, s7_reason
     - check
     - final verdict and reason of the first beat at stage 7
   * - s7_report_hit, s7_report_leaves
     - oot
     - the report at stage 7 is known, and the leaves of its entry before it
   * - out_valid, out_pass, out_reason
     - egress
     - an order's output beat was transferred in this cycle

The slot rule
-------------

prg_ingress loads ``event_s4`` on every advance. When the beat moving from
stage 3 to stage 4 is a first beat with valid framing and no beat-0 failure,
the event is that order. Otherwise the head of the report queue is popped into
it, if the queue is not empty. Framing at stage 3 is decided from the
first/last/valid marks of the beats at stages 1 to 3 and the beat being
accepted at the port.

The report queue holds three reports, and the report tready is low while it
is full. Three slots lie between the cycle in which an order's first beat is
accepted and the order's own slot, so every report accepted before that cycle
takes one of them.

Commit stage
------------

State is read before commit and written through a registered write port, so
the commit stage forwards the results of the slots whose writes the read
missed, newest first.

.. list-table::
   :header-rows: 1

   * - Table
     - Read at stage
     - Forwarded slots
     - Forwarded by
   * - open-order table
     - 4
     - 4
     - set index, whole row
   * - ledger
     - 5
     - 3
     - (account, instrument)
   * - buckets
     - 4 (flops)
     - none
     - orders are four slots apart

The open-order table forwards whole rows, because every commit rewrites the
whole row; a token compare alone would write back a stale row and erase
another order's way. Each forwarded row carries a mark per way that was
installed in that slot, which is how a report inside the install window is
found and dropped.

Every RAM read is issued in a ready cycle and its data appears in the next
cycle. The reading unit keeps a hold register that captures the data when
that next cycle is not a ready cycle, and feeds the next stage from the RAM
output or from the hold register. The next stage register loads only on
advance, so a stall after a read never hands one event's data to another.

The order path at commit compares the forwarded exposure with the limit minus
quantity prepared at stage 2, with the updated entry computed in parallel and
selected by the final verdict. The report path computes every candidate update
(open minus fill, open minus leaves, each saturated) in parallel with the fill
against leaves compare, and then selects.

Observation points
------------------

The top-level testbench watches the commit sequence through the signals below
and through nothing else inside the gate. They are kept public in simulation
by name, so they are part of the design's contract with the testbench and keep
their names and meaning.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``prg_top.advance``
     - high in a ready cycle
   * - ``prg_top.event_s7``
     - the slot at commit (``event_t``); kind NONE is an empty slot
   * - ``prg_top.u_ledger.write_valid_r``
     - the commit of the previous cycle writes the ledger in this cycle
   * - ``prg_top.u_ledger.u_table.i_write_address``
     - ledger index, account in the high bits and instrument in the low bits,
       log2 ACCOUNTS + log2 INSTRUMENTS bits
   * - ``prg_top.u_ledger.u_table.i_wdata``
     - the new ledger entry (``ledger_entry_t``)
   * - ``prg_top.u_oot.write_r``
     - the commit of the previous cycle writes the open-order table in this
       cycle
   * - ``prg_top.u_oot.u_table.i_write_address``
     - set index
   * - ``prg_top.u_oot.u_table.i_wdata``
     - the new row, four ways with way 0 in the low bits
   * - ``prg_top.u_rate.account_bucket_r``
     - the account buckets, one ``bucket_t`` per account, indexed by account
   * - ``prg_top.u_rate.global_bucket_r``
     - the global bucket (``bucket_t``)

A slot commits in a cycle in which ``advance`` is high and ``event_s7`` holds
an order or a report. Both tables write a commit in the next clock cycle,
whether or not that cycle is a ready cycle. The ledger is written by a
passing order and by a known partial fill, fill, cancel or reject. The
open-order table is written by a passing order and by every known report, an
ack of a way that is already acked included, even where the row is unchanged.
A rejected order and an unknown report write neither table. The write flags are low while
an initialisation sweep or a restore writes the table, so the RAM ports carry
a commit exactly when the flag is high.

The buckets are registers, so they are observed directly rather than at a
write port. A ``bucket_t`` (declared in prg_rate) holds the level (16 bits)
above the last window (48 bits). A passing order that commits in cycle c
writes its account's bucket and the global bucket at the edge that ends c,
whether or not the next cycle is a ready cycle. Nothing else writes them
except reset, which clears both to zero.

Each open-order way is packed, from the most significant bit, as valid (1),
acked (1), sell (1), tag (16 - log2(OPEN_ORDERS / 4)), account
(log2 ACCOUNTS), instrument (log2 INSTRUMENTS), leaves (32) and filled (32).
The tag is the token without its set bits, so a way's token is tag x
(OPEN_ORDERS / 4) + set. Fields of a way whose valid bit is clear are
meaningless.

Notional and collar
-------------------

The notional is formed from signed partial products of the 32-bit signed price
and the 32-bit unsigned quantity in stage 1, summed in stages 2 and 3, and
compared with plus and minus the account's maximum by stage 5. No magnitude is
formed before a multiply. The collar difference is formed in stage 2 and
compared with plus and minus the band in stage 3.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Entries x bits at default
     - Wrapper
   * - ledger
     - 16384 x 145
     - prg_ram_1r1w
   * - open-order table
     - 1024 x 4 ways
     - prg_ram_1r1w
   * - instrument limits, two banks
     - 2 x 1024 x 160
     - prg_ram_1rw each
   * - account limits, two banks
     - 2 x 16 x 96
     - prg_ram_1rw each
   * - reference table
     - 1024 x 34
     - prg_ram_1r1w
   * - report queue
     - 3 entries
     - prg_fifo (flops)

The simulation models of the wrappers drive X on the read data in every cycle
that does not follow a read, and on a read that meets a write to the same
address, so a design that relies on held or bypassed RAM data fails in
simulation.

With PRG_ASAP7_MACROS defined, arrays of more than 4,096 bits map to the PDK's
macros and smaller ones stay in flops. A one-port array uses fakeram7_64x21
tiles up to 64 words and fakeram7_256x32 tiles above. A two-port array uses
fakeregfile_32x46, _64x64 or _128x64 tiles by depth. Depth tiles are selected
by the high address bits and width tiles sit side by side. The read mux is an
AND-OR tree (prg_ram_read_select) in which every row of tiles has its own
select flop, loaded with the decoded row on each read, and rows are gathered
in groups of eight neighbours before the groups are combined. A single
registered row number would drive the select of every tile output across the
array, and at the default size placement could not buffer that net within the
cycle. At the default size this gives 384 register-file
tiles for the ledger, 48 for the open-order table, 8 for the reference table
and 40 one-port tiles for the instrument limit banks. The platform's own
Verilog models of these macros cannot be used, so rtl/asap7 holds our models
with the same pins as the LEF views and the same X rules as the wrappers.

The limit-bank refresh after a COMMIT registers each word between its read
from the active bank and its write into the shadow bank, two cycles after the
read. A direct path from one bank's macro outputs to the other's write data
failed hold in the small layout and setup at the default size.

The ledger's 384 tiles and its 128-to-1 read mux are large, and every read
address bit drives 384 macro pins. Synthesis needs buffer trees there before
timing means anything.
