Albany-PTR interface specification
==================================

Albany-PTR is an inline pre-trade risk gate. Orders from the strategy arrive as
64-byte records on a 128-bit AXI4-Stream. Every order leaves the gate exactly 12
ready cycles after its first beat, either unchanged on the forward stream or as
a single reject beat on the reject stream. Execution reports from the session
layer arrive on a second input stream and update the open-order table and the
position ledger. Limits, reference prices and the kill switch are set through
an AXI4-Lite register port and a reference-price side port.

This document states what is seen at the ports and registers. It is the
authority for the reference model and the tests.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ACCOUNTS
     - 16
     - 4 to 64, power of two
     - accounts with limits, kill bits, buckets and ledger entries
   * - INSTRUMENTS
     - 1024
     - 256 to 4096, power of two
     - instruments with limits, reference prices and ledger entries
   * - OPEN_ORDERS
     - 4096
     - 512 to 8192, power of two
     - capacity of the open-order table (OPEN_ORDERS / 4 sets of 4 ways)

Everything runs on one clock, ``i_clk``, with one synchronous active-low reset,
``i_rst_n``. The design target is 360 MHz.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - i_clk
     - in
     - 1
     - clock
   * - i_rst_n
     - in
     - 1
     - synchronous reset, active low
   * - i_order_tvalid, o_order_tready, i_order_tdata, i_order_tlast
     - in/out/in/in
     - 1, 1, 128, 1
     - order stream from the strategy
   * - i_report_tvalid, o_report_tready, i_report_tdata, i_report_tlast
     - in/out/in/in
     - 1, 1, 128, 1
     - execution report stream from the session layer
   * - o_fwd_tvalid, i_fwd_tready, o_fwd_tdata, o_fwd_tlast
     - out/in/out/out
     - 1, 1, 128, 1
     - passed orders to the order-entry TCP engine
   * - o_rej_tvalid, i_rej_tready, o_rej_tdata, o_rej_tlast
     - out/in/out/out
     - 1, 1, 128, 1
     - reject records to the strategy
   * - i_refp_valid, o_refp_ready
     - in/out
     - 1, 1
     - reference-price side port handshake
   * - i_refp_instrument, i_refp_price, i_refp_price_valid, i_refp_halt
     - in
     - 16, 32, 1, 1
     - reference-price side port payload
   * - i_kill
     - in
     - 1
     - kill switch input, ORed with the CONTROL.KILL bit
   * - i_csr_awvalid, o_csr_awready, i_csr_awaddr
     - in/out/in
     - 1, 1, 12
     - AXI4-Lite write address
   * - i_csr_wvalid, o_csr_wready, i_csr_wdata, i_csr_wstrb
     - in/out/in/in
     - 1, 1, 32, 4
     - AXI4-Lite write data
   * - o_csr_bvalid, i_csr_bready, o_csr_bresp
     - out/in/out
     - 1, 1, 2
     - AXI4-Lite write response
   * - i_csr_arvalid, o_csr_arready, i_csr_araddr
     - in/out/in
     - 1, 1, 12
     - AXI4-Lite read address
   * - o_csr_rvalid, i_csr_rready, o_csr_rdata, o_csr_rresp
     - out/in/out/out
     - 1, 1, 32, 2
     - AXI4-Lite read data

The streams carry no tkeep, tid, tdest or tuser. Bytes are little-endian on the
bus (byte 0 of a record is ``tdata[7:0]`` of its first beat).

Records
-------

All multi-byte fields are little-endian. The tables give bit positions in
``tdata`` of the named beat.

Order record
~~~~~~~~~~~~

An order is 64 bytes in four beats, with tlast on beat 3. Every field the gate
checks sits in beat 0. Beats 1 to 3 are opaque and forwarded unchanged.

.. list-table:: Order beat 0
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 7:0
     - version
     - must be 0x01
   * - 15:8
     - length
     - record length in bytes, must be 64
   * - 23:16
     - side
     - 0 buy, 1 sell, anything else is rejected
   * - 31:24
     - account
     - must be below ACCOUNTS
   * - 47:32
     - instrument
     - must be below INSTRUMENTS
   * - 63:48
     - token
     - order token, unique among open orders
   * - 95:64
     - quantity
     - unsigned, must not be zero
   * - 127:96
     - price
     - signed, in ticks

