"""Transaction model of the gate, stepped once per clock cycle from what the port monitor saw."""

from bisect import bisect_left
from collections import deque
from dataclasses import dataclass, field, replace
from typing import NamedTuple, Optional

from .records import (
    ACCT_DATA_WORDS,
    COUNTER_ADDRESSES,
    DEBUG_LEDGER_DONE,
    DEBUG_OOT_DONE,
    DEBUG_READ_CYCLES,
    DEFAULT_WINDOW_LENGTH,
    FULL_STROBE,
    ID_VALUE,
    INST_DATA_WORDS,
    LEDGER_DATA_FIELDS,
    LEDGER_DATA_WORDS,
    MASK16,
    MASK32,
    MASK48,
    OOT_WAYS,
    OOT_WORDS_PER_WAY,
    ORDER_LENGTH,
    REPORT_BEATS,
    REPORT_LENGTH,
    SIDE_BUY,
    SIDE_SELL,
    STATUS_ACTIVE_BANK,
    STATUS_COMMIT_BUSY,
    STATUS_INIT_DONE,
    STATUS_KILL_ACTIVE,
    STATUS_SATURATION_SEEN,
    VERSION,
    Reason,
    Reg,
    ReportType,
    Resp,
    decode_order,
    decode_report,
    rejected_counter,
    reject_beat,
    reports_counter,
    strobe_mask,
    to_signed,
    word_address,
)

LATENCY = 12
SLOT_STAGE = 3
WINDOW_STAGE = 4
COMMIT_DELAY = 4
UNKNOWN_WINDOW = 4
REPORT_QUEUE_LIMIT = 3
REPORT_SLOT_BOUND = 3
REFILL_WINDOWS_MAX = 65535
INIT_SLACK = 64
STATUS_SETTLE = 4
READ_SAMPLE_DELAY = 1  # a read samples the registers in the cycle after its AR handshake
READ_LATENCY = 2  # RVALID rises this many cycles after the AR handshake
STATUS_FIELDS = 0x1F
DEBUG_STATUS_FIELDS = DEBUG_LEDGER_DONE | DEBUG_OOT_DONE

POSITION_MAX = (1 << 47) - 1
POSITION_MIN = -(1 << 47)
OPEN_MAX = MASK48
WINDOW_MASK = MASK48
ANY_RESP = frozenset((Resp.OKAY, Resp.SLVERR))
OKAY_ONLY = frozenset((Resp.OKAY,))
SLVERR_ONLY = frozenset((Resp.SLVERR,))


class InstLimits(NamedTuple):
    max_quantity: int = 0
    collar: int = 0
    long_limit: int = 0
    short_limit: int = 0


class AcctLimits(NamedTuple):
    max_notional: int = 0
    depth: int = 0
    refill: int = 0


class RefEntry(NamedTuple):
    price: int = 0
    valid: bool = False
    halt: bool = False


@dataclass
class LedgerEntry:
    position: int = 0
    open_buy: int = 0
    open_sell: int = 0
    saturated: bool = False

    def copy(self):
        return LedgerEntry(self.position, self.open_buy, self.open_sell, self.saturated)


@dataclass
class OotEntry:
    token: int
    account: int
    instrument: int
    side: int
    quantity: int
    leaves: int
    filled: int = 0
    acked: bool = False
    install_slot: int = 0

    def view(self):
        """The fields the table stores, so two ways compare as the hardware would see them."""
        return (self.token, self.account, self.instrument, self.side, self.leaves, self.filled, self.acked)

    def words(self):
        head = 1 << 31 | int(self.acked) << 30 | int(self.side == SIDE_SELL) << 29
        head |= (self.account & 0xFF) << 16 | self.token
        return [head, self.instrument, self.leaves & MASK32, self.filled & MASK32]


REPORT_KINDS = {
    ReportType.ACK: "ack",
    ReportType.PARTIAL_FILL: "partial_fill",
    ReportType.FILL: "fill",
    ReportType.CANCEL: "cancel",
    ReportType.REJECT: "reject",
}


class CommitRecord(NamedTuple):
    """What one slot's commit did to the ledger, the open-order table and the rate buckets, as the model applied it."""

    slot: int  # ready-cycle index of the commit
    cycle: int
    oot_read_cycle: int
    ledger_read_cycle: int
    kind: str  # order_pass, order_reject, ack, partial_fill, fill, cancel, reject or unknown
    key: Optional[tuple]
    set: int
    reason: Optional[int]
    ledger: Optional[LedgerEntry]  # None when the commit does not write the ledger
    oot: Optional[list]  # four ways, None for a free way; None when the commit does not write the row
    event: object  # the Order or Report that committed
    account_bucket: Optional[tuple] = None  # (level, last window) written to the order's account; None when unwritten
    global_bucket: Optional[tuple] = None  # (level, last window) written to the global bucket


@dataclass
class Cycle:
    """Port values of one clock cycle, sampled after the clock edge has settled."""

    rst_n: int = 1
    order_valid: int = 0
    order_ready: int = 0
    order_data: int = 0
    order_last: int = 0
    report_valid: int = 0
    report_ready: int = 0
    report_data: int = 0
    report_last: int = 0
    fwd_valid: int = 0
    fwd_ready: int = 0
    fwd_data: int = 0
    fwd_last: int = 0
    rej_valid: int = 0
    rej_ready: int = 0
    rej_data: int = 0
    rej_last: int = 0
    refp_valid: int = 0
    refp_ready: int = 0
    refp_instrument: int = 0
    refp_price: int = 0
    refp_price_valid: int = 0
    refp_halt: int = 0
    kill: int = 0
    csr_write: Optional[tuple] = None  # (address, data, resp) in the first BVALID cycle
    csr_write_strobe: int = FULL_STROBE  # WSTRB of that write
    csr_read_issue: Optional[int] = None  # address at the AR handshake
    csr_read_valid: int = 0  # RVALID
    csr_read_done: Optional[tuple] = None  # (data, resp) at the R handshake
    csr_handshake_outputs: int = 0  # OR of awready, wready, bvalid, arready, rvalid


class Order:
    __slots__ = (
        "seq",
        "t",
        "cycle0",
        "beat0",
        "fields",
        "beats",
        "bad",
        "code",
        "slot",
        "slot_cycle",
        "inst",
        "acct",
        "ref",
        "window",
        "global_rate",
        "out_cycle",
        "stage4_cycle",
    )

    def __init__(self, seq, t, cycle, beat0):
        self.seq = seq
        self.t = t
        self.cycle0 = cycle
        self.beat0 = beat0
        self.fields = decode_order(beat0)
        self.beats = []
        self.bad = False
        self.code = None
        self.slot = None
        self.slot_cycle = None
        self.inst = None
        self.acct = None
        self.ref = None
        self.window = None
        self.global_rate = None
        self.out_cycle = None
        self.stage4_cycle = None

    def __repr__(self):
        f = self.fields
        return (
            f"order#{self.seq}(t={self.t} acct={f.account} inst={f.instrument} side={f.side} "
            f"token={f.token:#06x} qty={f.quantity} price={f.price} beats={len(self.beats)})"
        )


class Report:
    __slots__ = ("seq", "fields", "accept_cycle", "eligible_ready", "slot", "slot_cycle", "distance", "unknown")

    def __init__(self, seq, fields, accept_cycle, eligible_ready):
        self.seq = seq
        self.fields = fields
        self.accept_cycle = accept_cycle
        self.eligible_ready = eligible_ready
        self.slot = None
        self.slot_cycle = None
        self.distance = None
        self.unknown = False

    def __repr__(self):
        f = self.fields
        return f"report#{self.seq}(type={f.kind} token={f.token:#06x} qty={f.quantity} accepted={self.accept_cycle})"


class PendingRead:
    __slots__ = ("address", "sample_cycle", "evaluate", "time", "window", "start")

    def __init__(self, address, sample_cycle, evaluate, time, window, start=None):
        self.address = address
        self.sample_cycle = sample_cycle
        self.evaluate = evaluate
        self.time = time
        self.window = window
        self.start = start


