from collections import deque

import cocotb

from oot_model import EMPTY_ROW, OpenOrderTable
from unit_common import (
    random_traffic_phases,
    reset_in_mid_traffic,
    DEBUG_LAG_SLOTS,
    EVENT_ORDER,
    EVENT_REPORT,
    OOT_WAY_VIEW,
    OOT_WAYS,
    QUANTITY_MAX,
    REPORT_ACK,
    REPORT_CANCEL,
    REPORT_FILL,
    REPORT_KEY,
    REPORT_PARTIAL,
    REPORT_REJECT,
    AdvancePolicy,
    History,
    RandomSource,
    ScriptSource,
    UnitBench,
    config_from_env,
    never_stall,
    test_rng,
)



class OotBench(UnitBench):
    data_stage = 5

    def __init__(self, dut, rng, config):
        super().__init__(dut, rng, config)
        self.sets = config["OPEN_ORDERS"] // OOT_WAYS
        self.model = OpenOrderTable(config["OPEN_ORDERS"])
        self.history = History()
        self.other_fail_rate = 0.15
        self.other_fail = False
        self.recent_orders = deque(maxlen=6)
        self.sample = {}
        self.report_weights = [15, 40, 20, 15, 10]
        self.use_hot_sets([0, 1, self.sets - 1, 37 % self.sets], tags_per_set=6)

    # TRAFFIC SHAPE
    def use_hot_sets(self, hot_sets, tags_per_set):
        tags = (1 << 16) // self.sets
        chosen = sorted({0, 1, 2, tags - 1} | set(range(3, 3 + max(0, tags_per_set - 4))))
        self.hot_sets = list(hot_sets)
        self.hot_tokens = [s + self.sets * tag for s in self.hot_sets for tag in chosen[:tags_per_set]]

    def token_in_set(self, set_index, tag):
        return set_index + self.sets * tag

    def random_order(self, token=None, quantity=None):
        rng = self.rng
        if token is None:
            token = rng.choice(self.hot_tokens) if rng.random() < 0.8 else rng.getrandbits(16)
        if quantity is None:
            choice = rng.random()
            if choice < 0.7:
                quantity = rng.randint(1, 1000)
            elif choice < 0.9:
                quantity = rng.randint(1, QUANTITY_MAX)
            else:
                quantity = QUANTITY_MAX
        instruments = self.config["INSTRUMENTS"]
        event = self.new_event(
            kind=EVENT_ORDER,
            sell=rng.getrandbits(1),
            account=rng.randrange(self.config["ACCOUNTS"]),
            instrument=rng.choice([0, instruments - 1, rng.randrange(instruments)]),
            token=token,
            quantity=quantity,
        )
        self.recent_orders.append(event)
        return event

    def known_leaves(self, token):
        entry = self.model.entry(token)
        if entry is not None:
            return entry.leaves
        for order in reversed(self.recent_orders):
            if order.token == token:
                return order.quantity
        return None

    def random_report(self, token=None, report_type=None):
        rng = self.rng
        if token is None:
            choice = rng.random()
            live = self.model.live_tokens()
            if choice < 0.35 and live:
                token = rng.choice(live)
            elif choice < 0.6 and self.recent_orders:
                token = rng.choice(self.recent_orders).token
            elif choice < 0.85:
                token = rng.choice(self.hot_tokens)
            else:
                token = rng.getrandbits(16)
        if report_type is None:
            report_type = rng.choices(
                [REPORT_ACK, REPORT_PARTIAL, REPORT_FILL, REPORT_CANCEL, REPORT_REJECT],
                weights=self.report_weights,
            )[0]
        leaves = self.known_leaves(token)
        if report_type in (REPORT_PARTIAL, REPORT_FILL) and leaves is not None:
            candidates = [1, leaves // 2, leaves - 1, leaves, leaves + 1, rng.randint(0, QUANTITY_MAX)]
            if report_type == REPORT_FILL:
                candidates += [leaves, leaves]
            quantity = min(max(rng.choice(candidates), 0), QUANTITY_MAX)
        else:
            quantity = rng.getrandbits(32)
        return self.new_event(kind=EVENT_REPORT, report_type=report_type, token=token, quantity=quantity)

    def random_source(self, order_rate=0.5, report_rate=0.6):
        return RandomSource(self.rng, self.random_order, self.random_report, order_rate, report_rate)

    # HOOKS FROM THE CYCLE LOOP
    def init_cycles(self):
        return self.sets

    def reset_model(self):
        self.model = OpenOrderTable(self.config["OPEN_ORDERS"])
        self.history.clear()
        self.recent_orders.clear()

    def drive_idle(self):
        dut = self.dut
        dut.i_advance.value = self.rng.getrandbits(1)
        dut.i_other_fail.value = 0
        dut.i_idle_pass.value = 0
        dut.i_debug_read.value = 0
        dut.i_debug_set.value = 0

    def drive_cycle(self, advance):
        dut = self.dut
        self.other_fail = self.rng.random() < self.other_fail_rate
        dut.i_other_fail.value = int(self.other_fail)
        dut.i_idle_pass.value = self.rng.getrandbits(1) if self.noise else 0
        self.drive_debug()

    def drive_debug_request(self, key, read):
        self.dut.i_debug_read.value = read
        if key is not None:
            self.dut.i_debug_set.value = key
        elif self.noise:
            self.dut.i_debug_set.value = self.rng.randrange(self.sets)

    def check_quiet_outputs(self):
        dut = self.dut
        for name in ("o_report_committed", "o_report_unknown", "o_report_overfill", "o_report_mismatch"):
            self.checker.expect(int(getattr(dut, name).value) == 0, f"cycle {self.cycle}: {name} before init")
        self.checker.expect(int(dut.o_debug_done.value) == 0, f"cycle {self.cycle}: o_debug_done before init")

    def check_cycle(self, advance):
        dut = self.dut
        sample = {
            name: int(getattr(dut, name).value)
            for name in (
                "o_s7_pass",
                "o_s7_duplicate",
                "o_s7_full",
                "o_s7_report_hit",
                "o_s7_report_leaves",
                "o_report_committed",
                "o_report_unknown",
                "o_report_overfill",
                "o_report_mismatch",
                "o_s5_report_key",
                "o_debug_done",
            )
        }
        self.sample = sample
        s5, s7 = self.pipe[1], self.pipe[3]
        report_commit = advance and s7 is not None and s7.kind == EVENT_REPORT
        if not report_commit:
            for name in ("o_report_committed", "o_report_unknown", "o_report_overfill", "o_report_mismatch"):
                self.checker.expect(
                    sample[name] == 0,
                    f"cycle {self.cycle}: {name} high without a report committing (s7 {s7}, advance {advance})",
                )
        if advance and (s7 is None or s7.kind != EVENT_ORDER):
            for name in ("o_s7_duplicate", "o_s7_full"):
                self.checker.expect(sample[name] == 0, f"cycle {self.cycle}: {name} high for s7 {s7}")
        if advance and s5 is not None and s5.kind == EVENT_REPORT:
            s5.s5_key = REPORT_KEY.unpack(sample["o_s5_report_key"])
        self.check_debug(sample["o_debug_done"])

    def commit(self, event):
        sample = self.sample
        where = f"cycle {self.cycle} slot {self.slot} {event}"
        set_index = self.model.set_of(event.token)
        self.note_touch(set_index, event)
        if event.kind == EVENT_ORDER:
            duplicate, full = self.model.order_check(event.token)
            expected_pass = not duplicate and not full and not self.other_fail
            self.checker.expect(
                sample["o_s7_duplicate"] == duplicate,
                f"{where}: o_s7_duplicate {sample['o_s7_duplicate']}, expected {int(duplicate)}",
            )
            if not duplicate:
                self.checker.expect(
                    sample["o_s7_full"] == full, f"{where}: o_s7_full {sample['o_s7_full']}, expected {int(full)}"
                )
            self.checker.expect(
                sample["o_s7_pass"] == expected_pass,
                f"{where}: verdict {sample['o_s7_pass']}, expected {int(expected_pass)}",
            )
            outcome = "duplicate" if duplicate else "full" if full else "other fail" if self.other_fail else "install"
            self.stats[outcome] += 1
            if expected_pass:
                self.model.install(event, self.slot)
                self.history.record(set_index, self.slot, self.model.row_view(set_index))
            return

        result = self.model.report(event, self.slot)
        self.checker.expect(
            sample["o_s7_report_hit"] == result.hit,
            f"{where}: o_s7_report_hit {sample['o_s7_report_hit']}, expected {int(result.hit)}",
        )
        if result.hit:
            self.checker.expect(
                sample["o_s7_report_leaves"] == result.leaves,
                f"{where}: o_s7_report_leaves {sample['o_s7_report_leaves']}, expected {result.leaves}",
            )
            key = event.s5_key
            seen = None if key is None else (key["sell"], key["account"], key["instrument"])
            self.checker.expect(seen == result.key, f"{where}: o_s5_report_key {seen}, expected {result.key}")
            self.history.record(set_index, self.slot, self.model.row_view(set_index))
        expected = {
            "o_report_committed": 1,
            "o_report_unknown": int(result.unknown),
            "o_report_overfill": int(result.overfill),
            "o_report_mismatch": int(result.mismatch),
        }
        for name, value in expected.items():
            self.checker.expect(sample[name] == value, f"{where}: {name} {sample[name]}, expected {value}")
        if result.hit:
            self.stats[f"hit {event.report_type}"] += 1
            self.stats["overfill"] += result.overfill
            self.stats["mismatch"] += result.mismatch
        elif self.model.find(event.token) is not None:
            self.stats["unknown in install window"] += 1
        else:
            self.stats["unknown"] += 1

    def compare_debug(self, pending):
        set_index = pending["key"]
        word = int(self.dut.o_debug_row.value)
        seen = []
        for way in range(OOT_WAYS):
            fields = OOT_WAY_VIEW.unpack(word >> (way * OOT_WAY_VIEW.width))
            seen.append(tuple(fields[name] for name, _, _ in OOT_WAY_VIEW.fields))
        seen = tuple(seen)
        current = self.model.row_view(set_index)
        if pending["strict"]:
            allowed = [current]
        else:
            allowed = self.history.acceptable(set_index, pending["slot"] - DEBUG_LAG_SLOTS, current, EMPTY_ROW)
        self.stats["debug reads"] += 1
        self.checker.expect(
            seen in allowed,
            f"cycle {self.cycle}: debug read of set {set_index} (issued cycle {pending['cycle']}) "
            f"returned {seen}, "
            f"expected {allowed[-1]}" + ("" if pending["strict"] else f" or one of {allowed[:-1]}"),
        )

    # SEQUENCES
    async def sweep(self, sets=None):
        await self.drain()
        for set_index in range(self.sets) if sets is None else sets:
            self.request_debug(set_index, strict=True)
        await self.debug_idle()

    async def traffic(self, cycles, debug_every=0):
        self.source.enabled = True
        for _ in range(cycles):
            if debug_every and self.rng.random() < 1 / debug_every and not self.debug_queue:
                self.request_debug(self.rng.choice(self.hot_sets + [self.rng.randrange(self.sets)]), strict=False)
            await self.step()


async def start_bench(dut, name):
    bench = OotBench(dut, test_rng(name), config_from_env())
    await bench.start()
    return bench


# TESTS
@cocotb.test(timeout_time=400, timeout_unit="ms")
async def random_mixed(dut):
    """Random orders and reports on a few hot sets, normal and dense, with debug reads under traffic."""
    bench = await start_bench(dut, "random_mixed")
    await random_traffic_phases(bench, bench.hot_sets)
    bench.require("install", "duplicate", "full", "unknown in install window", "overfill", "mismatch")
    bench.require_pairs(range(1, 5))
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def back_to_back(dut):
    """Two events on one set at distances 1 to 6, for every pair of kinds, with the set one, three or four full."""
    bench = await start_bench(dut, "back_to_back")
    rng = bench.rng
    target = 5 % bench.sets
    other = (target + 9) % bench.sets
    next_tag = iter(range(1, 1 << 30))
    tags = (1 << 16) // bench.sets

    def fresh_token():
        return bench.token_in_set(target, next(next_tag) % tags)

    def live_tokens():
        return [way.token for way in bench.model.rows[target] if way.valid]

    kinds = ["order", REPORT_ACK, REPORT_PARTIAL, REPORT_FILL, REPORT_CANCEL]
    stalling = AdvancePolicy(rng, stall=0.3, stall_after_read=0.8, stall_at_commit=0.5)
    for first in kinds:
        for second in kinds:
            for distance in range(1, 7):
                if first == "order" and second == "order" and distance < 4:
                    continue
                for fill_level in (1, 3, 4):
                    # Set up the target set with exactly fill_level entries
                    bench.other_fail_rate = 0.0
                    bench.policy = never_stall
                    setup = [bench.random_report(token=t, report_type=REPORT_CANCEL) for t in live_tokens()]
                    for _ in range(fill_level):
                        order = bench.random_order(token=fresh_token(), quantity=rng.randint(10, 100))
                        setup += [order, None, None, None]
                    bench.source = ScriptSource(setup)
                    await bench.drain()

                    # The pair under test
                    bench.other_fail_rate = 0.1
                    live = live_tokens()
                    order_token = fresh_token()
                    second_order_token = rng.choice([order_token, fresh_token()])

                    def make(kind, is_first):
                        if kind == "order":
                            token = order_token if is_first else second_order_token
                            return lambda: bench.random_order(token=token)
                        if is_first:
                            token = rng.choice(live)
                        else:
                            choices = live + [order_token] * (3 if first == "order" else 1)
                            token = rng.choice(choices)
                        return lambda: bench.random_report(token=token, report_type=kind)

                    filler = []
                    for _ in range(distance - 1):
                        if rng.random() < 0.4:
                            filler.append(lambda: bench.random_report(token=bench.token_in_set(other, 1)))
                        else:
                            filler.append(None)
                    bench.source = ScriptSource([make(first, True)] + filler + [make(second, False)])
                    bench.policy = rng.choice([never_stall, stalling])
                    await bench.sweep([target])
    await bench.sweep()
    bench.require("install", "full", "duplicate", "unknown in install window", "hit 1", "hit 2", "hit 3", "hit 4")
    bench.require_pairs(range(1, 5))
    bench.require("stall with read data due")
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def full_and_duplicate(dut):
    """Eight tokens on each of two sets, so sets stay full and tokens repeat."""
    bench = await start_bench(dut, "full_and_duplicate")
    bench.use_hot_sets([3, 4], tags_per_set=8)
    bench.report_weights = [40, 40, 10, 5, 5]
    bench.source = bench.random_source(order_rate=0.9, report_rate=0.5)
    await bench.traffic(10000, debug_every=50)
    await bench.sweep()
    bench.require("install", "duplicate", "full")
    bench.finish()


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def reset_mid_traffic(dut):
    """Reset with the pipeline and a debug read busy, then a debug read and events right after initialisation."""
    bench = await start_bench(dut, "reset_mid_traffic")
    await reset_in_mid_traffic(bench, bench.hot_sets, strict_after=True)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def dont_care_inputs(dut):
    """Random bits in every field an event does not use, and a random verdict while no order is at stage 7."""
    bench = await start_bench(dut, "dont_care_inputs")
    bench.noise = True
    bench.source = bench.random_source()
    await bench.traffic(6000, debug_every=40)
    await bench.sweep()
    bench.finish()