Execution report record
~~~~~~~~~~~~~~~~~~~~~~~

A report is 32 bytes in two beats, with tlast on beat 1. Beat 1 is opaque.

.. list-table:: Report beat 0
   :header-rows: 1

   * - Bits
     - Field
     - Rule
   * - 7:0
     - version
     - must be 0x01
   * - 15:8
     - length
     - must be 32
   * - 23:16
     - type
     - 1 ack, 2 partial fill, 3 fill, 4 cancel, 5 reject
   * - 47:24
     - reserved
     - ignored
   * - 63:48
     - token
     - token of the order the report refers to
   * - 95:64
     - fill quantity
     - used by partial fill and fill, ignored otherwise
   * - 127:96
     - fill price
     - ignored by the gate

Reject record
~~~~~~~~~~~~~

A reject is a single beat with tlast set. It is beat 0 of the rejected order as
received, with bits 15:8 (the length byte) replaced by the reason code. This
holds for every rejected order, also when its first beat is all it had.

Timing model
------------

The gate is one pipeline with a single enable. Both output streams are driven
from one output register, which holds at most one beat, for one of the two
streams. A cycle is a *ready cycle* when that register is empty, or holds a
beat whose own stream has tready high. The tready of the other stream has no
effect. After initialisation, ``o_order_tready`` is high exactly in ready
cycles.

Latency
~~~~~~~

Let an order's first beat be accepted in ready cycle t, counting ready cycles
only. Its output beat (beat 0 on the forward stream, or the reject beat) is
presented with tvalid high in ready cycle t + 12 and is transferred in that
cycle. Pass and reject take the same number of ready cycles. A passed order's
beats leave in the same pattern of ready cycles in which they arrived, shifted
by 12. A rejected order's other beats are dropped and leave nothing.

Order framing
~~~~~~~~~~~~~

A well-framed order is four beats accepted in four consecutive ready cycles
with tlast on the fourth and only on the fourth. A beat is a first beat when
it is the first accepted after reset or after a beat with tlast. The framing
fails, and the order is rejected with FRAMING, when:

- tlast is set on beat 0, 1 or 2 (truncated);
- tlast is not set on beat 3 (over-long). Every beat after beat 3 up to and
  including the next tlast belongs to the same order and is dropped;
- tvalid is low in a ready cycle after the first beat and before the beat with
  tlast (gap). The beats that follow the gap, up to tlast, belong to the same
  order and are dropped.

The reject beat of a badly framed order leaves in the first beat's slot, 12
ready cycles after the first beat, like any other.

Report framing
~~~~~~~~~~~~~~

Reports may have gaps. A report is its beats from a first beat to the next
tlast. It is malformed when it does not have exactly two beats, or its version,
length or type is invalid. A malformed report is dropped and counted, and has
no other effect. A report is *accepted* in the cycle its tlast beat is
accepted.

``o_report_tready`` is high when initialisation is done and fewer than three
accepted well-formed reports wait for a slot at the start of the cycle. A report
that takes its slot in that cycle still counts. This bound is what
guarantees the report ordering rule below.

Commit sequence
~~~~~~~~~~~~~~~

All state that depends on earlier events (ledger, open-order table and rate
buckets) is changed by one in-order sequence of events. Every ready cycle is
one *slot* of this sequence, holding an order, a report or nothing. The order
of slots is the meaning of *earlier* everywhere in this document.

- An order whose first beat is accepted in ready cycle t takes the slot of
  ready cycle t + 3, if its framing, version, length, account, instrument,
  side and quantity are all valid. Other orders take no slot and change no
  state.
- A well-formed report is eligible from the cycle after it is accepted.
  Every slot not taken by an order goes to the oldest eligible report, if
  there is one.
- The event of slot s commits in ready cycle s + 4, the order's stage 7.

Two rules follow and are relied on by the tests:

- A report accepted in any cycle before the cycle in which an order's first
  beat is accepted commits before that order. A report accepted in the same
  cycle or later may commit before or after it, as the slot rule decides.
- Reports commit in acceptance order, each within a bounded number of ready
  cycles. Since well-formed orders take at most one slot in four and a report
  waits behind at most two others, a report takes a slot within 4 ready
  cycles of becoming eligible and commits within 8. A stream of short or malformed orders takes no slots.

