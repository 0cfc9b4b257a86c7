import os
import random
from collections import Counter, deque
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge

# EVENT KINDS AND REPORT TYPES
EVENT_NONE = 0
EVENT_ORDER = 1
EVENT_REPORT = 2

REPORT_ACK = 1
REPORT_PARTIAL = 2
REPORT_FILL = 3
REPORT_CANCEL = 4
REPORT_REJECT = 5
REPORT_NAMES = {1: "ack", 2: "partial", 3: "fill", 4: "cancel", 5: "reject"}

# WIDTHS AND LIMITS
OOT_WAYS = 4
TOKEN_W = 16
QUANTITY_W = 32
LEDGER_W = 48
QUANTITY_MAX = (1 << QUANTITY_W) - 1
ROOM_W = LEDGER_W + 2

# TIMING RULES
INSTALL_WINDOW = 4
DEBUG_READ_CYCLES = 16
DEBUG_LAG_SLOTS = 4


class Layout:
    """Bit layout of a packed struct, fields listed from the most significant."""

    def __init__(self, *fields):
        self.width = sum(width for _, width in fields)
        self.fields = []
        low = self.width
        for name, width in fields:
            low -= width
            self.fields.append((name, low, width))

    def pack(self, values):
        word = 0
        for name, low, width in self.fields:
            word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << low
        return word

    def unpack(self, word):
        return {name: (word >> low) & ((1 << width) - 1) for name, low, width in self.fields}


EVENT = Layout(
    ("kind", 2),
    ("report_type", 3),
    ("sell", 1),
    ("account", 8),
    ("instrument", 16),
    ("token", TOKEN_W),
    ("quantity", QUANTITY_W),
)
REPORT_KEY = Layout(("sell", 1), ("account", 8), ("instrument", 16))
OOT_WAY_VIEW = Layout(
    ("valid", 1),
    ("acked", 1),
    ("sell", 1),
    ("account", 8),
    ("instrument", 16),
    ("token", TOKEN_W),
    ("leaves", QUANTITY_W),
    ("filled", QUANTITY_W),
)
LEDGER_ENTRY = Layout(
    ("saturated", 1),
    ("position", LEDGER_W),
    ("open_buy", LEDGER_W),
    ("open_sell", LEDGER_W),
)


def to_signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


@dataclass
class Event:
    kind: int
    report_type: int = 0
    sell: int = 0
    account: int = 0
    instrument: int = 0
    token: int = 0
    quantity: int = 0
    serial: int = 0
    word: int = 0
    s5_key: object = None
    driven_key: object = None
    rooms: object = None

    def __str__(self):
        if self.kind == EVENT_ORDER:
            side = "sell" if self.sell else "buy"
            return (
                f"#{self.serial} order {side} token {self.token:#06x} acct {self.account} "
                f"inst {self.instrument} qty {self.quantity}"
            )
        return (
            f"#{self.serial} {REPORT_NAMES.get(self.report_type, '?')} token {self.token:#06x} "
            f"qty {self.quantity}"
        )


def event_word(event, rng=None):
    """Packs an event; with rng, fields the event does not use carry random bits."""
    if event is None:
        if rng is None:
            return 0
        return EVENT.pack({"kind": EVENT_NONE}) | rng.getrandbits(EVENT.width - 2)
    values = dict(
        kind=event.kind,
        report_type=event.report_type,
        sell=event.sell,
        account=event.account,
        instrument=event.instrument,
        token=event.token,
        quantity=event.quantity,
    )
    if rng is not None:
        if event.kind == EVENT_ORDER:
            values["report_type"] = rng.getrandbits(3)
        else:
            values["sell"] = rng.getrandbits(1)
            values["account"] = rng.getrandbits(8)
            values["instrument"] = rng.getrandbits(16)
    return EVENT.pack(values)


