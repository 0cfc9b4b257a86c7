from collections import deque

import cocotb

from ledger_model import OPEN_MAX, POSITION_MAX, POSITION_MIN, ZERO_ENTRY, Ledger, LedgerEntry
from oot_model import OpenOrderTable
from unit_common import (
    random_traffic_phases,
    reset_in_mid_traffic,
    DEBUG_LAG_SLOTS,
    EVENT_ORDER,
    EVENT_REPORT,
    LEDGER_ENTRY,
    LEDGER_W,
    QUANTITY_MAX,
    REPORT_ACK,
    REPORT_CANCEL,
    REPORT_FILL,
    REPORT_KEY,
    REPORT_PARTIAL,
    REPORT_REJECT,
    ROOM_W,
    AdvancePolicy,
    History,
    RandomSource,
    ScriptSource,
    UnitBench,
    config_from_env,
    never_stall,
    test_rng,
    to_signed,
    to_unsigned,
)


class RestoreRaceSource:
    """Places one event in the ready cycle in which the ledger reports restore ready."""

    def __init__(self, bench, event):
        self.bench = bench
        self.event = event
        self.enabled = True

    def next(self, ready):
        if ready and self.event is not None and self.bench.sample.get("o_restore_ready"):
            event, self.event = self.event, None
            self.bench.stats["event beside restore"] += 1
            return event
        return None

    def idle(self):
        return self.event is None