Stages
~~~~~~

Stages count ready cycles after the first beat of an order.

.. list-table::
   :header-rows: 1

   * - Stage
     - What happens
   * - 0
     - first beat accepted, active limit bank sampled
   * - 1
     - limit and reference reads, unless the first beat carries tlast
   * - 3
     - beat 3 accepted, framing verdict, the order's slot in the sequence
   * - 4
     - open-order table read, rate window number and bucket state read
   * - 5
     - ledger read
   * - 7
     - commit: kill and account kill sampled, final verdict, all state updated
   * - 12
     - output beat transferred

What an order sees
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - State
     - An order sees
   * - instrument and account limits
     - the bank that is active in the cycle its first beat is accepted
   * - reference price, price-valid and halt
     - every write made in a cycle before its stage-1 ready cycle
   * - kill
     - CONTROL.KILL in its commit cycle, and i_kill in the cycle before it
   * - account kill
     - its ACCOUNT_KILL bit in its commit cycle
   * - ledger and open-order table
     - every event of an earlier slot
   * - buckets
     - every earlier order, and the window number of its stage-4 ready cycle
   * - GLOBAL_RATE
     - the value in its stage-4 ready cycle

Checks and reject reasons
-------------------------

An order passes only if every check passes. When several fail, the reject
record carries the lowest code. Every limit (collar band, maximum quantity,
maximum notional, long and short limits) is unsigned.

.. list-table::
   :header-rows: 1

   * - Code
     - Name
     - Rejected when
   * - 1
     - FRAMING
     - truncated, over-long or gapped (see Order framing)
   * - 2
     - VERSION
     - version is not 0x01
   * - 3
     - LENGTH
     - length is not 64
   * - 4
     - ACCOUNT
     - account is not below ACCOUNTS
   * - 5
     - INSTRUMENT
     - instrument is not below INSTRUMENTS
   * - 6
     - SIDE
     - side is neither 0 nor 1
   * - 7
     - ZERO_QUANTITY
     - quantity is zero
   * - 8
     - KILL
     - CONTROL.KILL or i_kill is active (see What an order sees)
   * - 9
     - ACCOUNT_KILL
     - the account's kill bit is set
   * - 10
     - HALT
     - the instrument's halt bit is set
   * - 11
     - NO_REFERENCE
     - the instrument has no valid reference price
   * - 12
     - COLLAR
     - abs(price - reference price) > collar band
   * - 13
     - MAX_QUANTITY
     - quantity > maximum quantity of the instrument
   * - 14
     - MAX_NOTIONAL
     - abs(price x quantity) > maximum notional of the account
   * - 15
     - DUPLICATE_TOKEN
     - the token is live in the open-order table
   * - 16
     - OOT_FULL
     - the token's set has no free way
   * - 17
     - LEDGER_SATURATED
     - the ledger entry of (account, instrument) is saturated
   * - 18
     - LONG_LIMIT
     - buy, and position + open buy + quantity > long limit
   * - 19
     - SHORT_LIMIT
     - sell, and open sell - position + quantity > short limit
   * - 20
     - ACCOUNT_RATE
     - the account's bucket holds no token
   * - 21
     - GLOBAL_RATE
     - the global bucket holds no token

Codes 1 to 7 are known by stage 3 and such orders take no slot. All arithmetic
in the checks is exact (no wrap). The collar difference is computed on 33 bits
and the notional is the exact signed 64-bit product of the 32-bit signed price
and the 32-bit unsigned quantity. The notional check uses two compares, product
> maximum and product < -maximum, so a large order at a negative price is
rejected like one at a positive price. A maximum notional of 2^63 or more never
rejects. Limits read as zero after initialisation, so every order is rejected
until software loads the tables.

State changes at commit
-----------------------

Only an order that passes changes state. It takes one token from its account
bucket and one from the global bucket, adds its quantity to the open buy or open
sell quantity of its ledger entry, and installs its token in the open-order
table.

Open-order table
~~~~~~~~~~~~~~~~

The table has OPEN_ORDERS / 4 sets of four ways. The set of a token is
``token mod (OPEN_ORDERS / 4)``. A set holds at most four live tokens, so the
full capacity is reached only when live tokens spread evenly over the sets. A
new order is installed in the lowest-numbered free way of its set with acked
clear, leaves equal to its quantity and filled zero. Each live entry also holds
the order's account, instrument and side.