class RandomSource:
    """Plays the slot merge of the ingress: orders four slots apart, reports through a three-deep queue."""

    def __init__(self, rng, make_order, make_report, order_rate=0.6, report_rate=0.5):
        self.rng = rng
        self.make_order = make_order
        self.make_report = make_report
        self.order_rate = order_rate
        self.report_rate = report_rate
        self.enabled = True
        self.pending_reports = 0
        self.cycles_since_report = 2
        self.slots_since_order = 4

    def next(self, ready):
        event = None
        if ready:
            self.slots_since_order += 1
            if (
                self.enabled
                and self.slots_since_order >= INSTALL_WINDOW
                and self.rng.random() < self.order_rate
            ):
                self.slots_since_order = 0
                event = self.make_order()
            elif self.pending_reports:
                self.pending_reports -= 1
                event = self.make_report()

        # Report arrivals, at most one per two cycles whether or not the pipeline moves
        self.cycles_since_report += 1
        if (
            self.enabled
            and self.cycles_since_report >= 2
            and self.pending_reports < 3
            and self.rng.random() < self.report_rate
        ):
            self.pending_reports += 1
            self.cycles_since_report = 0
        return event

    def idle(self):
        return self.pending_reports == 0


class ScriptSource:
    """Feeds a fixed list of slots, one per ready cycle; callables are evaluated when their slot comes."""

    def __init__(self, slots):
        self.slots = deque(slots)
        self.enabled = True

    def next(self, ready):
        if not ready or not self.slots:
            return None
        item = self.slots.popleft()
        return item() if callable(item) else item

    def idle(self):
        return not self.slots


class AdvancePolicy:
    """Random stalls, denser in the cycle after a table read and at commit, with occasional long runs."""

    def __init__(self, rng, stall=0.2, stall_after_read=0.5, stall_at_commit=0.3, long_stall=0.005):
        self.rng = rng
        self.stall = stall
        self.stall_after_read = stall_after_read
        self.stall_at_commit = stall_at_commit
        self.long_stall = long_stall
        self.stall_run = 0

    def __call__(self, pipe, data_stage):
        if self.stall_run:
            self.stall_run -= 1
            return 0
        if self.rng.random() < self.long_stall:
            self.stall_run = self.rng.randint(4, 20)
            return 0
        probability = self.stall
        if pipe[data_stage - 4] is not None:
            probability = max(probability, self.stall_after_read)
        if pipe[3] is not None:
            probability = max(probability, self.stall_at_commit)
        return 0 if self.rng.random() < probability else 1


def never_stall(pipe, data_stage):
    return 1


class History:
    """Values of table entries after each commit, for debug reads that may lag the commit sequence."""

    def __init__(self, span=256):
        self.span = span
        self.values = {}

    def record(self, key, slot, value):
        entries = self.values.setdefault(key, [])
        entries.append((slot, value))
        while len(entries) > 2 and entries[1][0] < slot - self.span:
            del entries[0]

    def acceptable(self, key, first_slot, current, reset_value):
        entries = self.values.get(key, [])
        older = [value for slot, value in entries if slot <= first_slot]
        allowed = [older[-1] if older else reset_value]
        allowed += [value for slot, value in entries if slot > first_slot]
        allowed.append(current)
        return allowed

    def clear(self):
        self.values.clear()


class Checker:
    """Collects mismatches and keeps a short cycle trace for the first one."""

    def __init__(self, log, limit=8):
        self.log = log
        self.limit = limit
        self.errors = []
        self.trace = deque(maxlen=14)

    def note(self, line):
        self.trace.append(line)

    def expect(self, condition, message):
        if condition:
            return
        if not self.errors:
            self.log.error("trace before the first mismatch:\n  " + "\n  ".join(self.trace))
        self.errors.append(message)
        self.log.error(message)
        if len(self.errors) >= self.limit:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


def test_rng(name):
    return random.Random(f"{cocotb.RANDOM_SEED}-{name}")


def config_from_env():
    return {
        name: int(os.environ.get(f"PRG_{name}", default))
        for name, default in (("ACCOUNTS", 4), ("INSTRUMENTS", 256), ("OPEN_ORDERS", 512))
    }


