Albany-PTR verification plan
============================

The gate is verified in simulation against one transaction-level reference
model. The model and the tests are written from the interface specification
and never from the RTL, so expected values come from the model or from an
independent recomputation in the testbench. Verilator runs the RTL with its
assertions enabled and cocotb drives it, with cocotbext-axi for the three
streams and the AXI4-Lite port. The two hardest units, the open-order table and
the ledger, also have testbenches of their own with their own models.

Checks and where they live
--------------------------

Reference model
~~~~~~~~~~~~~~~

The model (dv/model/gate.py) is stepped once per clock cycle with what the port
monitor sampled after the edge. It keeps the commit sequence, the tables, the
buckets and the registers, and it plans the output beat of each order for its
ready cycle t + 12. It makes these checks in all tests:

- A ready cycle transfers exactly the planned beat on the planned stream and
  nothing else, so latency, output order, forwarded bytes and reject records
  are checked beat by beat.
- ``o_order_tready`` is high exactly in ready cycles, ``o_report_tready``
  follows the three-report rule, and a stalled output holds tvalid, tdata and
  tlast.
- Ready and valid outputs are low while ``i_rst_n`` is low, and
  initialisation takes max(INSTRUMENTS, ACCOUNTS x INSTRUMENTS, OPEN_ORDERS / 4)
  cycles plus at most 64.
- Register write responses and register read values and responses match the
  model, with a set of allowed values where the specification leaves a choice (for
  example a debug read that lags the commit sequence). The model takes each
  read's value in the cycle after its AR handshake, and checks that RVALID
  rises two cycles after the handshake and that no read is accepted while one
  is in progress.
- The open quantity of a ledger entry equals the leaves of its live tokens, and
  its position equals the sum of the reported fills, unless the entry was
  restored or saturated.
- A passing order is checked again against exposure recomputed from live
  leaves and reported fills instead of the ledger fields.
- Leaves plus filled equals the order quantity for each live token.

The model has self-tests of cases worked by hand from the specification
(dv/model/test_gate.py). dv/run.py runs them before the simulations.

Scoreboard and environment
~~~~~~~~~~~~~~~~~~~~~~~~~~

dv/tb/env.py wires the drivers, samples the ports for the model and compares at
the end of a test the frames collected by both output sinks with the orders the
model forwarded and rejected. It also reads state back through the register
port at quiet points. ``check_ledger`` and ``check_oot_set`` compare a ledger
entry or an open-order set with the model, and ``check_counters`` compares all
counters. A read-back open-order way must also have leaves plus filled equal to
its quantity. Pause generators can hold the tready of either output stream
low, and BREADY and RREADY of the register port too. The monitor counts the
cycles in which a write or read response waited.

The cycle counter behind TIME_LO and TIME_HI would need 2^32 cycles to carry
into its upper half, so dv/tb/observe.vlt also makes the counter in prg_rate
writable. test_registers.time_read_across_carry loads it a few cycles short of
the carry and gives the model the same value. No other test writes into the
design.

Per-event commit compare
~~~~~~~~~~~~~~~~~~~~~~~~

A quiet-point read misses a wrong entry that a later event overwrites, so every
top-level test also compares each commit with the model as it happens.
dv/tb/commits.py watches the signals listed under Observation points in the
design notes, and dv/tb/observe.vlt keeps them readable in the Verilator
build. The configuration names modules, so the write ports of the reference
table are readable too. Right after the model applies a slot's commit it passes
a commit record to its commit hooks. The record holds the kind, ledger key,
set, reason, and the ledger entry and open-order row that the commit writes.
For a passing order it also holds the level and last window that the order
writes to its account bucket and to the global bucket. The bucket compare is
kept in dv/tb/buckets.py and driven by the commit monitor.

In every cycle out of reset the monitor checks the following:

- When ``advance`` is high and ``event_s7`` holds an order or a report, the
  model committed the same event in that cycle (kind and token, and also
  account, instrument, side and quantity for an order, type for a report and
  quantity for a fill). A commit on one side only is an error.
- In the next clock cycle the ledger write flag is high exactly when the record
  holds a ledger entry, and then the index and the whole entry equal the
  model's. The open-order write flag is high exactly when the record holds a
  row, and then the set index and all four ways equal the model's, decoded with
  the way packing of the design notes. Only the valid bit of a free way is
  compared.
- A write flag that is high with no commit in the cycle before is an error.
- For a passing order, its account bucket and the global bucket still hold
  the model's values from before the order in the commit cycle.
- In the next clock cycle every account bucket and the global bucket equal
  the model's, level and last window, after every commit. The buckets have no
  write flag, so this whole-state compare is what finds a write to another
  account or a write with no passing order behind it.

Which tables a commit writes follows the state-change table of the interface
specification. A passing order and a known partial fill, fill, cancel or reject
write both tables, a known ack writes only its row, and a rejected order or an
unknown report writes nothing. A repeated ack therefore rewrites an unchanged
row. Only a passing order writes the buckets.

Cycles in reset are not compared, and a commit whose write cycle falls in
reset is counted as discarded. Reset returns the expected buckets to zero.

A bucket write after the last commit of a test would escape these compares,
so every top-level test also compares all account buckets and the global
bucket with the model when it finishes. The model's bucket state after its
last sampled cycle is the expected value, with no refill applied, because the
registers hold the level and window of the last write and change only at a
passing commit or reset. If that cycle committed a passing order, the test
can end on either side of the edge that writes it, so the state from before
that commit is also accepted for all buckets together. A test that ends in
reset fails, because its buckets cannot be compared.

Each test logs at its end the number of ledger, open-order and bucket
compares, the writes among them, the bucket writes that fell in a stalled
cycle, the discarded commits and the end compares, with how many of them
found the gate drained. A test fails when the model committed events
and the monitor made no compare, or when a commit is neither compared nor
discarded. A gate-level run (PRG_GATE_LEVEL=1) has no internal signals, so the
monitor is not started there and the environment logs one line saying that the
compare is off.

In the CI run recorded in the README, dv/run.py passed all 80 test runs over
the six parameter sets. The model committed 79,984 events, and 79,980 of them
were compared. The other 4 had their write cycle in a reset of test_reset (2 on
small and 2 on corner_a) and were discarded. The table gives the compares on
the small and default sets, summed over each module's tests, and the sum of
the four other sets. Each compared commit is one ledger, one open-order and one
bucket compare, so the compare counts are equal. The ledger and open-order
write columns count the compares in which a write was expected and seen, and
the bucket column counts the passing orders. On small and default 1,136 bucket
writes fell in a cycle that was not a ready cycle, and on the other sets 441.
test_corners, test_stateful and test_reset have no run on the default set.

The same run made 80 bucket compares at test end, one per test. Every one
found the gate drained and no bucket write in the last cycle.