Reports
~~~~~~~

A report for a token with no live entry is dropped and counted as unknown. A
report also counts as unknown, and is dropped, when the order that installed
its token took one of the four slots before the report's slot. Such a
report cannot arrive legitimately, because the order itself leaves the gate
five ready cycles after its commit.

For a known report, with f the fill quantity and l the leaves before it:

.. list-table::
   :header-rows: 1

   * - Report
     - Open-order entry
     - Ledger entry of the order
     - Counted as
   * - ack
     - acked set
     - no change
     - ack
   * - partial fill, f <= l
     - leaves - f, filled + f; closes if leaves reach 0
     - open - f, position +/- f
     - partial fill
   * - partial fill, f > l
     - closes
     - open - l, position +/- f
     - partial fill and overfill
   * - fill
     - closes
     - open - l, position +/- f
     - fill, and fill mismatch if f differs from l
   * - cancel, reject
     - closes
     - open - l
     - cancel or reject

"open" is the open buy or open sell quantity, by the order's side, and the
position moves by +f for a buy and -f for a sell. The position takes the full
reported fill, because the exchange's fill is real. For well-formed report
streams, leaves + filled equals the order quantity for every live token.

Ledger
~~~~~~

There is one entry per (account, instrument) with the signed filled position
and the unsigned open buy and open sell quantities, each 48 bits, and a
saturation flag. Every update saturates at the 48-bit range instead of
wrapping, and sets the flag when it does. Once the flag is set, every later
order on that entry is rejected with LEDGER_SATURATED, because the stored values
no longer bound the true exposure. The flag clears only by reset or by a
LEDGER_WRITE restore.

Rate limits
~~~~~~~~~~~

A free-running cycle counter (TIME) starts at zero in the first cycle after
reset and counts every cycle. A window counter divides it into windows of
WINDOW_LENGTH cycles: a within-window count c and a window number w both start
at zero, and in every cycle, if c + 1 >= WINDOW_LENGTH then c becomes 0 and w
increments, else c increments. A WINDOW_LENGTH of 0 acts as 1. The window
number is 48 bits wide, so it does not wrap in practice.

Each account has a token bucket with a level and the window number of its last
update, both zero after reset. An order at stage 4 reads the current window
number w and its bucket, and computes the refilled level
``min(depth, level + min(w - last, 65535) x refill)``, with depth and refill
from the account record that the order read at stage 1. At commit the order
fails ACCOUNT_RATE if the refilled level is zero. A passing order stores level
- 1 and window w. A rejected order changes nothing. The global bucket works the
same way on all passing orders, with depth and refill from GLOBAL_RATE, and
fails with GLOBAL_RATE.

Since windows are counted by number, a window that starts in a stalled cycle is
not lost. A rollover is decided by the window number in the order's stage-4
ready cycle alone.

Limit tables and commit
~~~~~~~~~~~~~~~~~~~~~~~

The instrument and account limit tables each have two banks, one active and one
shadow. Software writes records into the shadow bank with INST_WRITE and
ACCT_WRITE and then writes COMMIT, which makes the shadow bank active. Every
order reads all its limits from the bank that was active when its first beat
was accepted, so it sees all old limits or all new ones.

After a COMMIT the gate copies the new active bank into the new shadow bank in
the background, so software can edit the shadow incrementally. While the copy
runs, STATUS.COMMIT_BUSY is set and INST_WRITE, ACCT_WRITE and COMMIT are
refused with SLVERR. The copy reads one record in every cycle without a
stage-1 limit read of the active bank, and none while a stall holds at stage
1 an order that sampled the old bank. It always makes progress, because an
order whose first beat carries tlast issues no limit read. It takes at least
INSTRUMENTS cycles and, stalls aside, at most about 2 x INSTRUMENTS, a figure
that two-beat orders back to back reach.

Reference prices
~~~~~~~~~~~~~~~~