class UnitBench:
    """Clock, reset, the event pipeline of stages 4 to 7 and the cycle loop shared by both units."""

    data_stage = 5
    max_cycles = 400000

    def __init__(self, dut, rng, config):
        self.dut = dut
        self.rng = rng
        self.config = config
        self.checker = Checker(dut._log)
        self.stats = Counter()
        self.source = ScriptSource([])
        self.policy = AdvancePolicy(rng)
        self.noise = False
        self.pipe = [None, None, None, None]
        self.pipe_words = [0, 0, 0, 0]
        self.cycle = 0
        self.slot = 0
        self.serial = 0
        self.init_done = False
        self.debug_queue = deque()
        self.debug_pending = None
        self.last_commit_slot = 0
        self.init_cycle = 0
        self.last_touch = {}

    # CLOCK AND RESET
    async def start(self):
        # Reset is driven from time zero, before the first clock edge
        self.dut.i_rst_n.value = 0
        self.drive_idle()
        self.drive_pipe()
        Clock(self.dut.i_clk, 10, unit="ns").start(start_high=False)
        await self.reset(4)

    async def reset(self, cycles, interrupt_init=0):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        self.drive_idle()
        self.drive_pipe()
        await RisingEdge(dut.i_clk)
        self.pipe = [None, None, None, None]
        self.pipe_words = [0, 0, 0, 0]
        self.debug_queue.clear()
        self.debug_pending = None
        self.last_touch.clear()
        self.reset_model()
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.drive_idle()
            self.drive_pipe()
        await FallingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        self.init_done = False
        if interrupt_init:
            # A second reset part way through the initialisation sweep
            for _ in range(interrupt_init):
                await self.step()
            await self.reset(cycles)
            return
        await self.wait_init()

    async def wait_init(self):
        limit = self.init_cycles() + 64
        if limit > 4096:
            # Long sweeps are waited out in the simulator; outputs are checked from the last cycles on
            self.dut.i_advance.value = 1
            await First(RisingEdge(self.dut.o_init_done), ClockCycles(self.dut.i_clk, limit - 64))
        for _ in range(limit):
            await self.step()
            if self.init_done:
                return
        raise AssertionError(f"o_init_done not seen within {limit} cycles of reset")

    def drive_pipe(self):
        dut = self.dut
        for stage, word in enumerate(self.pipe_words, start=4):
            getattr(dut, f"i_event_s{stage}").value = word

    def new_event(self, **fields):
        self.serial += 1
        event = Event(serial=self.serial, **fields)
        event.word = event_word(event, self.rng if self.noise else None)
        return event

    # CYCLE LOOP
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        if self.cycle > self.max_cycles:
            raise AssertionError(f"watchdog: {self.max_cycles} cycles exceeded")
        self.drive_pipe()
        if self.init_done:
            advance = self.policy(self.pipe, self.data_stage)
        else:
            advance = self.rng.getrandbits(1)
        dut.i_advance.value = advance
        self.drive_cycle(advance)
        await ReadOnly()

        if not self.init_done:
            self.init_done = bool(dut.o_init_done.value)
            self.check_quiet_outputs()
            if not self.init_done:
                return
            self.init_cycle = self.cycle
        self.checker.expect(
            bool(dut.o_init_done.value), f"cycle {self.cycle}: o_init_done dropped after initialisation"
        )
        self.check_cycle(advance)
        self.checker.note(self.trace_line(advance))
        if advance:
            self.slot += 1
            if self.pipe[3] is not None:
                self.commit(self.pipe[3])
                self.last_commit_slot = self.slot
            # The ingress cannot place an event in the first two cycles after initialisation
            entering = self.source.next(True) if self.cycle >= self.init_cycle + 2 else None
            self.pipe = [entering] + self.pipe[:3]
            word = entering.word if entering else event_word(None, self.rng if self.noise else None)
            self.pipe_words = [word] + self.pipe_words[:3]
        else:
            self.source.next(False)
            if self.pipe[self.data_stage - 4] is not None:
                self.stats["stall with read data due"] += 1

    def trace_line(self, advance):
        stages = " | ".join(str(event) if event else "-" for event in self.pipe)
        return f"cycle {self.cycle} slot {self.slot} advance {advance}: s4..s7 = {stages}"

    async def drain(self, extra_slots=6, settle=3):
        """Stops new events and runs until the pipeline and its writes are empty."""
        self.source.enabled = False
        start = self.cycle
        while True:
            if all(event is None for event in self.pipe) and self.source.idle():
                if self.slot - self.last_commit_slot >= extra_slots:
                    break
            await self.step()
            if self.cycle - start > 4000:
                raise AssertionError("watchdog: pipeline did not drain")
        for _ in range(settle):
            await self.step()

    # DEBUG READS
    def request_debug(self, key, strict):
        self.debug_queue.append((key, strict))

    async def debug_idle(self):
        limit = self.cycle + 40 * (len(self.debug_queue) + 2)
        while self.debug_queue or self.debug_pending is not None:
            await self.step()
            if self.cycle > limit:
                raise AssertionError("watchdog: debug reads stuck")

    def drive_debug(self):
        if self.debug_pending is None and self.debug_queue and self.debug_allowed():
            key, strict = self.debug_queue.popleft()
            self.debug_pending = dict(key=key, strict=strict, cycle=self.cycle, slot=self.slot)
            self.drive_debug_request(key, 1)
        else:
            key = self.debug_pending["key"] if self.debug_pending else None
            self.drive_debug_request(key, 0)

    def debug_allowed(self):
        return self.init_done and self.cycle > self.init_cycle

    def check_debug(self, done):
        pending = self.debug_pending
        if done:
            if pending is None:
                self.checker.expect(False, f"cycle {self.cycle}: o_debug_done without a pending read")
                return
            if pending["cycle"] == self.cycle:
                self.checker.expect(False, f"cycle {self.cycle}: o_debug_done in the cycle of its request")
                return
            self.compare_debug(pending)
            self.debug_pending = None
        elif pending is not None and self.cycle - pending["cycle"] >= DEBUG_READ_CYCLES:
            self.checker.expect(
                False,
                f"cycle {self.cycle}: debug read of {pending['key']} issued in cycle "
                f"{pending['cycle']} not done within {DEBUG_READ_CYCLES} cycles",
            )
            self.debug_pending = None

    def note_touch(self, key, event):
        """Counts pairs of events on one entry by kind and slot distance."""
        kind = "order" if event.kind == EVENT_ORDER else "report"
        last = self.last_touch.get(key)
        if last is not None and self.slot - last[0] <= INSTALL_WINDOW:
            self.stats[f"{last[1]} then {kind} {self.slot - last[0]} apart"] += 1
        self.last_touch[key] = (self.slot, kind)

    def require_pairs(self, distances):
        names = [f"{first} then {second} {distance} apart"
                 for first in ("order", "report") for second in ("order", "report") for distance in distances
                 if first == "report" or second == "report" or distance >= INSTALL_WINDOW]
        self.require(*names)

    # RESULT
    def require(self, *names):
        missing = [name for name in names if not self.stats[name]]
        assert not missing, f"stimulus never produced: {missing}"

    def finish(self):
        self.dut._log.info("coverage: " + ", ".join(f"{k} {v}" for k, v in sorted(self.stats.items())))
        self.checker.finish()