class LedgerBench(UnitBench):
    data_stage = 6

    def __init__(self, dut, rng, config):
        super().__init__(dut, rng, config)
        self.accounts = config["ACCOUNTS"]
        self.instruments = config["INSTRUMENTS"]
        self.ledger = Ledger()
        self.orders = OpenOrderTable(config["OPEN_ORDERS"])
        self.history = History()
        self.other_fail_rate = 0.1
        self.other_fail = False
        self.boundary_rate = 0.5
        self.boundary_delta = 3
        self.large_quantity_rate = 0.15
        self.recent_orders = deque(maxlen=6)
        self.restore_queue = deque()
        self.restore_ready_before = False
        self.restoring = None
        self.oot_fail = False
        self.long_room = 0
        self.short_room = 0
        self.empty_cycles = 0
        self.sample = {}
        self.touched = set()
        self.hot_keys = [
            (account, instrument)
            for account in (0, self.accounts - 1)
            for instrument in (0, 1, self.instruments - 1)
        ]
        self.token_pool = [rng.getrandbits(16) for _ in range(48)]

    # TRAFFIC SHAPE
    def random_report_key(self):
        return (self.rng.getrandbits(1), self.rng.randrange(self.accounts), self.rng.randrange(self.instruments))

    def random_key(self):
        if self.rng.random() < 0.85:
            return self.rng.choice(self.hot_keys)
        return (self.rng.randrange(self.accounts), self.rng.randrange(self.instruments))

    def random_order(self, key=None, sell=None, quantity=None, token=None):
        rng = self.rng
        account, instrument = key if key is not None else self.random_key()
        if quantity is None:
            if rng.random() < self.large_quantity_rate:
                quantity = rng.choice([QUANTITY_MAX, rng.randint(1, QUANTITY_MAX)])
            else:
                quantity = rng.randint(1, 1000)
        if token is None:
            token = rng.choice(self.token_pool)
            if self.orders.find(token) is not None and rng.random() < 0.8:
                token = rng.getrandbits(16)
        event = self.new_event(
            kind=EVENT_ORDER,
            sell=rng.getrandbits(1) if sell is None else sell,
            account=account,
            instrument=instrument,
            token=token,
            quantity=quantity,
        )
        self.recent_orders.append(event)
        return event

    def known_leaves(self, token):
        entry = self.orders.entry(token)
        if entry is not None:
            return entry.leaves
        for order in reversed(self.recent_orders):
            if order.token == token:
                return order.quantity
        return None

    def random_report(self, token=None, report_type=None):
        rng = self.rng
        if token is None:
            live = self.orders.live_tokens()
            choice = rng.random()
            if choice < 0.6 and live:
                token = rng.choice(live)
            elif choice < 0.8 and self.recent_orders:
                token = rng.choice(self.recent_orders).token
            else:
                token = rng.choice(self.token_pool)
        if report_type is None:
            report_type = rng.choices(
                [REPORT_ACK, REPORT_PARTIAL, REPORT_FILL, REPORT_CANCEL, REPORT_REJECT],
                weights=[10, 45, 20, 15, 10],
            )[0]
        leaves = self.known_leaves(token)
        if report_type in (REPORT_PARTIAL, REPORT_FILL) and leaves is not None:
            candidates = [1, leaves // 2, leaves - 1, leaves, leaves + 1, rng.randint(0, QUANTITY_MAX)]
            quantity = min(max(rng.choice(candidates), 0), QUANTITY_MAX)
        else:
            quantity = rng.getrandbits(32)
        return self.new_event(kind=EVENT_REPORT, report_type=report_type, token=token, quantity=quantity)

    def random_source(self, order_rate=0.5, report_rate=0.6):
        return RandomSource(self.rng, self.random_order, self.random_report, order_rate, report_rate)

    def choose_limit(self, event):
        """A long or short limit for the order, often right at the edge of its exposure."""
        rng = self.rng
        key = (event.account, event.instrument)
        exposure = self.ledger.short_exposure(key) if event.sell else self.ledger.long_exposure(key)
        choice = rng.random()
        if choice < self.boundary_rate:
            limit = exposure + event.quantity + rng.randint(-self.boundary_delta, self.boundary_delta)
        elif choice < self.boundary_rate + 0.3:
            limit = OPEN_MAX
        else:
            limit = rng.choice([0, rng.randint(0, 5000), rng.getrandbits(LEDGER_W)])
        return min(max(limit, 0), OPEN_MAX)

    # HOOKS FROM THE CYCLE LOOP
    def init_cycles(self):
        return self.accounts * self.instruments

    def reset_model(self):
        self.ledger = Ledger()
        self.orders = OpenOrderTable(self.config["OPEN_ORDERS"])
        self.history.clear()
        self.recent_orders.clear()
        self.restore_queue.clear()
        self.restore_ready_before = False
        self.empty_cycles = 0
        self.touched.clear()

    def drive_idle(self):
        dut = self.dut
        dut.i_advance.value = self.rng.getrandbits(1)
        for name in (
            "i_other_fail",
            "i_idle_pass",
            "i_debug_read",
            "i_debug_account",
            "i_debug_instrument",
            "i_restore",
            "i_restore_entry",
            "i_s5_report_key",
            "i_s7_long_room",
            "i_s7_short_room",
            "i_s7_report_hit",
            "i_s7_report_leaves",
        ):
            getattr(dut, name).value = 0

    def drive_cycle(self, advance):
        dut = self.dut
        rng = self.rng
        s5, s7 = self.pipe[1], self.pipe[3]

        # Report key from the open-order side, for a report at stage 5
        if s5 is not None and s5.kind == EVENT_REPORT:
            if s5.driven_key is None:
                entry = self.orders.entry(s5.token)
                if entry is not None:
                    s5.driven_key = entry.key()
                else:
                    s5.driven_key = self.random_report_key()
            key = s5.driven_key
        elif self.noise:
            key = self.random_report_key()
        else:
            key = (0, 0, 0)
        dut.i_s5_report_key.value = REPORT_KEY.pack(dict(sell=key[0], account=key[1], instrument=key[2]))

        # Rooms, match and verdict inputs for the event at stage 7
        self.oot_fail = False
        long_room = short_room = 0
        hit, leaves = 0, 0
        if self.noise:
            long_room, short_room = rng.getrandbits(ROOM_W), rng.getrandbits(ROOM_W)
            hit, leaves = rng.getrandbits(1), rng.getrandbits(32)
        if s7 is not None and s7.kind == EVENT_ORDER:
            if s7.rooms is None:
                limit = self.choose_limit(s7)
                other = self.rng.getrandbits(LEDGER_W)
                long_limit, short_limit = (other, limit) if s7.sell else (limit, other)
                s7.rooms = (long_limit - s7.quantity, short_limit - s7.quantity)
            long_room, short_room = s7.rooms
            duplicate, full = self.orders.order_check(s7.token)
            self.oot_fail = duplicate or full
            hit = 0 if not self.noise else hit
        elif s7 is not None and s7.kind == EVENT_REPORT:
            way = self.orders.peek(s7.token, self.slot + 1)
            hit, leaves = (1, way.leaves) if way is not None else (0, leaves)
        self.long_room, self.short_room = long_room, short_room
        dut.i_s7_long_room.value = to_unsigned(long_room, ROOM_W)
        dut.i_s7_short_room.value = to_unsigned(short_room, ROOM_W)
        dut.i_s7_report_hit.value = hit
        dut.i_s7_report_leaves.value = leaves

        self.other_fail = rng.random() < self.other_fail_rate
        dut.i_other_fail.value = int(self.other_fail or self.oot_fail)
        dut.i_idle_pass.value = rng.getrandbits(1) if self.noise else 0

        # Restore, one cycle after the ledger said it was ready, else a debug read
        self.restoring = None
        if self.restore_queue and self.restore_ready_before and self.debug_pending is None and self.source.idle():
            key, entry = self.restore_queue.popleft()
            self.restoring = (key, entry)
            dut.i_restore.value = 1
            dut.i_debug_account.value = key[0]
            dut.i_debug_instrument.value = key[1]
            dut.i_restore_entry.value = LEDGER_ENTRY.pack(
                dict(
                    saturated=entry.saturated,
                    position=to_unsigned(entry.position, LEDGER_W),
                    open_buy=entry.open_buy,
                    open_sell=entry.open_sell,
                )
            )
            dut.i_debug_read.value = 0
        else:
            dut.i_restore.value = 0
            if self.noise:
                dut.i_restore_entry.value = rng.getrandbits(LEDGER_ENTRY.width)
            self.drive_debug()

    def debug_allowed(self):
        return super().debug_allowed() and not self.restore_queue

    def drive_debug_request(self, key, read):
        dut = self.dut
        dut.i_debug_read.value = read
        if key is not None:
            dut.i_debug_account.value = key[0]
            dut.i_debug_instrument.value = key[1]

    def check_quiet_outputs(self):
        dut = self.dut
        for name in ("o_saturation_event", "o_debug_done"):
            self.checker.expect(int(getattr(dut, name).value) == 0, f"cycle {self.cycle}: {name} before init")

    def check_cycle(self, advance):
        dut = self.dut
        sample = {
            name: int(getattr(dut, name).value)
            for name in (
                "o_s7_pass",
                "o_s7_saturated",
                "o_s7_long_fail",
                "o_s7_short_fail",
                "o_saturation_event",
                "o_debug_done",
                "o_restore_ready",
            )
        }
        self.sample = sample
        s7 = self.pipe[3]
        empty = all(event is None for event in self.pipe)

        if self.restoring is not None:
            key, entry = self.restoring
            self.ledger.restore(key, entry)
            self.history.record(key, self.slot, entry)
            self.touched.add(key)
            self.stats["restore"] += 1
            if not empty:
                self.stats["restore beside event"] += 1

        if not (advance and s7 is not None):
            self.checker.expect(
                sample["o_saturation_event"] == 0,
                f"cycle {self.cycle}: o_saturation_event without a commit (s7 {s7}, advance {advance})",
            )
        if advance and (s7 is None or s7.kind != EVENT_ORDER):
            for name in ("o_s7_saturated", "o_s7_long_fail", "o_s7_short_fail"):
                self.checker.expect(sample[name] == 0, f"cycle {self.cycle}: {name} high for s7 {s7}")

        # Restore ready only with the event pipeline empty, and soon after it empties
        self.checker.expect(
            not sample["o_restore_ready"] or empty,
            f"cycle {self.cycle}: o_restore_ready with events in stages 4 to 7",
        )
        self.empty_cycles = self.empty_cycles + 1 if empty and self.restoring is None else 0
        if self.empty_cycles >= 4 and self.debug_pending is None:
            self.checker.expect(
                sample["o_restore_ready"], f"cycle {self.cycle}: o_restore_ready low with the pipeline empty"
            )
        self.restore_ready_before = bool(sample["o_restore_ready"])
        self.check_debug(sample["o_debug_done"])

    def commit(self, event):
        sample = self.sample
        where = f"cycle {self.cycle} slot {self.slot} {event}"
        saturation_event = False
        if event.kind == EVENT_ORDER:
            key = (event.account, event.instrument)
            self.note_touch(key, event)
            rooms = (self.long_room, self.short_room)
            saturated, long_fail, short_fail = self.ledger.order_flags(key, event.sell, *rooms)
            entry = self.ledger.entry(key)
            state = f"entry {entry}, long room {self.long_room}, short room {self.short_room}"
            for name, value in (
                ("o_s7_saturated", saturated),
                ("o_s7_long_fail", long_fail),
                ("o_s7_short_fail", short_fail),
            ):
                self.checker.expect(
                    sample[name] == value, f"{where}: {name} {sample[name]}, expected {int(value)}; {state}"
                )
            expected_pass = not (saturated or long_fail or short_fail or self.other_fail or self.oot_fail)
            self.checker.expect(
                sample["o_s7_pass"] == expected_pass,
                f"{where}: verdict {sample['o_s7_pass']}, expected {int(expected_pass)}",
            )
            for name, value in (("saturated order", saturated), ("long fail", long_fail), ("short fail", short_fail)):
                self.stats[name] += value
            if expected_pass:
                saturation_event = self.ledger.commit_order(key, event.sell, event.quantity)
                self.orders.install(event, self.slot)
                self.history.record(key, self.slot, self.ledger.entry(key))
                self.touched.add(key)
                self.stats["order passed"] += 1
        else:
            result = self.orders.report(event, self.slot)
            if result.hit:
                assert event.driven_key == result.key, f"testbench drove key {event.driven_key}, entry has {result.key}"
                sell, account, instrument = event.driven_key
                key = (account, instrument)
                self.note_touch(key, event)
                saturation_event = self.ledger.commit_report(
                    key, sell, event.report_type, event.quantity, result.leaves
                )
                self.history.record(key, self.slot, self.ledger.entry(key))
                self.touched.add(key)
                self.stats[f"hit {event.report_type}"] += 1
                self.stats["overfill"] += result.overfill
            else:
                self.stats["unknown report"] += 1
        self.stats["saturation event"] += saturation_event
        self.checker.expect(
            sample["o_saturation_event"] == saturation_event,
            f"{where}: o_saturation_event {sample['o_saturation_event']}, expected {int(saturation_event)}",
        )

    def compare_debug(self, pending):
        key = pending["key"]
        fields = LEDGER_ENTRY.unpack(int(self.dut.o_debug_entry.value))
        seen = LedgerEntry(
            position=to_signed(fields["position"], LEDGER_W),
            open_buy=fields["open_buy"],
            open_sell=fields["open_sell"],
            saturated=fields["saturated"],
        )
        current = self.ledger.entry(key)
        if pending["strict"]:
            allowed = [current]
        else:
            allowed = self.history.acceptable(key, pending["slot"] - DEBUG_LAG_SLOTS, current, ZERO_ENTRY)
        self.stats["debug reads"] += 1
        self.checker.expect(
            seen in allowed,
            f"cycle {self.cycle}: debug read of {key} (issued cycle {pending['cycle']}) returned {seen}, "
            f"expected {current}" + ("" if pending["strict"] else f" or one of {allowed[:-1]}"),
        )

    # SEQUENCES
    async def sweep(self, keys=None):
        await self.drain()
        if keys is None:
            if self.accounts * self.instruments <= 4096:
                keys = [(a, i) for a in range(self.accounts) for i in range(self.instruments)]
            else:
                keys = sorted(self.touched | set(self.hot_keys))
                keys += [self.random_report_key()[1:] for _ in range(64)]
        for key in keys:
            self.request_debug(key, strict=True)
        await self.debug_idle()

    async def traffic(self, cycles, debug_every=0):
        self.source.enabled = True
        for _ in range(cycles):
            if debug_every and self.rng.random() < 1 / debug_every and not self.debug_queue:
                self.request_debug(self.random_key(), strict=False)
            await self.step()

    async def restore(self, key, entry):
        await self.drain(extra_slots=0, settle=0)
        self.restore_queue.append((key, entry))
        start = self.cycle
        while self.restore_queue:
            await self.step()
            if self.cycle - start > 64:
                raise AssertionError("watchdog: restore never issued, o_restore_ready stayed low")

    def random_entry(self, extreme=False):
        rng = self.rng
        if extreme:
            position = rng.choice([POSITION_MIN, POSITION_MIN + 7, POSITION_MAX - 7, POSITION_MAX, 0])
            open_buy = rng.choice([0, 3, OPEN_MAX - 7, OPEN_MAX, rng.getrandbits(LEDGER_W)])
            open_sell = rng.choice([0, 3, OPEN_MAX - 7, OPEN_MAX, rng.getrandbits(LEDGER_W)])
        else:
            position = rng.randint(-100000, 100000)
            open_buy = rng.randint(0, 100000)
            open_sell = rng.randint(0, 100000)
        saturated = int(rng.random() < 0.1)
        return LedgerEntry(position=position, open_buy=open_buy, open_sell=open_sell, saturated=saturated)



async def start_bench(dut, name):
    bench = LedgerBench(dut, test_rng(name), config_from_env())
    await bench.start()
    return bench


# TESTS
@cocotb.test(timeout_time=600, timeout_unit="ms")
async def random_mixed(dut):
    """Random orders and reports on a few hot keys, limits at the edge of exposure, debug reads under traffic."""
    bench = await start_bench(dut, "random_mixed")
    await random_traffic_phases(bench, bench.hot_keys)
    bench.require("order passed", "long fail", "short fail", "hit 2", "hit 3", "hit 4", "overfill")
    bench.require("unknown report")
    bench.require_pairs(range(1, 4))
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def back_to_back(dut):
    """Two events on one key at distances 1 to 6 for every pair of kinds, with limits at the edge."""
    bench = await start_bench(dut, "back_to_back")
    rng = bench.rng
    key = bench.hot_keys[1]
    other_key = bench.hot_keys[2]
    bench.boundary_rate = 0.8
    bench.boundary_delta = 1
    kinds = ["buy", "sell", REPORT_PARTIAL, REPORT_FILL, REPORT_CANCEL, REPORT_ACK]
    stalling = AdvancePolicy(rng, stall=0.3, stall_after_read=0.8, stall_at_commit=0.5)

    def live_on_key():
        return [
            way.token
            for row in bench.orders.rows
            for way in row
            if way.valid and (way.account, way.instrument) == key
        ]

    for first in kinds:
        for second in kinds:
            for distance in range(1, 7):
                if first in ("buy", "sell") and second in ("buy", "sell") and distance < 4:
                    continue
                # Keep two or three open orders on the key
                bench.policy = never_stall
                bench.other_fail_rate = 0.0
                bench.boundary_rate = 0.0
                setup = []
                for sell in (0, 1, rng.getrandbits(1)):
                    if len(live_on_key()) + len(setup) // 4 < 3:
                        quantity = rng.randint(50, 500)
                        order = bench.random_order(key=key, sell=sell, quantity=quantity, token=rng.getrandbits(16))
                        setup += [order, None, None, None]
                bench.source = ScriptSource(setup)
                await bench.drain()

                bench.other_fail_rate = 0.05
                bench.boundary_rate = 0.8
                live = live_on_key()
                new_token = rng.getrandbits(16)

                def make(kind, is_first):
                    if kind in ("buy", "sell"):
                        token = new_token if is_first else rng.getrandbits(16)
                        return lambda: bench.random_order(key=key, sell=int(kind == "sell"), token=token)
                    choices = live if is_first or first not in ("buy", "sell") else live + [new_token] * 2
                    token = rng.choice(choices) if choices else new_token
                    return lambda: bench.random_report(token=token, report_type=kind)

                filler = []
                for _ in range(distance - 1):
                    if rng.random() < 0.4:
                        filler.append(lambda: bench.random_report(token=rng.choice(bench.token_pool)))
                    else:
                        filler.append(None)
                bench.source = ScriptSource([make(first, True)] + filler + [make(second, False)])
                bench.policy = rng.choice([never_stall, stalling])
                await bench.sweep([key, other_key])
    await bench.sweep()
    bench.require("order passed", "long fail", "short fail", "hit 1", "hit 2", "hit 3", "hit 4")
    bench.require_pairs(range(1, 5))
    bench.require("stall with read data due")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def saturation(dut):
    """Entries restored next to the 48-bit bounds, then driven over them by orders and reports."""
    bench = await start_bench(dut, "saturation")
    rng = bench.rng
    bench.large_quantity_rate = 0.6
    bench.boundary_rate = 0.2
    for _ in range(12):
        for key in bench.hot_keys:
            await bench.restore(key, bench.random_entry(extreme=True))
        bench.source = bench.random_source(order_rate=0.8, report_rate=0.8)
        bench.policy = rng.choice([never_stall, AdvancePolicy(rng)])
        await bench.traffic(600, debug_every=30)
        await bench.sweep(bench.hot_keys)
    await bench.sweep()
    bench.require("saturation event", "saturated order", "order passed", "restore")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def restore(dut):
    """Restores at quiet points, right after commits on the same key, followed at once by events on it."""
    bench = await start_bench(dut, "restore")
    rng = bench.rng
    for _ in range(40):
        bench.source = bench.random_source(order_rate=0.9, report_rate=0.9)
        bench.policy = AdvancePolicy(rng, stall=0.1, long_stall=0.0)
        await bench.traffic(rng.randint(20, 200))
        key = rng.choice(sorted(bench.touched) or bench.hot_keys)
        await bench.restore(key, bench.random_entry(extreme=rng.random() < 0.2))
        bench.request_debug(key, strict=True)
        await bench.debug_idle()
        bench.source = ScriptSource([lambda k=key: bench.random_order(key=k), None, lambda: bench.random_report()])
        await bench.drain()
        await bench.sweep([key])
    await bench.sweep()
    bench.require("restore", "order passed")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def restore_beside_event(dut):
    """A restore one cycle after restore ready, while an event that entered in that ready cycle is in flight."""
    bench = await start_bench(dut, "restore_beside_event")
    rng = bench.rng
    bench.source = bench.random_source()
    await bench.traffic(500)
    for _ in range(40):
        await bench.drain()
        key = rng.choice(bench.hot_keys)
        live = [w.token for row in bench.orders.rows for w in row if w.valid and (w.account, w.instrument) == key]
        if live and rng.random() < 0.5:
            report_type = rng.choice([REPORT_PARTIAL, REPORT_CANCEL])
            event = bench.random_report(token=rng.choice(live), report_type=report_type)
        else:
            event = bench.random_order(key=key)
        bench.policy = rng.choice([never_stall, AdvancePolicy(rng, stall=0.4, long_stall=0.0)])
        bench.source = RestoreRaceSource(bench, event)
        bench.restore_queue.append((key, bench.random_entry()))
        start = bench.cycle
        while bench.restore_queue:
            await bench.step()
            if bench.cycle - start > 64:
                raise AssertionError("watchdog: restore never issued")
        await bench.sweep([key])
        bench.source = bench.random_source()
        await bench.traffic(100)
    await bench.sweep()
    bench.require("restore beside event")
    bench.finish()


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Reset with the pipeline and a debug read busy, then a debug read and events right after initialisation."""
    bench = await start_bench(dut, "reset_mid_traffic")
    await reset_in_mid_traffic(bench, bench.hot_keys, strict_after=False)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def dont_care_inputs(dut):
    """Random bits in every input the ledger must ignore for the event at hand."""
    bench = await start_bench(dut, "dont_care_inputs")
    bench.noise = True
    bench.source = bench.random_source()
    await bench.traffic(6000, debug_every=40)
    await bench.sweep()
    bench.finish()