The reference table holds a price, a price-valid bit and a halt bit per
instrument. The side port and REF_WRITE both write whole entries. A side-port
transfer with an instrument at or above INSTRUMENTS is accepted and ignored.
In a cycle where a REF_WRITE is performed, ``o_refp_ready`` is low, and after
initialisation ``o_refp_ready`` is high in every other cycle.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - report and order on one ledger entry or one open-order set
     - decided by their slot order; a report accepted before the order's
       first beat goes first
   * - two events on one entry or set in back-to-back slots
     - each sees the effect of every earlier slot
   * - reference update and order on one instrument
     - the order sees a write accepted in a cycle before its stage-1 ready
       cycle, and not one accepted in that cycle or later
   * - COMMIT and an order in flight
     - the order uses the bank active when its first beat was accepted
   * - CSR table write and the pipeline
     - shadow writes never meet order reads; reference writes win over the
       side port for one cycle
   * - CSR debug read and the pipeline
     - the read takes a cycle in which the table's read port is free; the
       pipeline never waits
   * - kill and an order in flight
     - sampled at the order's commit stage, so kill raised at any time up to
       the cycle before commit rejects it
   * - window rollover and a commit
     - decided by the window number at the order's stage 4
   * - CSR write and CSR read on one register
     - the read returns the written value when the write's BVALID is first
       asserted in or before the read's sample cycle, and the old value
       otherwise

Registers
---------

All registers are 32 bits at 4-byte aligned offsets. The port selects the
register from address bits [11:2] and ignores bits [1:0] on reads and writes,
so a manager that puts the address of the first strobed byte on AWADDR (a byte
store to 0x00E, for example) reaches the register at 0x00C, and the strobes
alone choose the bytes. A read always returns the whole register.

A write to a read-write register changes only the bytes whose WSTRB bit is
set, and the other bytes keep their value. A write to a read-write register
with no WSTRB bit set answers OKAY and changes nothing. The write-only
registers are the commands, and a command must be written with all four WSTRB
bits set. Any other strobe pattern answers SLVERR and does nothing. A write
takes effect in the cycle in which BVALID is first asserted for it: register
fields hold the new value from that cycle, and commands are performed in that
cycle, so a table write is visible to reads from the next cycle and COMMIT
changes the bank for orders whose first beat is accepted from the next cycle.

The port takes one read at a time. A read whose AR handshake is in cycle t
has cycle t + 1 as its *sample cycle*: RDATA and RRESP are formed from the
register as it is in that cycle, and RVALID is asserted from cycle t + 2
until the R handshake. ARREADY is low from cycle t + 1 to the cycle of the R
handshake, so with RREADY held high the port answers one read every three
cycles. What a read returns is always the value in its sample cycle.