.. list-table::
   :header-rows: 1

   * - Module
     - Set
     - Commits compared
     - Ledger writes
     - Open-order writes
     - Bucket writes
   * - test_corners
     - small
     - 524
     - 319
     - 347
     - 186
   * - test_random
     - default
     - 11988
     - 5004
     - 5712
     - 1974
   * - test_random
     - small
     - 12041
     - 5281
     - 6064
     - 2110
   * - test_registers
     - default
     - 17628
     - 1316
     - 1378
     - 1078
   * - test_registers
     - small
     - 17052
     - 742
     - 805
     - 505
   * - test_reset
     - small
     - 196
     - 98
     - 103
     - 77
   * - test_review
     - default
     - 112
     - 57
     - 81
     - 23
   * - test_review
     - small
     - 112
     - 57
     - 81
     - 23
   * - test_smoke
     - default
     - 14
     - 6
     - 7
     - 4
   * - test_smoke
     - small
     - 14
     - 6
     - 7
     - 4
   * - test_stateful
     - small
     - 930
     - 186
     - 203
     - 109
   * - test_throughput
     - default
     - 3002
     - 2655
     - 2997
     - 1500
   * - test_throughput
     - small
     - 3002
     - 2257
     - 2573
     - 1076
   * - all modules
     - corner_a, corner_b, mid and max
     - 13365
     - 6828
     - 7710
     - 3328

Assertions
~~~~~~~~~~

Each RTL unit ends with concurrent assertions under ``ifndef SYNTHESIS``. They
cover the stream and AXI4-Lite handshakes, the report queue and the FIFO, the
four-slot spacing of orders in the commit sequence, RAM port use and the hold
registers, tag uniqueness and installs in the open-order rows, debug reads and
command pulses, the initialisation sweep, and the agreement of verdict and
reason. All simulations are built with ``--assert``, so a failing assertion
stops the simulation and fails its test. The RTL has no SVA cover properties.

Unit testbenches
~~~~~~~~~~~~~~~~

dv/unit holds testbenches for prg_oot, prg_ledger and the RAM wrappers. The
prg_oot and prg_ledger benches drive the event
pipeline of stages 4 to 7 directly, with random stalls that are denser in the
cycle after a table read and at commit, and checks each commit output (verdict
flags, report hit, leaves, key and counted events) against its own model in the
cycle it appears. Debug reads are compared exactly after a drain and within the
four-slot lag of the specification during traffic. The benches count the
situations they produce and fail when a required one never occurred. The RAM
bench runs 40 wrapper shapes at once, built once with the ASAP7 macro tiles and
once with flop arrays, and compares every read with an associative array.

Tests
-----

Top-level tests are in dv/tests, one cocotb module per topic. Each test fails
on any model error or sink mismatch, and most also read ledger entries, sets and
counters back at quiet points. The table gives the stimulus, what the test
asserts on top of that, and the parameter sets it runs on.