async def reset_in_mid_traffic(bench, targets, strict_after):
    """Reset three times with the pipeline and a debug read busy, each followed by a debug read
    of another target right after initialisation, then traffic and a final sweep."""
    for _ in range(3):
        bench.source = bench.random_source(order_rate=0.8, report_rate=0.8)
        await bench.traffic(bench.rng.randint(800, 1600), debug_every=20)
        bench.request_debug(targets[0], strict=False)
        while bench.debug_pending is None:
            await bench.step()
        await bench.reset(bench.rng.randint(1, 6), interrupt_init=bench.rng.choice([0, 0, 1, 7, 40]))
        bench.request_debug(targets[1], strict=strict_after)
        await bench.traffic(1)
    await bench.traffic(1500, debug_every=20)
    await bench.sweep()
    bench.finish()


async def random_traffic_phases(bench, hot_targets):
    """Normal traffic with debug reads, then dense traffic without stalls, then dense traffic with
    stalls packed after reads and at commit, each followed by a sweep."""
    bench.source = bench.random_source()
    await bench.traffic(8000, debug_every=40)
    await bench.sweep(hot_targets)

    bench.source = bench.random_source(order_rate=1.0, report_rate=1.0)
    bench.policy = never_stall
    await bench.traffic(3000)
    await bench.sweep(hot_targets)

    bench.source = bench.random_source(order_rate=1.0, report_rate=1.0)
    bench.policy = AdvancePolicy(bench.rng, stall=0.3, stall_after_read=0.7, stall_at_commit=0.5, long_stall=0.01)
    await bench.traffic(8000, debug_every=30)
    await bench.sweep()