Unmapped addresses answer SLVERR, reads with zero data. A write to a read-only
register answers OKAY and has no effect whatever its strobes, and a read of a
write-only register returns zero with OKAY. In every register, bits outside
the fields in the table below are not stored and read as zero, and so do the
kill bits of accounts at or above ACCOUNTS. Range checks of commands look only
at the fields. The port never stalls a transfer because of traffic or a busy
table.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - [31:8] 0x505247, [7:4] major version, [3:2] minor version, [1:0] patch
       level; 0x50524711 for version 1.0.1
   * - 0x004
     - CONFIG
     - RO
     - [7:0] log2 ACCOUNTS, [15:8] log2 INSTRUMENTS, [23:16] log2 OPEN_ORDERS
   * - 0x008
     - STATUS
     - RO
     - [0] INIT_DONE, [1] COMMIT_BUSY, [2] ACTIVE_BANK, [3] KILL_ACTIVE (pin
       or bit), [4] SATURATION_SEEN; ACTIVE_BANK changes in the cycle after a
       COMMIT's BVALID
   * - 0x00C
     - CONTROL
     - RW
     - [0] KILL
   * - 0x010
     - ACCOUNT_KILL_LO
     - RW
     - kill bits of accounts 0 to 31
   * - 0x014
     - ACCOUNT_KILL_HI
     - RW
     - kill bits of accounts 32 to 63
   * - 0x018
     - WINDOW_LENGTH
     - RW
     - [31:0] window length in cycles, reset value 36000
   * - 0x01C
     - GLOBAL_RATE
     - RW
     - [15:0] depth, [31:16] refill per window
   * - 0x020
     - COMMIT
     - WO
     - a write with WSTRB 0xF swaps the limit banks
   * - 0x024
     - COUNTER_CLEAR
     - WO
     - a write with WSTRB 0xF clears every counter
   * - 0x030, 0x034
     - TIME_LO, TIME_HI
     - RO
     - cycle counter; a TIME_LO read latches bits [63:32] of the same sample
       for later TIME_HI reads
   * - 0x038, 0x03C
     - WINDOW_LO, WINDOW_HI
     - RO
     - window number [31:0] and [47:32]; a WINDOW_LO read latches bits
       [47:32] of the same sample for later WINDOW_HI reads
   * - 0x040 to 0x054
     - INST_DATA0 to 5
     - RW
     - staged instrument record: maximum quantity, collar band, long limit
       [31:0], long limit [47:32], short limit [31:0], short limit [47:32]
   * - 0x058
     - INST_WRITE
     - WO
     - [15:0] instrument; writes the staged record into the shadow bank
   * - 0x060 to 0x068
     - ACCT_DATA0 to 2
     - RW
     - staged account record: maximum notional [31:0], maximum notional
       [63:32], [15:0] bucket depth and [31:16] refill per window
   * - 0x06C
     - ACCT_WRITE
     - WO
     - [7:0] account; writes the staged record into the shadow bank
   * - 0x070
     - REF_PRICE
     - RW
     - [31:0] staged reference price (signed ticks)
   * - 0x074
     - REF_FLAGS
     - RW
     - [0] price valid, [1] halt
   * - 0x078
     - REF_WRITE
     - WO
     - [15:0] instrument; writes the staged reference entry
   * - 0x080
     - LEDGER_KEY
     - RW
     - [15:0] instrument, [23:16] account
   * - 0x084
     - LEDGER_READ
     - WO
     - a write with WSTRB 0xF starts a debug read of the entry at LEDGER_KEY
   * - 0x088
     - LEDGER_WRITE
     - WO
     - a write with WSTRB 0xF restores the entry at LEDGER_KEY from
       LEDGER_DATA
   * - 0x08C
     - DEBUG_STATUS
     - RO
     - [0] ledger read done, [1] open-order read done
   * - 0x090 to 0x0A4
     - LEDGER_DATA0 to 5
     - RW
     - position [31:0], [31] saturated and [15:0] position [47:32], open buy
       [31:0], open buy [47:32], open sell [31:0], open sell [47:32]
   * - 0x0B0
     - OOT_SET
     - RW
     - [31:0] set index
   * - 0x0B4
     - OOT_READ
     - WO
     - a write with WSTRB 0xF starts a debug read of the set at OOT_SET
   * - 0x100 to 0x13C
     - OOT_DATA
     - RO
     - four words per way, way 0 first: [31] valid, [30] acked, [29] sell,
       [23:16] account, [15:0] token; [15:0] instrument; leaves; filled
   * - 0x200
     - FORWARDED
     - RO
     - orders forwarded
   * - 0x204 to 0x254
     - REJECTED1 to 21
     - RO
     - orders rejected, one counter per reason code at 0x200 + 4 x code
   * - 0x284 to 0x294
     - REPORTS1 to 5
     - RO
     - well-formed reports committed, known or unknown, per type at 0x280 +
       4 x type
   * - 0x2A0
     - UNKNOWN_TOKEN
     - RO
     - reports dropped as unknown
   * - 0x2A4
     - OVERFILL
     - RO
     - partial fills larger than the leaves
   * - 0x2A8
     - FILL_MISMATCH
     - RO
     - fills whose quantity differs from the leaves
   * - 0x2AC
     - MALFORMED_REPORT
     - RO
     - malformed reports dropped

Commands and their refusals
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A command is judged on the state of the cycle before its BVALID is first
asserted. A command whose address and data handshakes both complete in or after
the first cycle in which STATUS.INIT_DONE reads one is therefore never refused
for initialisation. STATUS.COMMIT_BUSY is set from the cycle after the BVALID
of an accepted COMMIT until the copy ends. The port answers at most one write
every two cycles, so the command after a COMMIT always sees COMMIT_BUSY set.
Every command is also refused when its WSTRB is not 0xF, before any of the
conditions below are looked at.