@dataclass
class Stats:
    orders: int = 0
    forwarded: int = 0
    rejected: int = 0
    reports: int = 0
    malformed_reports: int = 0
    latency_cycles: dict = field(default_factory=dict)
    latency_ready: dict = field(default_factory=dict)
    latency_pass: dict = field(default_factory=dict)
    latency_reject: dict = field(default_factory=dict)
    ready_cycles: int = 0
    cycles_after_init: int = 0
    order_beats: int = 0
    report_wait_max: int = 0
    report_commit_max: int = 0
    init_cycles: Optional[int] = None
    reads_checked: int = 0
    reads_skipped: int = 0
    refp_stall_cycles: int = 0
    order_stall_cycles: int = 0
    stall_stages: dict = field(default_factory=dict)
    report_stall_cycles: int = 0
    reject_codes: dict = field(default_factory=dict)
    cycles_outputs_ready: int = 0
    tready_drops: int = 0
    output_stall_cycles: int = 0
    debug_clear_seen: int = 0

    def add(self, table, value):
        table[value] = table.get(value, 0) + 1

    @staticmethod
    def spread(table):
        values = sorted(table.items())
        total = sum(table.values())
        if not total:
            return "none"
        marks = {}
        seen = 0
        for value, count in values:
            seen += count
            for name, fraction in (("median", 0.5), ("p90", 0.9), ("p99", 0.99)):
                if name not in marks and seen >= fraction * total:
                    marks[name] = value
        return f"min {values[0][0]}, median {marks['median']}, p90 {marks['p90']}, p99 {marks['p99']}, max {values[-1][0]}"

    def summary(self):
        def fmt(table):
            return ", ".join(f"{k}:{v}" for k, v in sorted(table.items())) or "none"

        lines = [
            f"orders {self.orders} (forwarded {self.forwarded}, rejected {self.rejected}), "
            f"reports committed {self.reports}, malformed reports {self.malformed_reports}",
            f"latency in ready cycles {{{fmt(self.latency_ready)}}} (passed {{{fmt(self.latency_pass)}}}, "
            f"rejected {{{fmt(self.latency_reject)}}})",
            f"latency in clock cycles {self.spread(self.latency_cycles)}",
            f"order beats {self.order_beats} in {self.cycles_after_init} cycles after init "
            f"({self.ready_cycles} ready cycles), valid without ready: orders {self.order_stall_cycles} cycles, "
            f"reports {self.report_stall_cycles} cycles",
            f"report slot wait max {self.report_wait_max} ready cycles, accept to commit max "
            f"{self.report_commit_max} ready cycles",
            "reject reasons {"
            + ", ".join(f"{Reason(k).name}:{v}" for k, v in sorted(self.reject_codes.items()))
            + "}",
            f"init {self.init_cycles} cycles, CSR reads checked {self.reads_checked} "
            f"(volatile skipped {self.reads_skipped}), side-port stall cycles {self.refp_stall_cycles}",
        ]
        return "\n".join(lines)


def refill_level(level, last, depth, refill, window):
    return min(depth, level + min(window - last, REFILL_WINDOWS_MAX) * refill)