.. list-table::
   :header-rows: 1
   :widths: 22 38 26 14

   * - Test
     - Stimulus
     - Asserted beyond the model
     - Sets
   * - test_smoke.smoke
     - configuration through the register port, passing orders, collar, maximum
       quantity, long limit, version and framing rejects, reports, read-back of
       ledger, open-order set and counters
     - collar, maximum quantity, framing and long-limit rejects seen
     - small, default, corner_a, corner_b, mid, and max on request
   * - test_random.random_mixed_traffic
     - 3000 orders with malformed, mis-framed and negative-price ones, about
       6% to accounts and 6% to instruments that hold no limits, reports of each
       type with malformed and unknown ones, side-port and REF_WRITE updates,
       kill pin, CONTROL.KILL and ACCOUNT_KILL pulses, limit commits with and
       without new records (some followed at once by a table command), register
       rounds (staging read-back with half the writes on a random strobe,
       out-of-range commands, unmapped, unaligned,
       read-only and write-only addresses, debug reads), a 40-cycle window and a
       small global bucket, all under phased random backpressure on both
       outputs and on BREADY and RREADY. A hot phase of half as many orders
       again (at least 600) follows, on one ledger key with every token in one
       open-order set and the reference held valid, with dense reports of even
       type shares on that set (some for the newest order's own token), real
       gaps between orders, and frequent short stalls in its first half and
       rare ones in its second. Then the hot entry is restored as saturated
       under kill and 24 orders are sent to it with the reject stream
       stalling. Last, a pair phase of at most a tenth as many cycles as the
       test has run since initialisation sends bursts of reports on another
       ledger key. Each burst waits through an output stall and is released
       with or without output pauses, and its report types and one optional
       order are laid out so that the event pairs this run has hit least come
       next. The phase also times a COMMIT against an order boundary, a fill
       against an order's first beat and an account 0 order against a window
       rollover, and makes stalled DUPLICATE_TOKEN and ACCOUNT_KILL rejects.
     - more than a tenth of the orders pass, no order to an unloaded account or
       instrument passes and more than 1% go there, the first commit loads the
       top table entries, each bank epoch of 40 or more orders has a pass, all
       four register rounds ran, BREADY and RREADY were held low, the hot key
       saw passes and OOT_FULL, and all 24 orders to the saturated entry were
       rejected with LEDGER_SATURATED. The full run also needs each reason from
       FRAMING to GLOBAL_RATE, two commits of each kind and a pass on every
       loaded account and on every instrument with a valid, unhalted
       reference, and the 400-order run needs 12 reasons.
     - small, default, and 400 orders on corner_a, corner_b, mid
   * - test_throughput.back_to_back
     - 1500 back-to-back four-beat orders, one report every four cycles, both
       outputs ready
     - no tready drop, 12 clock cycles of latency for all orders, one order per
       four cycles
     - small, default, and max on request
   * - test_corners.framing_every_position
     - orders of 1, 2, 3, 5, 6 and 9 beats and gaps before beats 1 to 3, each
       followed by a good order
     - FRAMING for each, and the order behind passes
     - small
   * - test_corners.kill_pin_every_position
     - i_kill raised at offsets 0 to 8 from the first beat, and a pulse that
       ends before commit
     - the verdict per offset
     - small
   * - test_corners.kill_bits_every_position
     - CONTROL.KILL and ACCOUNT_KILL written at offsets -4 to 9 from the first
       beat
     - both verdicts, and at least six CONTROL.KILL offsets from 0 to 7 reject
     - small
   * - test_corners.global_rate_at_stage4
     - GLOBAL_RATE opened for one write at offsets -6 to 8
     - stage 4 is four cycles after the first beat, and a write in that cycle
       is seen
     - small
   * - test_corners.commit_in_burst
     - COMMIT of a new maximum quantity in the middle of twelve back-to-back
       orders
     - commit at beat offsets 0 to 3 and both verdicts
     - small
   * - test_corners.reference_race
     - side-port and REF_WRITE updates around stage 1, a side-port write past
       the table, REF_WRITE against a waiting side-port transfer
     - the side-port verdict per offset, both REF_WRITE verdicts, the write
       past the table ignored. The REF_WRITE against the side port is checked
       by the model only.
     - small
   * - test_corners.stalls_after_each_stage
     - output stall patterns of 1 to 7 ready and 1 to 4 stalled cycles
     - stalls after stages 1, 4, 5, 6 and 7
     - small
   * - test_stateful.fill_meets_order_every_offset
     - a fill accepted at offsets -3 to 3 from the first beat of a sell on the
       same key
     - a fill accepted before the first beat is seen, and both verdicts occur
     - small, corner_a, corner_b, mid
   * - test_stateful.back_to_back_orders_one_key
     - eight buys and four sells on one key in back-to-back slots
     - the exact verdict sequence at the long and short limits
     - small
   * - test_stateful.one_set_in_consecutive_slots
     - reports that wait through a stall and take consecutive slots on one set,
       then an order and a report on one set at slot gaps 0 to 3
     - read-back of the set and the ledger after each step
     - small
   * - test_stateful.report_distance_after_install
     - an ack accepted 1 to 7 cycles after its order's first beat
     - slot distances 1 to 4 drop it as unknown, 5 and 6 do not
     - small
   * - test_stateful.one_beat_orders_with_report_stream
     - 1500 one-beat orders beside a report stream
     - each report commits within 8 ready cycles of becoming eligible
     - small
   * - test_stateful.ledger_saturation
     - position overflow by overfill, open quantity below zero after a restore,
       clearing by LEDGER_WRITE
     - LEDGER_SATURATED in both cases, cleared by the restore, sticky
       STATUS.SATURATION_SEEN
     - small
   * - test_stateful.ledger_clipping
     - open buy quantity driven to 2^48 - 1 and past it by buys, then after a
       reset a position driven to -2^47 by a fill and below it by an overfill
     - each bound reached exactly without the saturated flag and passed with
       it, LEDGER_SATURATED for buys and sells afterwards, also after a cancel,
       STATUS.SATURATION_SEEN as in the model, also after the reset
     - small
   * - test_stateful.full_set_and_token_cases
     - four live tokens in one set, a fifth, a token elsewhere, a duplicate,
       each report type, an unknown token, a repeated fill
     - OOT_FULL, DUPLICATE_TOKEN and reuse of a freed way
     - small, corner_a, corner_b, mid
   * - test_stateful.rate_window_rollover
     - a depth-1 bucket with the window rolling over at stages 0 to 9 of the
       second order, and rollovers inside a stall between stages 3 and 4
     - both verdicts, and a rollover inside a stall
     - small
   * - test_stateful.reports_during_stall_then_order
     - three cancels waiting during a stall, then an order
     - three reports waited and the order saw them
     - small
   * - test_review.negative_price_notional
     - notional at plus and minus the maximum and one unit beyond, large orders
       at negative prices, the most negative product
     - the intended verdict of each case
     - small, default
   * - test_review.reports_during_long_stall
     - eight reports through a long stall, the last a fill or a cancel, then an
       order, three times
     - the last report before the order's first beat, three reports waiting at
       that beat, report tready held back, the verdicts
     - small, default
   * - test_review.commit_busy_never_stalls
     - table commands and CONTROL writes during the limit copy, with one-beat
       orders in every cycle
     - refusals, no slower write, a copy shorter than 4 x INSTRUMENTS cycles
     - small, default
   * - test_review.restore_after_reset
     - reset after a fill, LEDGER_WRITE with kill clear and swept across events
       in flight, orders against the restored position
     - both responses in the sweep, and the verdicts
     - small, default
   * - test_review.stall_between_read_and_use
     - a stall before each of stages 4 to 8, with a report in the next slot on
       the same or another set
     - the placement of stall and report, and both verdicts
     - small, default
   * - test_registers.commit_busy_refusals
     - INST_WRITE, ACCT_WRITE and COMMIT while busy, REF_WRITE, with four-beat
       and one-beat orders
     - SLVERR at the quiet latency, REF_WRITE accepted, copy duration
     - small, default
   * - test_registers.table_commands_at_init_end
     - table commands with BVALID in each cycle around the end of
       initialisation, in two passes one cycle apart
     - BVALID offsets -1 to 2 probed, each response on the right side
     - small, default
   * - test_registers.register_map
     - read-write registers, unmapped addresses, TIME and WINDOW latches, range
       and kill refusals, debug reads while one runs, with BREADY and RREADY
       low in 40% of cycles
     - more than 120 reads checked by the model, BREADY and RREADY held low
     - small, default
   * - test_registers.debug_reads_and_counters
     - bursts with overfills and fill mismatches, debug reads and counters
       after each burst, COUNTER_CLEAR
     - orders were forwarded
     - small, default
   * - test_registers.access_rules
     - writes to read-only and reads of write-only registers, one-byte accesses
       at unaligned addresses inside and outside the map, COUNTER_CLEAR against
       an output beat, INST_WRITE 0 to 2 cycles behind COMMIT, LEDGER_WRITE 0
       to 3 cycles behind LEDGER_READ
     - OKAY for the read-only writes, zero for the write-only reads, the
       responses of the register each unaligned address selects in the model
       and SLVERR outside the map, COUNTER_CLEAR met an output in both cycles,
       DEBUG_STATUS read clear. The responses behind COMMIT and LEDGER_READ are
       checked by the model only.
     - small, default
   * - test_registers.byte_lanes_of_read_write_registers
     - every WSTRB value on CONTROL, setting and clearing KILL, and on
       INST_DATA2 and LEDGER_KEY, then a maximum quantity built from two
       writes with different strobes
     - OKAY, KILL follows lane 0 and orders are rejected for KILL exactly when
       it is set, read-back equals the merged lanes, the table write takes the
       merged quantity
     - small, default
   * - test_registers.command_strobes_refused
     - each of the 15 strobes other than 0xF on each of the eight command
       registers, with staged data that would show any effect
     - SLVERR for all 120 writes. Bank and COMMIT_BUSY, FORWARDED, the debug
       done bits and data registers, the ledger entry and the verdict of a
       later order are unchanged.
     - small, default
   * - test_registers.zero_and_read_only_strobes
     - a zero strobe on every read-write register, five strobes on eight
       read-only registers
     - OKAY, every register reads as before, ID reads 0x50524711
     - small, default
   * - test_registers.sub_word_stores
     - byte and halfword writes at their byte addresses to CONTROL,
       GLOBAL_RATE, LEDGER_KEY, ACCOUNT_KILL_LO and INST_DATA2, then orders
       after byte stores to CONTROL and ACCOUNT_KILL_LO
     - OKAY, whole-word read-back equals the model, KILL and the account kill
       follow lane 0 and reject the next order exactly when set
     - small, default
   * - test_registers.sub_word_reads_return_the_word
     - byte and halfword reads at unaligned addresses of CONTROL, INST_DATA2
       and ID
     - OKAY and the whole register on RDATA
     - small, default
   * - test_registers.stored_bits
     - all ones written to every read-write register, then OOT_READ and
       LEDGER_READ with bits set outside the set and key fields
     - read-back equals the model's field bits, ACCOUNT_KILL_HI reads zero
       below 33 accounts, OOT_READ refused for a set at or above
       OPEN_ORDERS / 4 and accepted for the last set, LEDGER_READ accepted
     - small, default
   * - test_registers.debug_read_keeps_its_key
     - LEDGER_KEY or OOT_SET written two cycles after the BVALID of a debug
       read, with different data at the two keys
     - the data registers hold the entry or set of the read's own key
     - small, default
   * - test_registers.ledger_data_write_meets_the_load
     - LEDGER_READ of a restored entry among killed orders and unknown-token
       reports, which delay the load, then a write to each LEDGER_DATA word
       with strobes 0x1, 0x6, 0x9 and 0xE at every offset from 2 cycles after
       the read's BVALID to 3 cycles past its bound, a trial at each offset
     - the same slot pattern in every trial, exactly one load cycle that
       explains all 456 trials, within 16 cycles of BVALID, and in that cycle
       the strobed bytes written and the rest loaded
     - small, default
   * - test_registers.ledger_load_cycle_seen_by_reads
     - the same traffic and LEDGER_READ, with a LEDGER_DATA0 read and a
       DEBUG_STATUS read each swept across the read from 2 cycles before its
       BVALID to 3 cycles past its bound, a LEDGER_DATA2 write with strobes 0x6
       and 0x9 swept the same way, and LEDGER_DATA0 reads beside a plain write
     - every read returns the old or the loaded value, and exactly one load
       cycle, with one sampling cycle for each register, explains every trial.
       The load cycle is the one that the model finds from the writes, the
       cycle in which the data registers change and the cycle in which the
       done bit is set.
     - small, default
   * - test_registers.read_in_first_cycle_after_reset
     - after traffic, a changed WINDOW_LENGTH and CONTROL.KILL set, a reset
       with a read of TIME_LO, FORWARDED, WINDOW_LENGTH, CONTROL, ID or STATUS
       offered in the first cycle after it, one register per reset
     - the AR handshake in that cycle, RVALID two cycles later, and the value
       the model gives
     - small, default
   * - test_registers.back_to_back_reads
     - 15 reads queued back to back, with RREADY high and then low for four
       cycles in front of every beat
     - RVALID two cycles after each AR handshake, the next AR handshake in the
       cycle after each R handshake, and every value exactly the model's
     - small, default
   * - test_registers.counter_read_as_it_increments
     - a FORWARDED read sampled from 3 cycles before to 3 cycles after the
       output beat of a lone order
     - the model's value in every trial, the old count up to the output cycle
       and the new one after it
     - small, default
   * - test_registers.read_meets_write
     - reads of INST_DATA1 and LEDGER_DATA0 with a write to the same register
       whose BVALID falls from 3 cycles before to 3 cycles after the AR
       handshake
     - the model's value in every trial, and the written value exactly when
       BVALID is first asserted in or before the read's sample cycle
     - small, default
   * - test_registers.time_read_across_carry
     - the cycle counter loaded 16 cycles short of a carry of its low half,
       then a TIME_LO read sampled from 3 cycles before to 3 cycles after the
       carry and a TIME_HI read after it
     - both values the model's, TIME_HI the upper half of the TIME_LO sample
       also when the carry came between the two reads
     - small, default
   * - test_reset.reset_in_mid_traffic
     - three resets in traffic, with side-port and register requests waiting in
       the first cycle after reset
     - the ID read after reset, CONTROL cleared
     - small
   * - test_reset.reset_during_initialisation
     - resets part way through the initialisation sweep
     - an order passes afterwards
     - small
   * - test_reset.reset_with_outputs_stalled
     - a one-cycle reset with both outputs stalled
     - model checks only
     - small
   * - test_reset.reset_each_port_then_first_cycle
     - a reset while each port is in the middle of a transfer, then a transfer
       on each port in the first cycle after reset and after initialisation
     - register handshakes as fast as on an idle port, the answers right after
       reset, the same initialisation length each time, each transfer taken at
       the end of initialisation
     - small, corner_a
   * - unit test_oot: random_mixed, back_to_back, full_and_duplicate,
       reset_mid_traffic, dont_care_inputs
     - hot sets, each pair of event kinds on one set at slot distances 1 to 6
       with the set one, three or four full, resets during a debug read and
       during initialisation, random bits in unused fields
     - installs, duplicates, full sets, reports in the install window,
       overfills, mismatches, hits of each report type, pairs at distances 1 to
       4, stalls with read data due
     - small, and random_mixed at 64, 4096, 8192
   * - unit test_ledger: random_mixed, back_to_back, saturation, restore,
       reset_mid_traffic, dont_care_inputs, restore_beside_event
     - hot keys with limits at the edge of exposure, each pair of event kinds
       at distances 1 to 6, entries next to the 48-bit bounds, restores next to
       commits and beside an event in flight
     - passes, long and short failures, hits, overfills, saturation events and
       saturated orders, restores, pairs at distances 1 to 4, stalls with read
       data due
     - small, and random_mixed at 64, 4096, 8192
   * - unit test_ram: full_sweep, random_mixed
     - 24 prg_ram_1r1w shapes (depths 32, 64, 128, 256, 1024 and 1200 by
       widths 46, 64, 100 and 180) and 16 prg_ram_1rw shapes (depths 64, 256,
       1024 and 2400 by widths 21, 32, 64 and 70) at once, each against an
       associative array. Every word is written and then read in address order,
       or 3000 cycles of random reads and writes with half the addresses on
       four hot words are followed by a read of every written word.
     - every read compared in the next cycle except one that meets a write to
       its own word, every word compared in the sweep, reads of a word written
       in the cycle before and such collisions seen, the tile grid and macro of
       each wrapper as the Memories section of the design notes gives them
     - macro build (PRG_ASAP7_MACROS) and flop build

The register port selects a register by address bits [11:2], so a manager that
puts the byte address of a sub-word access on AWADDR reaches the word that
holds it. We drive these accesses with the byte and halfword writes and reads
of cocotbext-axi, which put the byte address on AWADDR and set WSTRB to its
lanes. Every response and read value is checked against the model, which
decodes the address the same way. The model stores only field bits, so a
read-back of all ones shows any bit the RTL keeps outside a field.

Parameter sets
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Set
     - ACCOUNTS
     - INSTRUMENTS
     - OPEN_ORDERS
   * - small
     - 4
     - 256
     - 512
   * - mid
     - 8
     - 512
     - 2048
   * - default
     - 16
     - 1024
     - 4096
   * - corner_a
     - 4
     - 256
     - 8192
   * - corner_b
     - 64
     - 4096
     - 512
   * - max
     - 64
     - 4096
     - 8192

dv/run.py runs all six sets by default. Only test_smoke and test_throughput
run on the max set, because initialisation alone takes 262,144 cycles there.
The large unit
configuration has the maximum sizes. Each simulation starts from random
initial state (``--x-initial unique`` with ``+verilator+rand+reset+2``) on a
fixed seed, and the RAM models drive X on read data in every cycle that does
not follow a read.

RAM macro models
~~~~~~~~~~~~~~~~

``make test-macros`` copies rtl/ into its build folder, defines
PRG_ASAP7_MACROS and runs test_smoke on small and default with the macro
models of rtl/asap7. Arrays of more than 4,096 bits then go through the ASAP7
macro tiles, with their row decode and per-row read select, and smaller ones
stay in flops. The macro models drive X under the same rules as the wrapper
models. Of the top-level tests only the smoke test runs this way. The RAM
unit bench runs the wrappers with the macro tiles on their own.

Cover points
------------

A cover point is a feature or corner case from the requirements, the design
review or the second review of this plan (test_review) that a test must reach.
The test that reaches it also observes it and fails when the point was
missed, so a passing run has hit each point below. Where the observation is of
another kind, the table says so.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Cover point
     - Reached by
     - Observed by
   * - an order leaves exactly 12 ready cycles after its first beat, pass and
       reject alike, under random traffic and backpressure
     - all tests, mainly test_random.random_mixed_traffic
     - The model checks each output against its planned ready cycle. dv/run.py
       tabulates the latency per verdict.
   * - one four-beat order per four cycles with a report every four cycles
     - test_throughput.back_to_back
     - asserted tready, latency and order rate
   * - each reject reason
     - test_random.random_mixed_traffic,
       test_stateful.full_set_and_token_cases, test_stateful.ledger_saturation,
       test_stateful.ledger_clipping
     - asserted set of reasons seen
   * - orders to accounts and instruments that hold no limits, and to the top
       table entries before their first load
     - test_random.random_mixed_traffic
     - asserted count of such orders, none passing, and the top entries loaded
       by the first commit
   * - limit commits under traffic, with and without new records
     - test_random.random_mixed_traffic, test_corners.commit_in_burst
     - asserted commits of each kind and a pass in every busy bank epoch, and
       commit beat offsets 0 to 3
   * - register traffic beside order traffic: staging read-back, refused
       commands, odd addresses and debug reads
     - test_random.random_mixed_traffic
     - asserted that all four kinds of round ran. The model checks each
       response and read value.
   * - BREADY and RREADY held low
     - test_random.random_mixed_traffic, test_registers.register_map
     - asserted stall cycles on both channels
   * - a fill committing next to an order on the same key
     - test_stateful.fill_meets_order_every_offset, unit test_ledger
       back_to_back and random_mixed
     - asserted verdicts, and the unit bench requires each pair of kinds at
       slot distances 1 to 4
   * - two events on one open-order set in back-to-back slots
     - test_stateful.one_set_in_consecutive_slots, unit test_oot back_to_back
       and random_mixed
     - The unit bench requires each pair at distances 1 to 4 and hits of each
       report type.
   * - a report inside the four-slot install window
     - test_stateful.report_distance_after_install, unit test_oot
     - asserted verdict per distance, and the unit bench requires the case
   * - a limit commit in the middle of a burst
     - test_corners.commit_in_burst
     - asserted beat offsets 0 to 3 and both verdicts
   * - a table command right behind COMMIT and during the limit copy
     - test_registers.commit_busy_refusals, test_registers.access_rules,
       test_review.commit_busy_never_stalls, test_random.random_mixed_traffic
     - asserted refusals, write latency and copy duration
   * - kill raised between the first and last beats of an order
     - test_corners.kill_pin_every_position,
       test_corners.kill_bits_every_position
     - asserted verdict per offset
   * - truncated, over-long and gapped orders
     - test_corners.framing_every_position, test_random.random_mixed_traffic
     - asserted FRAMING and a passing order behind each
   * - a rate window rolling over as a bucket empties, also inside a stall
     - test_stateful.rate_window_rollover
     - asserted verdicts and a rollover inside a stall
   * - reports beside a stream of one-beat orders
     - test_stateful.one_beat_orders_with_report_stream
     - asserted commit within 8 ready cycles
   * - reports waiting through a stall before an order, with the queue full
     - test_stateful.reports_during_stall_then_order,
       test_review.reports_during_long_stall
     - asserted three waiting reports and the verdicts
   * - a stall after each pipeline stage with RAM data due
     - test_corners.stalls_after_each_stage, both unit benches
     - asserted stalled stages, and the unit benches require a stall with read
       data due
   * - a stall between a table read and its use, with a report on the same or
       another set in the next slot
     - test_review.stall_between_read_and_use
     - asserted stall and slot placement and both verdicts
   * - ledger saturation and LEDGER_SATURATED
     - test_stateful.ledger_saturation, unit test_ledger.saturation
     - asserted verdicts, and the unit bench requires a saturation event and a
       saturated order
   * - open quantity at 2^48 - 1 and position at -2^47, reached exactly and
       passed
     - test_stateful.ledger_clipping, unit test_ledger
     - asserted entry and flag at each bound and the verdicts after
   * - a full open-order set and a duplicate token
     - test_stateful.full_set_and_token_cases, unit test_oot
     - asserted verdicts, and the unit bench requires both cases
   * - notional at the limits and at negative prices
     - test_review.negative_price_notional
     - asserted verdict of each case
   * - a reference update against stage 1, and REF_WRITE against the side port
     - test_corners.reference_race
     - asserted verdict per offset. The clash with the side port is checked by
       the model only.
   * - table commands around the end of initialisation
     - test_registers.table_commands_at_init_end
     - asserted BVALID offsets -1 to 2
   * - a register read meeting a write to the same register, and a counter
       read in the cycle its event is transferred
     - test_registers.read_meets_write,
       test_registers.counter_read_as_it_increments
     - asserted outcome at each offset from -3 to 3
   * - a TIME_LO read on either side of a carry into TIME_HI
     - test_registers.time_read_across_carry
     - asserted TIME_HI against the TIME_LO sample at each offset from -3 to 3
   * - a LEDGER_DATA write in the cycle a ledger debug read loads it
     - test_registers.ledger_data_write_meets_the_load,
       test_registers.ledger_load_cycle_seen_by_reads
     - asserted single load cycle and the byte merge in that cycle, and the
       same load cycle seen by reads of LEDGER_DATA and DEBUG_STATUS
   * - LEDGER_WRITE beside an event in flight and after reset
     - test_review.restore_after_reset, unit test_ledger.restore_beside_event
     - asserted both responses, and the unit bench requires the case
   * - reset in mid-traffic and during initialisation
     - test_reset, reset_mid_traffic of both unit benches
     - The model checks the outputs in reset and the length of initialisation.
       These tests reset by construction.
   * - a reset with each port in mid-transfer, then a transfer on each port in
       the first cycle after reset and after initialisation
     - test_reset.reset_each_port_then_first_cycle
     - asserted handshake cycles and responses
   * - the parameter ranges
     - the five default parameter sets of dv/run.py and the large unit
       configuration
     - Both runners report each set, and a set that does not build or run
       fails.

Mutants
-------

dv/mutants/mutants.tsv holds 59 one-line RTL faults from two draws. Each row
gives the file, line, kind, old and new text, the test that kills it and the
outcome. dv/mutants/draw.py picks the lines with shuf on a fixed seed per draw,
from the logic lines of the units outside port lists and assertions. It takes
each fault from a fixed list of operators and keeps it only if the design still
lints. Each draw was committed before any run, and a later draw only adds rows
on lines not drawn before. A row leaves the table only when its line is gone.
M35 (``copy_write_r <= copy_read`` in prg_ref) left it when the limit-bank copy
gained a data register and that line was rewritten.

- The first draw (M01 to M30) shares its rows among the units by size, half
  control and half data. prg_fifo, the smallest unit, drew none.
- The second draw (M31 to M60) aims at the control logic that random traffic
  reaches least. Its count for each unit and the section comments it may draw
  from are kept as data in draw.py (FOCUS). They cover the ledger and
  open-order read holds, forwarding selects and history shifts, the report
  queue, prg_fifo and the slot merge, the bank selection and copy of prg_ref,
  the buckets and window of prg_rate, kill sampling and the stage 7 verdict,
  and the write channel, decode, response and command pulses of prg_csr.

We label each row by what its line does. Handshakes, enables, selects, state,
queue pointers and counts, and pass or reject flags are control. Payload,
table contents, addresses, arithmetic and reason codes are data. The table has
33 control and 26 data rows.

``make mutants`` extracts the committed tree, applies each row to its own copy
and runs the named test alone on the small set. A mutant counts as killed only
if the same test passes on an unmutated copy. A survivor fails the target
unless it is proved equivalent with eqy or waived with a reason, and at most
two may be waived. The named test of a second-draw row was found with
``run.py --search``, which runs the row against every top-level test module
of the small set in the runner's order, stopping at the first kill, and
against the whole unit bench of prg_oot or prg_ledger. A row of those two
units names its first killing unit test, and any other row names its first
killing top-level test.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Survived
     - Equivalent
     - Waived
   * - prg_ingress
     - 6
     - 6
     - 0
     - 0
     - 0
   * - prg_ref
     - 7
     - 7
     - 0
     - 0
     - 0
   * - prg_check
     - 6
     - 6
     - 0
     - 0
     - 0
   * - prg_egress
     - 1
     - 1
     - 0
     - 0
     - 0
   * - prg_oot
     - 9
     - 8
     - 1
     - 0
     - 1
   * - prg_ledger
     - 9
     - 9
     - 0
     - 0
     - 0
   * - prg_rate
     - 4
     - 4
     - 0
     - 0
     - 0
   * - prg_csr
     - 15
     - 15
     - 0
     - 0
     - 0
   * - prg_fifo
     - 2
     - 2
     - 0
     - 0
     - 0
   * - All
     - 59
     - 58
     - 1
     - 0
     - 1

In the CI run recorded in the README, 43 of the 58 kills came from the model or
a test check, 12 from an assertion and 3 from the testbench's cycle watchdog.
30 rows name test_random.random_mixed_traffic, 11 test_smoke.smoke and 18 a
unit test. Every second-draw row of prg_oot and prg_ledger except M41 is also
killed by a top-level test, although those tests compare table state only at
quiet points.

M41 sets the reset value of the open-order forwarding match register to all
ones. It is counted as survived and waived, because no sequence at the ports
can observe it. The register is read only while stage 7 holds an event, the
event pipeline is empty after reset, and the first advance loads the register
three advances before an event can reach stage 7. eqy was not tried on it,
because the difference is masked by the empty event pipeline in prg_ingress and
not inside prg_oot.

In the same CI run all 59 rows took 1194 s, two at a time beside two to three
layouts.

Formal proofs
-------------

``make formal`` runs SymbiYosys on five units at small sizes. Each property is
written twice in formal/, as an immediate assertion for the proof and as
concurrent SVA, and a Verilator run of each harness with random traffic checks
the SVA form. A failed, undecided or timed-out proof fails the target. Every
task has a time-out of 600 s or 900 s of wall-clock time, several times its
run time on an idle machine, because a proof at a load average near 15 once
reached the earlier 300 s limit with its solver at frame 8.

.. list-table::
   :header-rows: 1

   * - Unit
     - Properties
     - Size
     - Engine
     - Result
   * - prg_fifo
     - occupancy, empty and full; a tracked entry leaves once, in order, with
       its data
     - DEPTH 3 and 4
     - abc pdr
     - unbounded
   * - prg_egress
     - advance ignores the idle stream; never both tvalids; every beat leaves
       exactly 12 ready cycles later; one output event per first beat;
       streams hold while stalled
     - package widths
     - abc pdr
     - unbounded
   * - prg_ingress
     - ready rules; at most three waiting reports; slot rule; orders four slots
       apart; a report accepted before an order's first beat takes its slot
       first; every report takes a slot within 4 ready cycles of becoming
       eligible
     - ACCOUNTS 4, INSTRUMENTS 4
     - abc pdr
     - unbounded
   * - prg_ledger
     - the entry used at commit equals the last value committed to its key,
       through stalls, restores, debug reads and initialisation; each commit
       is written to its own key and nothing else writes that key
     - ACCOUNTS 2, INSTRUMENTS 4, and again at ACCOUNTS 4, INSTRUMENTS 8
     - smtbmc yices, k-induction at depth 6
     - unbounded
   * - prg_oot
     - the row used at commit equals the last row committed to its set,
       through stalls, debug reads and initialisation; no two valid ways of a
       written or forwarded row share a tag
     - OPEN_ORDERS 8 and 16 (2 and 4 sets of 4 ways), ACCOUNTS 4,
       INSTRUMENTS 4
     - smtbmc bitwuzla, k-induction at depth 5
     - unbounded
   * - prg_oot
     - a live token is always a duplicate; a report hits only outside the
       four-slot install window; leaves, counts and ledger key
     - as above
     - as above, same tasks
     - unbounded

The ledger and open-order harnesses watch one key or set, picked freely and
held from reset. A shadow copy of it is cleared by the initialisation sweep,
loaded by a restore of that key, and loaded from the table write port in the
cycle after each commit to it. The last committed value is the write data in
that cycle and the shadow copy after it. The harness decides from the event
and the verdict inputs which slots commit, so a commit that is dropped or
written to another key fails a property. The proofs check that the entry or
row reaches commit intact, not the arithmetic of the update, which the model
checks in simulation. In the ledger harness a report takes its key from a free
input at stage 5, a restore comes only in the cycle after the ledger shows it
ready, and debug reads come one at a time. Tokens are narrowed to 4 bits and
quantities to 3 bits in the open-order harness, and the watched set is the set
of the watched token.

The k-induction proofs rest on invariants that the harnesses state and prove
with the properties. They tie the table, the forwarding history, the hold
registers and the stage rows to the shadow copy, and for the watched token its
way, leaves, key and install marks to the model. These invariants name
registers inside prg_ledger, prg_oot and the RAM model, so a change to those
registers needs the harness to follow. The open-order proof holds in every
reachable state, full sets included, but the cover task reaches no full set
within its depth of 16. The Verilator run reaches several thousand. prg_top is
too large for the proofs at any size, because an order can only be installed
after initialisation and table loads.

``make formal`` also runs the order-entry engine's proofs, which the
Order-entry TCP engine test plan describes in its Formal proofs section.

Running and results
-------------------

.. list-table::
   :header-rows: 1

   * - Target
     - What it runs
   * - ``make test``
     - unit benches (dv/unit/run.py) and top-level tests (dv/run.py) on the
       six sets, built with coverage
   * - ``make test-macros``
     - test_smoke with the ASAP7 macro models on small and default
   * - ``make coverage``
     - the merge and the check below on the data that ``make test`` left,
       then the interaction bins
   * - ``make mutants``
     - the 59 mutants, eight at a time unless MUTANT_JOBS says otherwise

A failure in either runner fails ``make test``. dv/run.py takes ``--only``
with module or module.test names and ``--sets`` with parameter set names,
lists its jobs with ``--list`` and prints a table of results and of the
measured targets at the end. A failing test that is listed in
dv/known_issues.txt is shown as a known failure and does not fail the run. The
list is empty at present. dv/unit/run.py takes ``--unit``, ``--config`` and
``--test``.

Both runners take ``--jobs`` (TEST_JOBS in make, eight by default) and run
that many builds and simulations at once. A set's simulations start as soon as
its build is done, and the sets with the largest tables go first because
their initialisation sweeps take longest. Every simulation has a work folder
and a coverage file of its own. The unit runner prints each build and test log
whole when it ends, and both tables keep the order of the plan.

The CI run recorded in the README gave these results. ``make test-macros`` is
not part of CI. It was run on its own on the same RTL and passed (2 of 2).

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - ``make test``, top level
     - model self-tests and 80 test runs over the six sets pass
   * - ``make test``, unit benches
     - 18 of 18 pass
   * - ``make coverage``
     - 10 of 10 checks pass (six line and branch checks, four interaction groups)
   * - ``make formal``
     - 15 of 15 proof tasks and 6 of 6 Verilator runs pass
   * - ``make mutants``
     - 58 of 59 killed and one waived, in 1194 s two at a time

dv/run.py measured these targets in the same run.

.. list-table::
   :header-rows: 1

   * - Target
     - Required
     - Measured
   * - latency in ready cycles
     - 12
     - 12 for all 11987 passed and 27180 rejected orders
   * - sustained order rate, small, default and max
     - 0.25 per cycle
     - 1500 orders in 6002 cycles on each, with 0.25 reports per cycle
   * - order tready low with both outputs ready
     - never
     - 0 of 352863 cycles

Test counts and CI time
-----------------------

Every runner ends its output with one line, ``N passed, N failed``, for the
whole run, so a CI log shows how many checks were executed.

- dv/run.py counts the model self-tests as one, and each test on each
  parameter set as one.
- dv/unit/run.py counts each unit test on each configuration.
- dv/coverage/check.py counts six checks: the data of each runner, the merge,
  the exclusion list, and the line and branch totals.
- dv/mutants/run.py counts each mutant. Killed, proved equivalent or waived
  (at most two) is a pass, and survived or error is a failure.

A failing test listed in dv/known_issues.txt counts as neither. The runner
prints ``N known issues`` above its closing line instead. A skipped test and a
test that left no result count as failed. Unit tests are listed as
``unit.UNIT.TEST``.

.ci/run installs dv/requirements.txt, checks that every tool is on the path
and then runs lint, elab, test, coverage, the formal pieces and mutants in turn.
Its output ends with one closing line that sums all of them. Lint and elab
count as one check each, and each formal piece (one proof task or one
Verilator run of a harness) counts as one, with FORMAL_JOBS pieces (four by
default) running at a time. A target that prints no count, or exits non-zero
without a counted failure, adds one failure, and so do a failed install and a
missing tool. The script exits non-zero when anything failed. Logs of each
target are kept in build/ci.

CI aims at half an hour and must stay under an hour. The run recorded in the
README was made on a clone of the tree with no build outputs and an empty
HOME, with TEST_JOBS=2, FORMAL_JOBS=2 and MUTANT_JOBS=2, on an 8-core machine
that was running two to three layouts at the same time. It ended with
``191 passed, 0 failed`` in 1845 s (30.8 minutes). The times in the table are
those that .ci/run printed for each target.

.. list-table::
   :header-rows: 1

   * - Target
     - Checks
     - Time
   * - lint
     - 1
     - 12 s
   * - elab
     - 1
     - 1 s
   * - test
     - 99 (18 unit, 81 top level)
     - 422 s
   * - coverage
     - 10 (6 line and branch checks, 4 interaction groups)
     - 1 s
   * - formal
     - 21 (15 proof tasks, 6 Verilator runs)
     - 215 s
   * - mutants
     - 59
     - 1194 s

Coverage
--------

Both runners take ``--coverage``, which builds with Verilator's
``--coverage-line`` and ``--coverage-user`` and writes one data file per
simulation. ``make test`` passes it to both runners, so the suite runs once
in CI. ``make coverage`` runs dv/coverage/check.py on the folders that
``make test`` used, merges the data files with ``verilator_coverage`` and
computes two figures per RTL file:

- Line coverage counts the source lines that a Verilator coverage point spans.
  A line is covered when one of its points was hit in any instance or run.
- Branch coverage counts the arms of each if, else if, else, case item and
  ``?:``, including the implicit else of an if.

Code that synthesis does not compile is excluded by rule: the assertion
sections under ``ifndef SYNTHESIS`` and the simulation side of ``ifdef
SYNTHESIS`` in the RAM wrappers. Other exclusions are listed in
dv/coverage/exclusions.txt as file, source line and reason, and an entry
without a reason or whose line no longer exists fails the check. The list
holds two lines of prg_top.sv, the parameter range function, which is
evaluated only during elaboration. The target fails when either total is below
90%, when a runner left no data or data older than an RTL file, or when the
merge fails. Without ``--no-run``, check.py runs the runners itself first.
Annotated sources are written to the build folder. The same script checks
the order-entry engine's files apart from these, from the engine's own
runners, and its figures are in the engine's test plan.

The figures below come from the CI run recorded in the README, over the six
sets and the four unit configurations (small and large for the open-order and
ledger benches, the macro and flop builds for the RAM bench), 43 data files in
all.

.. list-table::
   :header-rows: 1

   * - File
     - Lines
     - Branch arms
   * - prg_check.sv
     - 148 of 148
     - 36 of 36
   * - prg_csr.sv
     - 367 of 367
     - 138 of 138
   * - prg_egress.sv
     - 41 of 41
     - 13 of 13
   * - prg_fifo.sv
     - 18 of 18
     - 10 of 10
   * - prg_ingress.sv
     - 85 of 85
     - 38 of 38
   * - prg_ledger.sv
     - 171 of 171
     - 68 of 68
   * - prg_oot.sv
     - 144 of 144
     - 54 of 54
   * - prg_ram_1r1w.sv
     - 7 of 7
     - 4 of 4
   * - prg_ram_1rw.sv
     - 6 of 6
     - 4 of 4
   * - prg_ram_read_select.sv
     - 12 of 12
     - 2 of 2
   * - prg_rate.sv
     - 59 of 59
     - 19 of 19
   * - prg_ref.sv
     - 143 of 143
     - 67 of 67
   * - total
     - 1201 of 1201 (100.0%)
     - 453 of 453 (100.0%)

prg_pkg.sv contains no coverage points, and prg_top.sv has none left after its
two excluded lines. Of the runs counted here, only the macro build of the RAM
unit bench compiles the macro side of the RAM wrappers, and its data is merged
with the rest. The tile instances and wiring of that side carry no coverage
points, so its counted logic is the row select in prg_ram_read_select.sv. The
macro models in rtl/asap7 are not counted.

Note that line coverage says little here. The smoke test alone on the small
set reaches 89.9% of the lines and 76.6% of the branch arms, because most
blocks of a pipeline run in each cycle. The cover points above carry the
weight, and branch coverage is the figure to watch. Coverage is also counted
from time zero, so a combinational arm taken on random initial state during
reset counts as hit.

Interaction coverage
--------------------

Line and branch coverage do not show whether events met on the same state, so
we also count interaction bins. Every top-level test collects them from the
model's commit records and from the port samples (dv/tb/interactions.py) and
writes its hits to interactions.jsonl in its results folder.
dv/coverage/interactions.py merges the files of test_random, test_stateful and
test_review over the five default sets, prints the hits and the reachable
bins of each group, the ten rarest reachable bins and every bin below the
minimum by name with its count, and fails when:

- a reachable bin has fewer than 10 hits;
- a results file is missing, empty or has a line that does not parse;
- a result names a bin that is not in the list;
- a bin listed as unreachable below was hit.

``make coverage`` runs it on the coverage builds after the line and branch
check, and fails if either fails. After a plain run of dv/run.py it can be run
alone, with ``--sets`` naming the sets that ran. The minimum applies to the
sets merged, so the small set alone falls well short of it.

The minimum is 10 hits rather than one, so that a harmless change to the
random stimulus cannot empty a bin before the check notices. A group with a
bin below it fails as a whole, and its bins below 10 are listed with their
counts.

Event pairs
~~~~~~~~~~~

An event is a slot that commits. Its kind is one of order_pass, order_reject,
ack, partial_fill, fill, cancel, reject and unknown. An order_reject is an order
that took a slot and was rejected at commit, since orders rejected by stage 3
have no slot. A report is named by its type when it is known and is unknown
when the gate drops it as unknown, also inside the install window.

For each event B, each earlier event A at a slot distance d of 1 to 4 hits the
bin (group, kind of A, kind of B, d, stall) of each group in which they meet:

- ledger: A and B have the same ledger key. A known report has the key of the
  order that its open-order entry belongs to.
- set: A and B have the same open-order set.

Stall means that a clock cycle with ``advance`` low lies between B's table read
and B's commit. The read is B's stage-5 ready cycle for the ledger group and
its stage-4 ready cycle for the set group, and the commit is its stage 7. So B
is stalled when it commits more than 2 (ledger) or 3 (set) clock cycles after
its read. Each group has 8 x 8 x 4 x 2 = 512 bins.

Reject stream
~~~~~~~~~~~~~

Each reason code from 1 to 21 has two bins. A reject beat is stalled when
``o_rej_tvalid`` was high with ``i_rej_tready`` low in at least one cycle before
its transfer, and flowing otherwise. The code is taken from the length byte of
the transferred beat.

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Bin
     - Hit when
   * - fill_meets_order partial_fill d1, d2 and fill d1, d2
     - The last beat of a partial fill or fill for a live order is accepted in
       the cycle in which the first beat of an order on the same ledger key is
       accepted, and the order takes a slot. d is the slot distance by which
       the report commits ahead of the order.
   * - commit_mid_burst straddle
     - Two four-beat orders have first beats four ready cycles apart, and a
       COMMIT answered OKAY has its BVALID cycle c at or after the first
       order's first beat and before the second's, so the first order uses the
       old bank and the second the new one.
   * - commit_mid_burst edge
     - As straddle, with the second first beat accepted in cycle c + 1, the
       first cycle that sees the new bank.
   * - kill_mid_order pin, register
     - The kill switch (``i_kill`` or CONTROL.KILL) goes from inactive to
       active in a cycle after the first beat of a four-beat order and no
       later than its last beat. The bin is named by the source that rose.
   * - framing truncated_1, truncated_2, truncated_3
     - A frame carries tlast on beat 0, 1 or 2.
   * - framing overlong_5, overlong_6_plus
     - A frame has five beats, or six or more.
   * - framing truncated_back_to_back, overlong_back_to_back
     - Such a frame is followed by a first beat in the next ready cycle.
   * - rate_rollover account_in_flight, global_in_flight
     - A passing order leaves its account bucket, or the global bucket, at
       zero, and the window number of its commit cycle is higher than that of
       its stage-4 ready cycle.
   * - rate_rollover account_at_commit, global_at_commit
     - A passing order leaves the bucket at zero in a cycle whose window number
       is higher than that of the cycle before, so the window rolls over in the
       cycle in which the bucket empties.
   * - rate_rollover account_refilled_next, global_refilled_next
     - The order in the slot four after one that emptied the bucket, on the
       same account for the account bucket, reads a higher window number at
       stage 4 than the emptying order did.

Unreachable bins
~~~~~~~~~~~~~~~~

These bins follow from the interface specification and are not counted.
The checker fails if one of them is hit.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Bins
     - Count
     - Reason
   * - pairs of two orders at distance 1, 2 or 3, both groups
     - 48
     - An order takes the slot of its beat 3, and its four beats take four
       consecutive ready cycles, so two orders' slots are at least four ready
       cycles apart.
   * - ledger pairs in which either event is unknown
     - 120
     - An unknown report has no open-order entry and so no ledger key.
   * - fill_meets_order after_order
     - 1
     - A report accepted in the ready cycle t of an order's first beat finds at
       most two older reports waiting. They take slots t and t + 1, so the
       report takes slot t + 1 or t + 2, ahead of the order's slot t + 3.

Results
~~~~~~~

In the CI run recorded in the README, ``make coverage`` merged 11 results files
over the five default sets (test_random on all five sets, test_stateful on
small and on the three corner sets, and test_review on small and default). It
found every reachable bin hit at least 11 times, so all four groups passed the
minimum of 10.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins
     - Reachable
     - Hit
     - Fewest hits
   * - ledger pairs
     - 512
     - 368
     - 368
     - 15
   * - set pairs
     - 512
     - 488
     - 488
     - 11
   * - reject stream
     - 42
     - 42
     - 42
     - 11
   * - corner cases
     - 22
     - 21
     - 21
     - 12

Two bins had the fewest hits, 11 each: reject LONG_LIMIT stalled and set
order_reject>fill d4 stall. Two more had 12 (commit_mid_burst edge and set
order_reject>ack d4 stall).

What is not checked
-------------------

- Only the smoke and throughput tests run on the max set.
- The load of a ledger debug read is swept only with traffic that delays it,
  because on an idle gate the load falls within two cycles of the read's
  BVALID and writes are at least two cycles apart.
- We read the rule that a debug read sets its DEBUG_STATUS bit and loads its
  data registers as one step, so test_registers.ledger_load_cycle_seen_by_reads
  requires both in the same cycle, as the interface specification states.
- In the top-level tests the macro tiles run only in the smoke test at two
  sizes. The RAM unit bench runs the wrappers' macro branches, and make
  coverage counts them from its data. Verilator has no X, so
  the bench leaves a read that meets a write to its own address out of the
  compare instead of checking that it returns X.
- Each mutant is run against one test on the small set only.
- Timing at 360 MHz is not checked by simulation.