.. list-table::
   :header-rows: 1

   * - Command
     - Answers SLVERR and does nothing when
   * - INST_WRITE
     - initialisation is not done, COMMIT_BUSY is set, or the index is not
       below INSTRUMENTS
   * - ACCT_WRITE
     - initialisation is not done, COMMIT_BUSY is set, or the index is not
       below ACCOUNTS
   * - COMMIT
     - initialisation is not done or COMMIT_BUSY is set
   * - REF_WRITE
     - initialisation is not done or the index is not below INSTRUMENTS
   * - LEDGER_READ, OOT_READ
     - initialisation is not done, the key or set is out of range, or a debug
       read of the same table is still running
   * - LEDGER_WRITE
     - initialisation is not done, CONTROL.KILL is clear, the key is out of
       range, a ledger debug read is still running, an order or report that
       took its slot before the cycle before BVALID commits in the cycle
       before BVALID or later, or an order that passed or a known partial
       fill, fill, cancel or reject committed in the cycle two before BVALID
   * - COUNTER_CLEAR
     - its WSTRB is not 0xF

Debug reads and restore
~~~~~~~~~~~~~~~~~~~~~~~

A debug read takes the table's read port in a cycle the pipeline leaves free,
then sets its DEBUG_STATUS bit and loads its data registers, both in the same
cycle, so a register read whose sample cycle is that cycle or later sees both.
Starting a read clears its bit from the BVALID cycle of its command. A read
takes its key or set from LEDGER_KEY or OOT_SET as they are in the cycle before
its BVALID, so a later write to those registers only affects the next read. It
completes within 16 cycles while the gate is out of reset.
Its data may lag the commit sequence by up to four slots, because it reads the
table without forwarding. A way that holds no live order reads as zero in every
field.

When a ledger debug read loads LEDGER_DATA in the cycle in which a write to
LEDGER_DATA takes effect, the strobed bytes of the written word take the
written value and every other byte takes the loaded value.

LEDGER_WRITE writes position, open buy, open sell and the saturation flag of one
entry. Every event whose slot is taken in the cycle before BVALID or later sees
the restored entry. It exists so that software can restore the positions that a reset
cleared before it releases the kill switch. The fills before a reset are real,
and the gate cannot bound exposure without them.

Counters
~~~~~~~~

Counters are 32 bits and saturate at 0xFFFFFFFF. An order is counted when its
output beat is transferred. A report is counted when it commits, or when it is
dropped as malformed. A malformed report is dropped, and counted, in the
cycle its tlast beat is accepted. A counter read includes the events of every cycle before
its sample cycle and none from the sample cycle on. COUNTER_CLEAR sets every
counter to zero. An event in the cycle before its BVALID is lost, and events
from the BVALID cycle on are counted. STATUS.SATURATION_SEEN is set when a commit saturates a ledger entry
and stays set until reset. A restore neither sets nor clears it.

Reset and initialisation
------------------------

The gate has one clock domain, so a reset resets the whole block. In every
cycle in which ``i_rst_n`` is low, every ready and valid output is low, so no
transfer happens on any port. Everything in flight is discarded. The register
port accepts transfers from the first cycle after reset.

After reset the gate clears every table entry, one entry per cycle in each
table, all tables in parallel. This takes max(INSTRUMENTS, ACCOUNTS x
INSTRUMENTS, OPEN_ORDERS / 4) cycles plus a few. Until it ends,
``o_order_tready``, ``o_report_tready`` and ``o_refp_ready`` stay low and
STATUS.INIT_DONE reads zero. The register port answers throughout, except that
table commands answer SLVERR. After initialisation both banks of both limit
tables are zero, no reference price is valid, the ledger and the open-order
table are empty, every bucket is empty with last window zero, and the active
bank is 0. CONTROL, ACCOUNT_KILL, GLOBAL_RATE, the staged limit and
reference records, LEDGER_KEY, LEDGER_DATA, OOT_SET, OOT_DATA, the TIME_HI
and WINDOW_HI latches, the counters and DEBUG_STATUS are zero, and
WINDOW_LENGTH is 36000.

When the gate is the verdict source of the order-entry TCP engine, the two
are reset together (see the Order-entry TCP engine interface specification,
Verdicts).

A reset clears positions that correspond to real fills. Software must keep
CONTROL.KILL set after a reset until it has restored the positions with
LEDGER_WRITE and reloaded the limits and prices.