class GateModel:
    def __init__(self, accounts, instruments, open_orders, log=None, stop_on_error=False):
        self.accounts = accounts
        self.instruments = instruments
        self.open_orders = open_orders
        self.sets = open_orders // OOT_WAYS
        self.log = log
        self.stop_on_error = stop_on_error
        self.errors = []
        self.notes = []
        self.stats = Stats()
        self.cycle = -1
        self.ready_index = 0
        self.reset_seen = False
        self.prev = None
        self.order_seq = 0
        self.report_seq = 0
        self.listeners = []
        self.commit_hooks = []
        self._reset_state()

    # STATE

    def _reset_state(self):
        self.init_done_cycle = None
        self.time_base = self.cycle + 1
        self.reset_end = self.cycle + 1
        self.win_c = 0
        self.win_w = 0
        self.regs = {
            Reg.CONTROL: 0,
            Reg.ACCOUNT_KILL_LO: 0,
            Reg.ACCOUNT_KILL_HI: 0,
            Reg.WINDOW_LENGTH: DEFAULT_WINDOW_LENGTH,
            Reg.GLOBAL_RATE: 0,
            Reg.REF_PRICE: 0,
            Reg.REF_FLAGS: 0,
            Reg.LEDGER_KEY: 0,
            Reg.OOT_SET: 0,
        }
        for i in range(INST_DATA_WORDS):
            self.regs[Reg.INST_DATA0 + 4 * i] = 0
        for i in range(ACCT_DATA_WORDS):
            self.regs[Reg.ACCT_DATA0 + 4 * i] = 0
        self.ledger_data = [0] * LEDGER_DATA_WORDS
        self.ledger_outcomes = None  # load cycle: (words, written byte masks) if the last read loaded then
        self.ledger_data_checks = {}  # sample cycle of a LEDGER_DATA read: (read cycle, load cycle: value)
        self.oot_data = None
        self.inst_banks = [[InstLimits()] * self.instruments for _ in range(2)]
        self.acct_banks = [[AcctLimits()] * self.accounts for _ in range(2)]
        self.active_bank = 0
        self.ref = [RefEntry()] * self.instruments
        self.ledger = {}
        self.oot = [[None] * OOT_WAYS for _ in range(self.sets)]
        self.buckets = {}
        self.global_bucket = (0, 0)
        self.counters = dict.fromkeys(COUNTER_ADDRESSES, 0)
        self.commit_cycle = None
        self.busy_known_clear = True
        self.ledger_read_cycle = None
        self.oot_read_cycle = None
        self.debug_done_seen = {}
        self.debug_unsure_commands = []
        self.unsure_responses = {}
        self.saturation_seen = False
        self.saturation_cycle = None
        self.restored_keys = set()
        self.restored_saturated = False
        self.positions = {}
        self.key_tokens = {}
        self.control_write_cycle = None
        self.cur = None
        self.plan = {}
        self.stage1 = {}
        self.stage4 = {}
        self.slot_claim = None
        self.inflight = {}
        # Every commit cycle of the run, because a debug read may be judged long after it ran
        self.commit_cycles = []
        self.ledger_commit_cycles = []  # commits that may write a ledger entry
        self.last_ledger_write_cycle = None  # last commit that wrote a ledger entry
        self.ready_cycle_log = deque(maxlen=COMMIT_DELAY + 1)  # (ready index, clock cycle)
        self.waiting = deque()
        self.report_beats = []
        self.prev_kill = 0
        self.pending_reads = deque()
        self.read_open = None  # AR handshake cycle of the read in progress
        self.read_valid_seen = False
        self.read_sample = None  # address of a read that samples in the next cycle
        self.time_latch = None
        self.window_latch = None
        self.ref_write_cycle = None
        self.kill_change_cycle = self.cycle

    # CHECKING

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.errors.append(message)
        if self.log:
            self.log.error(message)
        if self.stop_on_error:
            raise AssertionError(message)

    def note(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.notes.append(message)
        if self.log:
            self.log.info(message)

    def _emit(self, kind, item):
        for listener in self.listeners:
            listener(kind, item, self.cycle)

    # QUERIES

    @property
    def init_done(self):
        return self.init_done_cycle is not None

    @property
    def time(self):
        return self.cycle - self.time_base

    def preset_time(self, cycle, value):
        """The testbench loaded the cycle counter with value in the given cycle, to reach a carry of its low half."""
        self.time_base = cycle - value

    def quiet(self):
        return (
            self.cur is None
            and not self.plan
            and not self.inflight
            and not self.waiting
            and not self.report_beats
            and self.slot_claim is None
        )

    def ledger_entry(self, account, instrument):
        return self.ledger.get((account, instrument), LedgerEntry()).copy()

    def oot_ways(self, index):
        return list(self.oot[index])

    def live_entry(self, token):
        for entry in self.oot[token % self.sets]:
            if entry is not None and entry.token == token:
                return entry
        return None

    def counter(self, address):
        return self.counters[int(address)]

    def account_killed(self, account):
        if account < 32:
            return bool(self.regs[Reg.ACCOUNT_KILL_LO] >> account & 1)
        return bool(self.regs[Reg.ACCOUNT_KILL_HI] >> (account - 32) & 1)

    def busy(self, cycle):
        """COMMIT_BUSY in the given cycle: True or False when certain, None while the copy may be done."""
        if self.commit_cycle is None or self.busy_known_clear:
            return False
        elapsed = cycle - self.commit_cycle
        if elapsed <= 0:
            return False
        if elapsed < self.instruments:
            return True
        return None

    def debug_running(self, table, cycle):
        """Whether a debug read of the table runs in the given cycle: False, or None when it may still run."""
        read_cycle = self.ledger_read_cycle if table == DEBUG_LEDGER_DONE else self.oot_read_cycle
        if read_cycle is None or cycle < read_cycle:
            return False
        done = self.debug_done_seen.get(table)
        if done is not None and done > read_cycle and cycle >= done:
            return False
        if cycle - read_cycle <= DEBUG_READ_CYCLES:
            return None
        return False

    def command_init_done(self):
        """Initialisation as a command sees it, in the cycle before its BVALID."""
        return self.init_done and self.init_done_cycle < self.cycle

    def ledger_key(self):
        key = self.regs[Reg.LEDGER_KEY]
        return (key >> 16) & 0xFF, key & MASK16

    def ledger_key_valid(self):
        account, instrument = self.ledger_key()
        return account < self.accounts and instrument < self.instruments

    def encode_ledger(self, entry):
        position = entry.position & MASK48
        return [
            position & MASK32,
            int(entry.saturated) << 31 | position >> 32,
            entry.open_buy & MASK32,
            entry.open_buy >> 32,
            entry.open_sell & MASK32,
            entry.open_sell >> 32,
        ]

    # STEP

    def step(self, s):
        self.cycle += 1
        if not s.rst_n:
            self._check_reset_outputs(s)
            self.reset_seen = True
            self._reset_state()
            self.prev = None
            self._emit("reset", None)
            return
        if not self.reset_seen:
            return

        if not self.init_done and (s.order_ready or s.report_ready or s.refp_ready):
            self._init_finished(s)

        # The clear takes effect before the events of its BVALID cycle are counted.
        clear = s.csr_write is not None and s.csr_write[0] == Reg.COUNTER_CLEAR and s.csr_write[2] == Resp.OKAY
        if clear and s.csr_write_strobe == FULL_STROBE:
            for address in self.counters:
                self.counters[address] = 0

        ready = self._check_output_register(s)
        if self.init_done:
            self.stats.cycles_after_init += 1
            if s.order_valid and not s.order_ready:
                self.stats.order_stall_cycles += 1
            if s.report_valid and not s.report_ready:
                self.stats.report_stall_cycles += 1
            if s.fwd_ready and s.rej_ready:
                self.stats.cycles_outputs_ready += 1
                self.stats.tready_drops += not s.order_ready
            if (s.fwd_valid and not s.fwd_ready) or (s.rej_valid and not s.rej_ready):
                self.stats.output_stall_cycles += 1
            if s.kill != self.prev_kill:
                self.kill_change_cycle = self.cycle

        self._csr_read_channel(s)

        index = None
        if ready:
            index = self.ready_index
            self.ready_index += 1
            self.stats.ready_cycles += 1
            self._check_output(index, s)
            self._stage1(index)
            self._order_beat(index, s)
        else:
            if s.order_valid and s.order_ready:
                self.error("order beat accepted outside a ready cycle; beat ignored by the model")
            if self.init_done:
                for order, beat in self.plan.values():
                    if beat == 0:
                        self.stats.add(self.stats.stall_stages, self.ready_index - 1 - order.t)

        self._check_report_ready(s)
        if ready:
            self._assign_slot(index)

        self.ref_write_cycle = None
        if s.csr_write is not None:
            self._csr_write(*s.csr_write, strobe=s.csr_write_strobe)
        self._side_port(s)

        if ready:
            self._stage4(index)
            self._commit(index)

        self._report_beat(s)
        self._step_window()
        self.prev_kill = s.kill
        self.prev = s

    def _check_reset_outputs(self, s):
        outputs = {
            "o_order_tready": s.order_ready,
            "o_report_tready": s.report_ready,
            "o_fwd_tvalid": s.fwd_valid,
            "o_rej_tvalid": s.rej_valid,
            "o_refp_ready": s.refp_ready,
            "CSR ready/valid outputs": s.csr_handshake_outputs,
        }
        high = [name for name, value in outputs.items() if value]
        if high:
            self.error(f"high during reset: {', '.join(high)}")

    def _init_finished(self, s):
        self.init_done_cycle = self.cycle
        cycles = self.cycle - self.reset_end
        self.stats.init_cycles = cycles
        needed = max(self.instruments, self.accounts * self.instruments, self.sets)
        if cycles < needed or cycles > needed + INIT_SLACK:
            self.error(f"initialisation took {cycles} cycles, expected {needed} plus a few (at most {INIT_SLACK})")
        if not (s.order_ready and s.report_ready and s.refp_ready):
            self.note(
                f"initialisation end: order/report/refp ready = {s.order_ready}/{s.report_ready}/{s.refp_ready}"
            )
        self._emit("init", None)

    def _check_output_register(self, s):
        if s.fwd_valid and s.rej_valid:
            self.error("o_fwd_tvalid and o_rej_tvalid high together (one output register)")
        full = s.fwd_valid or s.rej_valid
        ready = (not full) or (s.fwd_valid and s.fwd_ready) or (s.rej_valid and s.rej_ready)
        ready = bool(ready)
        if self.init_done:
            if bool(s.order_ready) != ready:
                self.error(
                    f"o_order_tready={s.order_ready} in a cycle that is {'' if ready else 'not '}a ready cycle "
                    f"(fwd v/r {s.fwd_valid}/{s.fwd_ready}, rej v/r {s.rej_valid}/{s.rej_ready})"
                )
        else:
            if full:
                self.error("output valid during initialisation")
            if s.order_ready or s.report_ready or s.refp_ready:
                self.error("ready high during initialisation")
        prev = self.prev
        if prev is not None:
            for name in ("fwd", "rej"):
                pv = getattr(prev, name + "_valid")
                pr = getattr(prev, name + "_ready")
                if pv and not pr:
                    same = (
                        getattr(s, name + "_valid")
                        and getattr(s, name + "_data") == getattr(prev, name + "_data")
                        and getattr(s, name + "_last") == getattr(prev, name + "_last")
                    )
                    if not same:
                        self.error(f"{name} stream changed tvalid, tdata or tlast while stalled")
        return ready

    # OUTPUT

    def expected_output(self, index):
        """The beat the gate must transfer in ready cycle index, as (stream, data, last), or None."""
        planned = self.plan.get(index)
        if planned is None:
            return None
        order, beat = planned
        if order.code is None:
            return None
        if order.code == 0:
            data, last = order.beats[beat]
            return ("fwd", data, int(bool(last)))
        if beat == 0:
            return ("rej", reject_beat(order.beat0, order.code), 1)
        return None

    def _check_output(self, index, s):
        expected = self.expected_output(index)
        planned = self.plan.pop(index, None)
        order = None
        if planned is not None:
            order = planned[0]
            if order.code is None:
                self.error(f"model has no verdict for {order} at its output cycle")
        seen = None
        if s.fwd_valid and s.fwd_ready:
            seen = ("fwd", s.fwd_data, int(bool(s.fwd_last)))
        elif s.rej_valid and s.rej_ready:
            seen = ("rej", s.rej_data, int(bool(s.rej_last)))
        if seen != expected:
            self.error(
                f"output at ready cycle {index}: expected {self._describe(expected, order)}, "
                f"seen {self._describe(seen, None)}"
            )
        if expected is not None and planned[1] == 0:
            self.stats.add(self.stats.latency_ready, index - order.t)
            self.stats.add(self.stats.latency_pass if order.code == 0 else self.stats.latency_reject, index - order.t)
            self.stats.add(self.stats.latency_cycles, self.cycle - order.cycle0)
            order.out_cycle = self.cycle
            if order.code == 0:
                self.stats.forwarded += 1
                self._bump(Reg.FORWARDED)
            else:
                self.stats.rejected += 1
                self.stats.add(self.stats.reject_codes, order.code)
                self._bump(rejected_counter(order.code))
            self._emit("output", order)

    def _describe(self, item, order):
        if item is None:
            return "no transfer"
        text = f"{item[0]} data={item[1]:#034x} last={item[2]}"
        if order is not None:
            reason = "pass" if order.code == 0 else Reason(order.code).name
            text += f" ({reason}, {order})"
        return text

    def _bump(self, address):
        address = int(address)
        self.counters[address] = min(self.counters[address] + 1, MASK32)

    # ORDER PATH

    def _order_beat(self, index, s):
        accepted = s.order_valid and s.order_ready
        if not accepted:
            if self.cur is not None and not self.cur.bad:
                self._framing_fail(self.cur)
            return
        self.stats.order_beats += 1
        data = s.order_data
        last = bool(s.order_last)
        order = self.cur
        if order is None:
            order = Order(self.order_seq, index, self.cycle, data)
            self.order_seq += 1
            self.stats.orders += 1
            f = order.fields
            if f.instrument < self.instruments:
                order.inst = self.inst_banks[self.active_bank][f.instrument]
            if f.account < self.accounts:
                order.acct = self.acct_banks[self.active_bank][f.account]
            self.stage1[index + 1] = order
            self._emit("first_beat", order)
        beat = len(order.beats)
        order.beats.append((data, last))
        self.plan[index + LATENCY] = (order, beat)
        if order.bad:
            if last:
                self.cur = None
            return
        if beat < SLOT_STAGE:
            if last:
                self._framing_fail(order)
                self.cur = None
            else:
                self.cur = order
        elif beat == SLOT_STAGE:
            if last:
                self.cur = None
                self._fields_check(order, index)
            else:
                self._framing_fail(order)

    def _framing_fail(self, order):
        order.bad = True
        order.code = int(Reason.FRAMING)

    def _fields_check(self, order, index):
        f = order.fields
        if f.version != VERSION:
            order.code = int(Reason.VERSION)
        elif f.length != ORDER_LENGTH:
            order.code = int(Reason.LENGTH)
        elif f.account >= self.accounts:
            order.code = int(Reason.ACCOUNT)
        elif f.instrument >= self.instruments:
            order.code = int(Reason.INSTRUMENT)
        elif f.side not in (SIDE_BUY, SIDE_SELL):
            order.code = int(Reason.SIDE)
        elif f.quantity == 0:
            order.code = int(Reason.ZERO_QUANTITY)
        else:
            self.slot_claim = order

    def _stage1(self, index):
        order = self.stage1.pop(index, None)
        if order is not None and order.fields.instrument < self.instruments:
            order.ref = self.ref[order.fields.instrument]

    def _stage4(self, index):
        order = self.stage4.pop(index, None)
        if order is not None:
            order.window = self.win_w
            order.global_rate = self.regs[Reg.GLOBAL_RATE]
            order.stage4_cycle = self.cycle

    # COMMIT SEQUENCE

    def _assign_slot(self, index):
        event = self.slot_claim
        self.slot_claim = None
        if event is not None:
            for report in self.waiting:
                if report.accept_cycle < event.cycle0:
                    self.error(f"model: {report} accepted before {event} still waits at the order's slot")
            self.stage4[index + 1] = event
        elif self.waiting and self.waiting[0].accept_cycle < self.cycle:
            event = self.waiting.popleft()
            wait = index - event.eligible_ready
            self.stats.report_wait_max = max(self.stats.report_wait_max, wait)
            if wait > REPORT_SLOT_BOUND:
                self.error(f"model: {event} waited {wait} ready cycles for a slot")
        if event is None:
            return
        event.slot = index
        event.slot_cycle = self.cycle
        self.inflight[index + COMMIT_DELAY] = event
        self._emit("slot", event)

    def _commit(self, index):
        self.ready_cycle_log.append((index, self.cycle))
        event = self.inflight.pop(index, None)
        if event is None:
            return
        self.commit_cycles.append(self.cycle)
        key = self._commit_key(event)
        if isinstance(event, Order):
            self._commit_order(event)
        else:
            self._commit_report(event)
        if event.code == 0 if isinstance(event, Order) else not event.unknown:
            self.ledger_commit_cycles.append(self.cycle)
        if self._writes_ledger(event):
            self.last_ledger_write_cycle = self.cycle
        if self.commit_hooks:
            record = self._commit_record(index, event, key)
            for hook in self.commit_hooks:
                hook(record)
        self._emit("commit", event)

    def _commit_key(self, event):
        """Ledger key of the event, looked up before the commit because a closing report frees its way."""
        if isinstance(event, Order):
            return (event.fields.account, event.fields.instrument)
        way = self.live_entry(event.fields.token)
        return None if way is None else (way.account, way.instrument)

    @staticmethod
    def _writes_ledger(event):
        """A passing order and a known report other than an ack write their ledger entry."""
        if isinstance(event, Order):
            return event.code == 0
        return not event.unknown and event.fields.kind != ReportType.ACK

    def _commit_record(self, index, event, key):
        """Which tables the commit writes follows the state-change table of the specification, not whether
        the stored value differs, so a second ack rewrites its row."""
        token = event.fields.token
        index_set = token % self.sets
        cycles = dict(self.ready_cycle_log)
        slot = index - COMMIT_DELAY
        writes_ledger = self._writes_ledger(event)
        if isinstance(event, Order):
            kind = "order_pass" if event.code == 0 else "order_reject"
            reason = event.code
            writes_oot = event.code == 0
        else:
            kind = "unknown" if event.unknown else REPORT_KINDS[ReportType(event.fields.kind)]
            reason = None
            writes_oot = not event.unknown
            if event.unknown:
                key = None
        ledger = self.ledger_entry(*key) if writes_ledger else None
        oot = [None if way is None else replace(way) for way in self.oot[index_set]] if writes_oot else None
        account_bucket = global_bucket = None
        if kind == "order_pass":
            account_bucket = self.buckets[event.fields.account]
            global_bucket = self.global_bucket
        return CommitRecord(
            slot=index,
            cycle=self.cycle,
            oot_read_cycle=cycles.get(slot + 1),
            ledger_read_cycle=cycles.get(slot + 2),
            kind=kind,
            key=key,
            set=index_set,
            reason=reason,
            ledger=ledger,
            oot=oot,
            event=event,
            account_bucket=account_bucket,
            global_bucket=global_bucket,
        )

    def _commit_order(self, order):
        f = order.fields
        inst = order.inst
        acct = order.acct
        ref = order.ref
        fails = []
        if (self.regs[Reg.CONTROL] & 1) or self.prev_kill:
            fails.append(Reason.KILL)
        if self.account_killed(f.account):
            fails.append(Reason.ACCOUNT_KILL)
        if ref.halt:
            fails.append(Reason.HALT)
        if not ref.valid:
            fails.append(Reason.NO_REFERENCE)
        elif abs(f.price - ref.price) > inst.collar:
            fails.append(Reason.COLLAR)
        if f.quantity > inst.max_quantity:
            fails.append(Reason.MAX_QUANTITY)
        if abs(f.price * f.quantity) > acct.max_notional:
            fails.append(Reason.MAX_NOTIONAL)
        ways = self.oot[f.token % self.sets]
        if any(way is not None and way.token == f.token for way in ways):
            fails.append(Reason.DUPLICATE_TOKEN)
        free = next((i for i, way in enumerate(ways) if way is None), None)
        if free is None:
            fails.append(Reason.OOT_FULL)
        key = (f.account, f.instrument)
        entry = self.ledger.setdefault(key, LedgerEntry())
        if entry.saturated:
            fails.append(Reason.LEDGER_SATURATED)
        if f.side == SIDE_BUY and entry.position + entry.open_buy + f.quantity > inst.long_limit:
            fails.append(Reason.LONG_LIMIT)
        if f.side == SIDE_SELL and entry.open_sell - entry.position + f.quantity > inst.short_limit:
            fails.append(Reason.SHORT_LIMIT)
        level, last = self.buckets.get(f.account, (0, 0))
        account_level = refill_level(level, last, acct.depth, acct.refill, order.window)
        if account_level == 0:
            fails.append(Reason.ACCOUNT_RATE)
        level, last = self.global_bucket
        global_depth = order.global_rate & MASK16
        global_refill = order.global_rate >> 16
        global_level = refill_level(level, last, global_depth, global_refill, order.window)
        if global_level == 0:
            fails.append(Reason.GLOBAL_RATE)
        order.code = int(min(fails)) if fails else 0
        if order.code:
            return

        self._independent_limit_check(order, inst)
        self.buckets[f.account] = (account_level - 1, order.window)
        self.global_bucket = (global_level - 1, order.window)
        if f.side == SIDE_BUY:
            entry.open_buy = self._clamp_open(entry, entry.open_buy + f.quantity)
        else:
            entry.open_sell = self._clamp_open(entry, entry.open_sell + f.quantity)
        ways[free] = OotEntry(
            token=f.token,
            account=f.account,
            instrument=f.instrument,
            side=f.side,
            quantity=f.quantity,
            leaves=f.quantity,
            install_slot=order.slot,
        )
        self.key_tokens.setdefault(key, set()).add(f.token)
        self._check_key(key)

    def _independent_limit_check(self, order, inst):
        """Recompute exposure from live entries and reported fills rather than from the ledger fields."""
        f = order.fields
        key = (f.account, f.instrument)
        if key in self.restored_keys or self.ledger[key].saturated:
            return
        position = self.positions.get(key, 0)
        buy, sell = self._key_leaves(key)
        open_qty = buy if f.side == SIDE_BUY else sell
        if f.side == SIDE_BUY:
            breach = position + open_qty + f.quantity > inst.long_limit
        else:
            breach = open_qty - position + f.quantity > inst.short_limit
        if breach:
            self.error(f"model: {order} passes although it breaches its limit by independent exposure")

    def _saturated(self):
        if not self.saturation_seen:
            self.saturation_seen = True
            self.saturation_cycle = self.cycle

    def _clamp_open(self, entry, value):
        if value > OPEN_MAX or value < 0:
            entry.saturated = True
            self._saturated()
            return OPEN_MAX if value > OPEN_MAX else 0
        return value

    def _clamp_position(self, entry, value):
        if value > POSITION_MAX or value < POSITION_MIN:
            entry.saturated = True
            self._saturated()
            return POSITION_MAX if value > POSITION_MAX else POSITION_MIN
        return value

    def _commit_report(self, report):
        f = report.fields
        self.stats.reports += 1
        self.stats.report_commit_max = max(self.stats.report_commit_max, report.slot + COMMIT_DELAY - report.eligible_ready)
        self._bump(reports_counter(f.kind))
        ways = self.oot[f.token % self.sets]
        way = next((i for i, e in enumerate(ways) if e is not None and e.token == f.token), None)
        if way is not None:
            report.distance = report.slot - ways[way].install_slot
        if way is None or ways[way].install_slot >= report.slot - UNKNOWN_WINDOW:
            report.unknown = True
            self._bump(Reg.UNKNOWN_TOKEN)
            return
        entry = ways[way]
        key = (entry.account, entry.instrument)
        ledger = self.ledger.setdefault(key, LedgerEntry())
        sign = 1 if entry.side == SIDE_BUY else -1
        fill = f.quantity
        close = False
        reduce_open = 0
        if f.kind == ReportType.ACK:
            entry.acked = True
        elif f.kind == ReportType.PARTIAL_FILL:
            if fill <= entry.leaves:
                reduce_open = fill
                entry.leaves -= fill
                entry.filled += fill
                close = entry.leaves == 0
            else:
                self._bump(Reg.OVERFILL)
                reduce_open = entry.leaves
                close = True
        elif f.kind == ReportType.FILL:
            if fill != entry.leaves:
                self._bump(Reg.FILL_MISMATCH)
            reduce_open = entry.leaves
            close = True
        else:
            reduce_open = entry.leaves
            close = True
        if f.kind in (ReportType.PARTIAL_FILL, ReportType.FILL):
            ledger.position = self._clamp_position(ledger, ledger.position + sign * fill)
            self.positions[key] = self.positions.get(key, 0) + sign * fill
        if reduce_open:
            if entry.side == SIDE_BUY:
                ledger.open_buy = self._clamp_open(ledger, ledger.open_buy - reduce_open)
            else:
                ledger.open_sell = self._clamp_open(ledger, ledger.open_sell - reduce_open)
        if entry.leaves + entry.filled != entry.quantity and not close:
            self.error(f"model: token {entry.token:#06x} leaves {entry.leaves} + filled {entry.filled} != {entry.quantity}")
        if close:
            ways[way] = None
            self.key_tokens[key].discard(entry.token)
        self._check_key(key)

    def _key_leaves(self, key):
        buy = sell = 0
        for token in self.key_tokens.get(key, ()):
            way = self.live_entry(token)
            if way is None or (way.account, way.instrument) != key:
                self.error(f"model: token index out of step for {key} token {token:#06x}")
                continue
            if way.side == SIDE_BUY:
                buy += way.leaves
            else:
                sell += way.leaves
        return buy, sell

    def _check_key(self, key):
        """Open quantity of a ledger entry equals the leaves of its live tokens, unless restored or saturated."""
        entry = self.ledger[key]
        if key in self.restored_keys or entry.saturated:
            return
        buy, sell = self._key_leaves(key)
        if (buy, sell) != (entry.open_buy, entry.open_sell):
            self.error(f"model: ledger {key} open {entry.open_buy}/{entry.open_sell} != live leaves {buy}/{sell}")
        if self.positions.get(key, 0) != entry.position:
            self.error(f"model: ledger {key} position {entry.position} != reported fills {self.positions.get(key, 0)}")

    # REPORTS

    def _check_report_ready(self, s):
        if not self.init_done:
            return
        expected = len(self.waiting) < REPORT_QUEUE_LIMIT
        if bool(s.report_ready) != expected:
            self.error(f"o_report_tready={s.report_ready} with {len(self.waiting)} accepted reports waiting")

    def _report_beat(self, s):
        if not (s.report_valid and s.report_ready):
            return
        self.report_beats.append(s.report_data)
        if not s.report_last:
            return
        beats = self.report_beats
        self.report_beats = []
        f = decode_report(beats[0])
        well_formed = (
            len(beats) == REPORT_BEATS
            and f.version == VERSION
            and f.length == REPORT_LENGTH
            and f.kind in tuple(int(k) for k in ReportType)
        )
        if not well_formed:
            self.stats.malformed_reports += 1
            self._bump(Reg.MALFORMED_REPORT)
            self._emit("malformed", f)
            return
        report = Report(self.report_seq, f, self.cycle, self.ready_index)
        self.report_seq += 1
        self.waiting.append(report)
        if len(self.waiting) > REPORT_QUEUE_LIMIT:
            self.error(f"{len(self.waiting)} accepted reports wait for a slot")
        self._emit("report", report)

    # SIDE PORT AND WINDOW

    def _side_port(self, s):
        if not self.init_done:
            return
        if not s.refp_ready and self.ref_write_cycle != self.cycle:
            self.stats.refp_stall_cycles += 1
        if not (s.refp_valid and s.refp_ready):
            return
        if self.ref_write_cycle == self.cycle:
            self.error("side-port transfer in a cycle with a REF_WRITE")
        if s.refp_instrument < self.instruments:
            self.ref[s.refp_instrument] = RefEntry(
                to_signed(s.refp_price, 32), bool(s.refp_price_valid), bool(s.refp_halt)
            )

    def _step_window(self):
        length = self.regs[Reg.WINDOW_LENGTH] or 1
        if self.win_c + 1 >= length:
            self.win_c = 0
            self.win_w = (self.win_w + 1) & WINDOW_MASK
        else:
            self.win_c += 1

    # REGISTER WRITES

    def _csr_write(self, byte_address, data, resp, strobe=FULL_STROBE):
        address = word_address(byte_address)
        allowed, action = self._write_decision(address, data, strobe)
        if resp not in allowed:
            names = "/".join(Resp(r).name for r in sorted(allowed))
            self.error(f"CSR write {byte_address:#05x} <= {data:#010x} WSTRB {strobe:#x}: response {resp}, "
                       f"expected {names}")
        if self.debug_unsure_commands and self.debug_unsure_commands[-1][3] == self.cycle:
            self.unsure_responses[self.cycle] = resp
        if resp == Resp.OKAY and action is not None:
            action()
        # A read that samples in this cycle returns the written value, and an earlier one does not.
        for pending in self.pending_reads:
            if pending.address == address and pending.sample_cycle == self.cycle:
                pending.evaluate = self._read_rule(address)
        if address == Reg.CONTROL and strobe & 1:
            self.control_write_cycle = self.cycle
        self._emit("csr_write", (address, data, resp))

    @staticmethod
    def _merge(old, data, strobe):
        mask = strobe_mask(strobe)
        return (old & ~mask) | (data & mask)

    def _stored(self, address):
        """Present value of a read-write register, or None for any other address."""
        if address in self.regs:
            return self.regs[address]
        word = self._ledger_word(address)
        if word is not None:
            return self.ledger_data[word]
        return None

    def _write_decision(self, address, data, strobe=FULL_STROBE):
        regs = self.regs
        init = self.command_init_done()
        judged = self.cycle - 1
        field = self._field_mask(address)
        if address in regs:
            return OKAY_ONLY, lambda: regs.__setitem__(address, self._merge(regs[address], data, strobe) & field)
        word = self._ledger_word(address)
        if word is not None:
            return OKAY_ONLY, lambda: self._ledger_data_write(word, data, strobe, field)
        # A command refuses any strobe but a full one, before its other conditions
        if self._write_only(address) and strobe != FULL_STROBE:
            return SLVERR_ONLY, None
        if address == Reg.COMMIT:
            return self._table_command(init, None, self._do_commit)
        if address == Reg.INST_WRITE:
            return self._table_command(init, (data & MASK16) < self.instruments, lambda: self._do_inst_write(data & MASK16))
        if address == Reg.ACCT_WRITE:
            return self._table_command(init, (data & 0xFF) < self.accounts, lambda: self._do_acct_write(data & 0xFF))
        if address == Reg.REF_WRITE:
            if not init or (data & MASK16) >= self.instruments:
                return SLVERR_ONLY, None
            return OKAY_ONLY, lambda: self._do_ref_write(data & MASK16)
        if address == Reg.COUNTER_CLEAR:
            return OKAY_ONLY, None
        if address == Reg.LEDGER_READ:
            if not init or not self.ledger_key_valid():
                return SLVERR_ONLY, None
            return self._debug_command(DEBUG_LEDGER_DONE, self._do_ledger_read)
        if address == Reg.OOT_READ:
            if not init or regs[Reg.OOT_SET] >= self.sets:
                return SLVERR_ONLY, None
            return self._debug_command(DEBUG_OOT_DONE, self._do_oot_read)
        if address == Reg.LEDGER_WRITE:
            if not init or not (regs[Reg.CONTROL] & 1) or not self.ledger_key_valid():
                return SLVERR_ONLY, None
            running = self.debug_running(DEBUG_LEDGER_DONE, judged)
            if running is None:
                self._remember_unsure(DEBUG_LEDGER_DONE)
            strict, boundary = self._events_between_slot_and_commit(judged)
            if strict or self.last_ledger_write_cycle == judged - 1:
                return SLVERR_ONLY, None
            if boundary or running is None:
                self.note("LEDGER_WRITE beside an event's slot or commit, or a running ledger read; either response")
                return ANY_RESP, self._do_ledger_write
            return OKAY_ONLY, self._do_ledger_write
        if self._read_only(address):
            return OKAY_ONLY, None
        return SLVERR_ONLY, None

    def _debug_command(self, table, action):
        running = self.debug_running(table, self.cycle - 1)
        if running is None:
            self._remember_unsure(table)
            return ANY_RESP, action
        return OKAY_ONLY, action

    def _remember_unsure(self, table):
        """Keep a command judged while a debug read may run, to check it once DEBUG_STATUS shows the read ran."""
        start = self.ledger_read_cycle if table == DEBUG_LEDGER_DONE else self.oot_read_cycle
        self.debug_unsure_commands.append((table, start, self.cycle - 1, self.cycle))
        del self.debug_unsure_commands[:-16]
        kept = {entry[3] for entry in self.debug_unsure_commands}
        self.unsure_responses = {c: r for c, r in self.unsure_responses.items() if c in kept}

    def _table_command(self, init, index_ok, action):
        if not init or index_ok is False:
            return SLVERR_ONLY, None
        busy = self.busy(self.cycle - 1)
        if busy:
            return SLVERR_ONLY, None
        if busy is None:

            def act():
                self.busy_known_clear = True
                action()

            return ANY_RESP, act
        if self.commit_cycle == self.cycle - 1:
            self.note("table command in the cycle after a COMMIT's BVALID, before COMMIT_BUSY is set")
        return OKAY_ONLY, action

    def _events_between_slot_and_commit(self, judged):
        """Events between their slot and their commit in the judged cycle.

        The specification refuses an event whose slot came before the judged cycle and whose commit is in
        that cycle or later. This model accepts either answer at both ends: a slot in the judged cycle and a
        commit in the judged cycle.
        """
        strict = boundary = False
        for event in self.inflight.values():
            if event.slot_cycle > judged:
                continue
            if event.slot_cycle == judged:
                boundary = True
            else:
                strict = True
        if self.commit_cycles and self.commit_cycles[-1] == judged:
            boundary = True
        return strict, boundary

    def _do_commit(self):
        self.active_bank ^= 1
        shadow = self.active_bank ^ 1
        self.inst_banks[shadow] = list(self.inst_banks[self.active_bank])
        self.acct_banks[shadow] = list(self.acct_banks[self.active_bank])
        self.commit_cycle = self.cycle
        self.busy_known_clear = False

    def _do_inst_write(self, instrument):
        d = [self.regs[Reg.INST_DATA0 + 4 * i] for i in range(INST_DATA_WORDS)]
        self.inst_banks[self.active_bank ^ 1][instrument] = InstLimits(
            max_quantity=d[0],
            collar=d[1],
            long_limit=d[2] | (d[3] & MASK16) << 32,
            short_limit=d[4] | (d[5] & MASK16) << 32,
        )

    def _do_acct_write(self, account):
        d = [self.regs[Reg.ACCT_DATA0 + 4 * i] for i in range(ACCT_DATA_WORDS)]
        self.acct_banks[self.active_bank ^ 1][account] = AcctLimits(
            max_notional=d[0] | d[1] << 32,
            depth=d[2] & MASK16,
            refill=d[2] >> 16,
        )

    def _do_ref_write(self, instrument):
        flags = self.regs[Reg.REF_FLAGS]
        self.ref[instrument] = RefEntry(to_signed(self.regs[Reg.REF_PRICE], 32), bool(flags & 1), bool(flags & 2))
        self.ref_write_cycle = self.cycle

    def _do_ledger_read(self):
        account, instrument = self.ledger_key()
        loaded = self.encode_ledger(self.ledger_entry(account, instrument))
        self.ledger_data = list(loaded)
        self.ledger_outcomes = {
            load: (list(loaded), [0] * LEDGER_DATA_WORDS)
            for load in range(self.cycle, self.cycle + DEBUG_READ_CYCLES + 1)
        }
        self.ledger_data_checks.clear()
        self.ledger_read_cycle = self.cycle

    # LEDGER DATA AGAINST THE DEBUG READ LOAD

    def _ledger_word(self, address):
        if Reg.LEDGER_DATA0 <= address < Reg.LEDGER_DATA0 + 4 * LEDGER_DATA_WORDS:
            return (address - Reg.LEDGER_DATA0) // 4
        return None

    def _ledger_data_write(self, word, data, strobe, field):
        # The load replaces every byte written before its cycle and keeps the strobed bytes of a write in it.
        self.ledger_data[word] = self._merge(self.ledger_data[word], data, strobe) & field
        if self.ledger_outcomes is None:
            return
        for load, (words, written) in self.ledger_outcomes.items():
            if load <= self.cycle:
                words[word] = self._merge(words[word], data, strobe) & field
                written[word] |= strobe_mask(strobe) & field

    def ledger_load_cycles(self):
        """Cycles in which the last ledger debug read may have loaded LEDGER_DATA, given what was seen so far."""
        if self.ledger_outcomes is None:
            return []
        loads = sorted(self.ledger_outcomes)
        done = self.debug_done_seen.get(DEBUG_LEDGER_DONE)
        if done is not None and done > self.ledger_read_cycle:
            loads = [load for load in loads if load <= done]
        return loads

    def _ledger_data_seen(self, pending, data):
        """Keep only the load cycles that explain a LEDGER_DATA read."""
        check = self.ledger_data_checks.pop(pending.sample_cycle, None)
        if check is None:
            return
        read_cycle, values = check
        if read_cycle != self.ledger_read_cycle:
            return
        kept = [load for load, value in values.items() if value == data and load in self.ledger_outcomes]
        if not kept:
            return
        for load in list(self.ledger_outcomes):
            if load not in kept:
                del self.ledger_outcomes[load]
        self.ledger_data = list(self.ledger_outcomes[min(kept)][0])

    def _do_oot_read(self):
        words = []
        for way in self.oot[self.regs[Reg.OOT_SET]]:
            words.extend(way.words() if way is not None else [0, 0, 0, 0])
        self.oot_data = words
        self.oot_read_cycle = self.cycle

    def _do_ledger_write(self):
        d = self.ledger_data
        if len({tuple(self.ledger_outcomes[load][0]) for load in self.ledger_load_cycles()}) > 1:
            self.note("LEDGER_WRITE from LEDGER_DATA that depends on the load cycle of the last debug read; "
                      "the model takes the earliest")
        account, instrument = self.ledger_key()
        key = (account, instrument)
        self.ledger[key] = LedgerEntry(
            position=to_signed(d[0] | (d[1] & MASK16) << 32, 48),
            open_buy=d[2] | (d[3] & MASK16) << 32,
            open_sell=d[4] | (d[5] & MASK16) << 32,
            saturated=bool(d[1] >> 31 & 1),
        )
        self.restored_keys.add(key)
        if d[1] >> 31 & 1:
            self.restored_saturated = True

    # REGISTER READS

    def _read_only(self, address):
        fixed = (
            Reg.ID,
            Reg.CONFIG,
            Reg.STATUS,
            Reg.TIME_LO,
            Reg.TIME_HI,
            Reg.WINDOW_LO,
            Reg.WINDOW_HI,
            Reg.DEBUG_STATUS,
        )
        if address in fixed or address in self.counters:
            return True
        return Reg.OOT_DATA <= address < Reg.OOT_DATA + 4 * OOT_WAYS * OOT_WORDS_PER_WAY

    def _write_only(self, address):
        commands = (
            Reg.COMMIT,
            Reg.COUNTER_CLEAR,
            Reg.INST_WRITE,
            Reg.ACCT_WRITE,
            Reg.REF_WRITE,
            Reg.LEDGER_READ,
            Reg.LEDGER_WRITE,
            Reg.OOT_READ,
        )
        return address in commands

    def register_kind(self, address):
        """Access of the register a byte address selects: "RW", "RO", "WO" or None when unmapped."""
        address = word_address(address)
        if self._stored(address) is not None:
            return "RW"
        if self._read_only(address):
            return "RO"
        if self._write_only(address):
            return "WO"
        return None

    def stored_value(self, address):
        """What a read of a read-write register returns once every write so far has taken effect."""
        return self._stored(word_address(address))

    def _field_mask(self, address):
        """Bits that a read-write register stores; the rest are dropped on write and read as zero."""
        if address == Reg.CONTROL:
            return 0x1
        if address == Reg.ACCOUNT_KILL_LO:
            return (1 << min(self.accounts, 32)) - 1
        if address == Reg.ACCOUNT_KILL_HI:
            return (1 << max(self.accounts - 32, 0)) - 1
        if address == Reg.REF_FLAGS:
            return 0x3
        if address == Reg.LEDGER_KEY:
            return 0xFFFFFF
        if address in (Reg.INST_DATA0 + 12, Reg.INST_DATA0 + 20):
            return MASK16
        if Reg.LEDGER_DATA0 <= address < Reg.LEDGER_DATA0 + 4 * LEDGER_DATA_WORDS:
            return LEDGER_DATA_FIELDS[(address - Reg.LEDGER_DATA0) // 4]
        return MASK32

    def _csr_read_channel(self, s):
        """One read at a time, sampled READ_SAMPLE_DELAY cycles after its AR handshake."""
        if s.csr_read_valid and self.read_open is not None and not self.read_valid_seen:
            self.read_valid_seen = True
            if self.cycle != self.read_open + READ_LATENCY:
                self.error(f"RVALID {self.cycle - self.read_open} cycles after the AR handshake, "
                           f"expected {READ_LATENCY}")
        if s.csr_read_done is not None:
            self._csr_read_done(*s.csr_read_done)
            self.read_open = None
        if self.read_sample is not None:
            self._csr_read_sample(self.read_sample)
            self.read_sample = None
        if s.csr_read_issue is not None:
            if self.read_open is not None:
                self.error(f"AR handshake while the read of cycle {self.read_open} is in progress")
            self.read_open = self.cycle
            self.read_valid_seen = False
            self.read_sample = s.csr_read_issue

    def _csr_read_sample(self, address):
        address = word_address(address)
        start = None
        if address == Reg.DEBUG_STATUS:
            start = {DEBUG_LEDGER_DONE: self.ledger_read_cycle, DEBUG_OOT_DONE: self.oot_read_cycle}
        pending = PendingRead(address, self.cycle, self._read_rule(address), self.time, self.win_w, start)
        self.pending_reads.append(pending)

    def _csr_read_done(self, data, resp):
        if not self.pending_reads:
            self.error("CSR read data without a read address")
            return
        pending = self.pending_reads.popleft()
        if pending.address == Reg.DEBUG_STATUS and resp == Resp.OKAY:
            self._debug_status_seen(pending, data)
        rule = pending.evaluate(pending.sample_cycle)
        if rule is None:
            self.ledger_data_checks.pop(pending.sample_cycle, None)
            self.stats.reads_skipped += 1
            self._emit("csr_read", (pending, data, resp, None))
            return
        values, mask, allowed = rule
        self._emit("csr_read", (pending, data, resp, (sorted(values), mask, allowed)))
        if resp not in allowed:
            self.error(f"CSR read {pending.address:#05x}: response {resp}")
            return
        self.stats.reads_checked += 1
        if mask and not any(((data ^ v) & mask) == 0 for v in values):
            shown = ", ".join(f"{v & mask:#010x}" for v in sorted(values))
            self.error(f"CSR read {pending.address:#05x}: {data & mask:#010x} under mask {mask:#010x}, expected {shown}")
        if self._ledger_word(pending.address) is not None:
            self._ledger_data_seen(pending, data)
        if pending.address == Reg.TIME_LO:
            self.time_latch = pending.time
        if pending.address == Reg.WINDOW_LO:
            self.window_latch = self._rebuild(data, pending.window, self.win_w)
        if pending.address == Reg.STATUS and not data & STATUS_COMMIT_BUSY and self.commit_cycle is not None:
            if self.commit_cycle < pending.sample_cycle:
                self.busy_known_clear = True

    def _rebuild(self, low, lower, upper):
        for value in (lower, upper):
            candidate = (value & ~MASK32) | low
            if lower <= candidate <= upper:
                return candidate
        return upper

    def _read_rule(self, address):
        """Return a function of the sample cycle giving (values, mask, responses), or None if volatile."""
        ok = OKAY_ONLY
        if address in self.regs:
            value = self.regs[address]
            return lambda sample: ([value], MASK32, ok)
        if address == Reg.ID:
            return lambda sample: ([ID_VALUE], MASK32, ok)
        if address == Reg.CONFIG:
            value = (
                self.accounts.bit_length() - 1
                | (self.instruments.bit_length() - 1) << 8
                | (self.open_orders.bit_length() - 1) << 16
            )
            return lambda sample: ([value], MASK32, ok)
        if address == Reg.TIME_LO:
            value = self.time & MASK32
            return lambda sample: ([value], MASK32, ok)
        if address == Reg.TIME_HI:
            latch = self.time_latch
            return lambda sample: None if latch is None else ([latch >> 32], MASK32, ok)
        if address == Reg.WINDOW_LO:
            lower = self.win_w
            return lambda sample: ([v & MASK32 for v in range(lower, self.win_w + 1)], MASK32, ok)
        if address == Reg.WINDOW_HI:
            latch = self.window_latch
            return lambda sample: None if latch is None else ([latch >> 32], MASK32, ok)
        if address == Reg.STATUS:
            return self._status_rule()
        if address == Reg.DEBUG_STATUS:
            return self._debug_status_rule()
        if Reg.LEDGER_DATA0 <= address < Reg.LEDGER_DATA0 + 4 * LEDGER_DATA_WORDS:
            return self._ledger_data_rule((address - Reg.LEDGER_DATA0) // 4)
        if Reg.OOT_DATA <= address < Reg.OOT_DATA + 4 * OOT_WAYS * OOT_WORDS_PER_WAY:
            return self._oot_data_rule((address - Reg.OOT_DATA) // 4)
        if address in self.counters:
            return self._counter_rule(address)
        if self._write_only(address):
            return lambda sample: ([0], MASK32, ok)
        return lambda sample: ([0], MASK32, SLVERR_ONLY)

    def _status_rule(self):
        init_known = self.init_done and self.init_done_cycle < self.cycle - 1
        bank = self.active_bank
        busy = self.busy(self.cycle)
        commit_before = self.commit_cycle
        kill_stable = self.kill_change_cycle < self.cycle - 1
        kill = bool(self.regs[Reg.CONTROL] & 1) or bool(self.prev_kill)
        saturation = self.saturation_seen and self.cycle - self.saturation_cycle > STATUS_SETTLE
        saturation_clear = not self.saturation_seen and not self.restored_saturated

        def rule(sample):
            value = 0
            mask = MASK32 & ~STATUS_FIELDS
            # A COMMIT from the read's own cycle on may or may not show in bank and busy.
            if self.commit_cycle == commit_before:
                value |= STATUS_ACTIVE_BANK if bank else 0
                mask |= STATUS_ACTIVE_BANK
                if busy is not None:
                    value |= STATUS_COMMIT_BUSY if busy else 0
                    mask |= STATUS_COMMIT_BUSY
            if init_known:
                value |= STATUS_INIT_DONE
                mask |= STATUS_INIT_DONE
            elif not self.init_done:
                mask |= STATUS_INIT_DONE
            control_stable = self.control_write_cycle is None or self.control_write_cycle < sample
            if kill_stable and self.kill_change_cycle < sample and control_stable:
                value |= STATUS_KILL_ACTIVE if kill else 0
                mask |= STATUS_KILL_ACTIVE
            if saturation:
                value |= STATUS_SATURATION_SEEN
                mask |= STATUS_SATURATION_SEEN
            elif saturation_clear and not self.saturation_seen:
                mask |= STATUS_SATURATION_SEEN
            return [value], mask, OKAY_ONLY

        return rule

    def _debug_status_rule(self):
        value = mask = 0
        starts = {DEBUG_LEDGER_DONE: self.ledger_read_cycle, DEBUG_OOT_DONE: self.oot_read_cycle}
        for bit, read_cycle in starts.items():
            if read_cycle is not None and self.cycle - read_cycle > DEBUG_READ_CYCLES:
                value |= bit
                mask |= bit

        def rule(sample):
            # A read started in the sample cycle or later may already have cleared its bit.
            now = {DEBUG_LEDGER_DONE: self.ledger_read_cycle, DEBUG_OOT_DONE: self.oot_read_cycle}
            unsure = sum(bit for bit in starts if now[bit] != starts[bit])
            return [value], (mask | MASK32 & ~DEBUG_STATUS_FIELDS) & ~unsure, OKAY_ONLY

        return rule

    def _debug_status_seen(self, pending, data):
        """A done bit read after its start shows the read finished by now; a clear one, that it ran until the sample."""
        starts = {DEBUG_LEDGER_DONE: self.ledger_read_cycle, DEBUG_OOT_DONE: self.oot_read_cycle}
        for bit, read_cycle in starts.items():
            if read_cycle is None or pending.sample_cycle <= read_cycle or pending.start[bit] != read_cycle:
                continue
            if data & bit:
                if self.debug_done_seen.get(bit, -1) <= read_cycle:
                    self.debug_done_seen[bit] = self.cycle
                continue
            # The bit is clear from the start to the end of the read, so the read ran in every cycle up to the sample.
            self.stats.debug_clear_seen += 1
            for table, start, judged, cycle in self.debug_unsure_commands:
                if table == bit and start == read_cycle and read_cycle < judged <= pending.sample_cycle:
                    resp = self.unsure_responses.get(cycle)
                    if resp == Resp.OKAY:
                        self.error(f"command with BVALID in cycle {cycle} accepted while the debug read started in "
                                   f"cycle {read_cycle} still ran (DEBUG_STATUS clear at cycle {pending.sample_cycle})")

    def _debug_exact(self, table, read_cycle, sample):
        """Debug data is exact once the read is done and no commit lies near it, because it may lag four slots."""
        if read_cycle is None:
            return False
        done = self.debug_done_seen.get(table)
        if done is not None and done > read_cycle and sample >= done:
            finished = done
        elif sample - read_cycle > DEBUG_READ_CYCLES:
            finished = read_cycle + DEBUG_READ_CYCLES
        else:
            return False
        window_start = read_cycle - 2 * (COMMIT_DELAY + 4)
        window_end = finished + COMMIT_DELAY + 4
        # Only a commit that writes the ledger can make ledger data lag
        commits = self.ledger_commit_cycles if table == DEBUG_LEDGER_DONE else self.commit_cycles
        first = bisect_left(commits, window_start)
        return first == len(commits) or commits[first] > window_end

    def _ledger_data_rule(self, word):
        read_cycle = self.ledger_read_cycle
        sample = self.cycle
        if read_cycle is None:
            value = self.ledger_data[word]
            return lambda sample: ([value], MASK32, OKAY_ONLY)
        if self.debug_running(DEBUG_LEDGER_DONE, sample) is not False:
            return lambda sample: None

        # Every load cycle still possible gives one value. Loaded bytes count only where the entry was exact.
        outcomes = {load: self.ledger_outcomes[load] for load in self.ledger_load_cycles()}
        field = LEDGER_DATA_FIELDS[word]
        if self._debug_exact(DEBUG_LEDGER_DONE, read_cycle, sample):
            mask = MASK32
            self.ledger_data_checks[sample] = (read_cycle, {load: words[word] for load, (words, _) in outcomes.items()})
        else:
            mask = ~field & MASK32
            if outcomes:
                mask |= field
                for _, written in outcomes.values():
                    mask &= written[word] | ~field
        if not outcomes or not mask & field:
            return lambda sample: None
        values = sorted({words[word] for words, _ in outcomes.values()})
        return lambda sample: (values, mask, OKAY_ONLY)

    def _oot_data_rule(self, word):
        if self.oot_data is None or not self._debug_exact(DEBUG_OOT_DONE, self.oot_read_cycle, self.cycle):
            return lambda sample: None
        value = self.oot_data[word]
        return lambda sample: ([value], MASK32, OKAY_ONLY)

    def _counter_rule(self, address):
        value = self.counters[address]
        return lambda sample: ([value], MASK32, OKAY_ONLY)

    # END OF TEST

    def finish(self):
        """Checks that every order produced its output. Call at a quiet point."""
        if self.plan:
            pending = sorted(self.plan.items())[:4]
            self.error(f"{len(self.plan)} planned output beats never checked, first {pending}")
        if self.cur is not None:
            self.note(f"order still open at the end: {self.cur}")
        return list(self.errors)
