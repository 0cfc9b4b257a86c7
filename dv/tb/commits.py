"""Per-event compare of the ledger, open-order table and bucket writes against the model's commit records."""

import os

from model.gate import LedgerEntry
from model.records import OOT_WAYS, SIDE_BUY, SIDE_SELL, ReportType, to_signed
from tb.buckets import BucketCompare

EVENT_NONE = 0
EVENT_ORDER = 1
EVENT_REPORT = 2
KIND_NAMES = {EVENT_NONE: "none", EVENT_ORDER: "order", EVENT_REPORT: "report"}

LEDGER_W = 48
QUANTITY_W = 32
TOKEN_W = 16


def gate_level():
    return os.environ.get("PRG_GATE_LEVEL", "") not in ("", "0")


def log2(value):
    return value.bit_length() - 1


def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


class SlotEvent:
    """The event_t at commit, unpacked from the low bits up."""

    def __init__(self, value):
        self.quantity = field(value, 0, 32)
        self.token = field(value, 32, 16)
        self.instrument = field(value, 48, 16)
        self.account = field(value, 64, 8)
        self.sell = field(value, 72, 1)
        self.report_type = field(value, 73, 3)
        self.kind = field(value, 76, 2)

    def __repr__(self):
        if self.kind == EVENT_ORDER:
            return (f"order(acct={self.account} inst={self.instrument} sell={self.sell} "
                    f"token={self.token:#06x} qty={self.quantity})")
        if self.kind == EVENT_REPORT:
            return f"report(type={self.report_type} token={self.token:#06x} qty={self.quantity})"
        return f"kind {self.kind}"


class CommitMonitor:
    """Pairs every commit of the gate with the model's commit record and checks the table writes that follow it.

    A commit in cycle c writes both tables in cycle c + 1, so the record of one cycle is held and compared
    with the write ports of the next.
    """

    def __init__(self, dut, env):
        self.model = env.model
        self.log = env.log
        self.sets = env.sets
        self.instrument_bits = log2(env.instruments)
        self.account_bits = log2(env.accounts)
        self.tag_bits = TOKEN_W - log2(self.sets)
        self.way_bits = 3 + self.tag_bits + self.account_bits + self.instrument_bits + 2 * QUANTITY_W

        # OBSERVATION POINTS
        self.advance = dut.advance
        self.event = dut.event_s7
        self.ledger_valid = dut.u_ledger.write_valid_r
        self.ledger_address = dut.u_ledger.u_table.i_write_address
        self.ledger_data = dut.u_ledger.u_table.i_wdata
        self.oot_valid = dut.u_oot.write_r
        self.oot_address = dut.u_oot.u_table.i_write_address
        self.oot_data = dut.u_oot.u_table.i_wdata
        self.buckets = BucketCompare(dut, env.accounts, self._error)

        self.records = []
        self.pending = None
        self.in_reset = False
        self.commits = 0
        self.ledger_compares = 0
        self.ledger_writes = 0
        self.oot_compares = 0
        self.oot_writes = 0
        self.discarded = 0
        self.unpaired = 0
        self.unchecked = 0
        self.model_commits = 0
        self.model.commit_hooks.append(self.records.append)
        self.model.listeners.append(self._on_model_event)

    def _on_model_event(self, kind, item, cycle):
        if kind == "commit":
            self.model_commits += 1

    # PER CYCLE

    def sample(self, rst_n):
        """Called in the settled phase of every cycle, after the model has stepped through it."""
        records = self.records[:]
        self.records.clear()
        if not self.model.reset_seen:
            return
        self.in_reset = not rst_n
        if not rst_n:
            if self.pending is not None:
                self.discarded += 1
            self.pending = None
            self.buckets.reset()
            return

        self._check_writes(self.pending)
        self.pending = None

        if len(records) > 1:
            self._error(records[0], f"the model committed {len(records)} events in one cycle")
        record = records[0] if records else None
        advance = int(self.advance.value)
        if not advance and record is None:
            return
        event = SlotEvent(int(self.event.value))
        committed = advance and event.kind in (EVENT_ORDER, EVENT_REPORT)
        if record is not None:
            self.commits += 1
        if committed and record is None:
            self.model.error(f"commit monitor: the gate commits {event} but the model commits nothing")
            return
        if record is not None and not committed:
            self.unpaired += 1
            self._error(record, f"the gate commits nothing (advance {advance}, event_s7 kind "
                        f"{KIND_NAMES.get(event.kind, event.kind)})")
            self.buckets.expect(record)
            return
        if record is not None:
            self._check_event(record, event)
            self.buckets.before_write(record)
            self.buckets.expect(record)
            self.pending = record

    def _check_event(self, record, event):
        model_event = record.event
        f = model_event.fields
        if record.kind.startswith("order"):
            expected = (EVENT_ORDER, f.token, f.account, f.instrument, int(f.side == SIDE_SELL), f.quantity)
            seen = (event.kind, event.token, event.account, event.instrument, event.sell, event.quantity)
        else:
            fill = f.kind in (ReportType.PARTIAL_FILL, ReportType.FILL)
            expected = (EVENT_REPORT, f.kind, f.token, f.quantity if fill else None)
            seen = (event.kind, event.report_type, event.token, event.quantity if fill else None)
        if expected != seen:
            self._error(record, f"event_s7 holds {event}")

    # WRITES

    def _check_writes(self, record):
        ledger_valid = int(self.ledger_valid.value)
        oot_valid = int(self.oot_valid.value)
        if record is None:
            if ledger_valid:
                self.model.error(f"commit monitor: ledger write of {self._seen_ledger()} with no commit in the "
                                 f"cycle before")
            if oot_valid:
                self.model.error(f"commit monitor: open-order write of {self._seen_oot()} with no commit in the "
                                 f"cycle before")
            return

        self.buckets.after_write(record, int(self.advance.value))

        self.ledger_compares += 1
        self.ledger_writes += ledger_valid
        if record.ledger is None:
            if ledger_valid:
                self._error(record, f"ledger: expected no write, seen {self._seen_ledger()}")
        elif not ledger_valid:
            self._error(record, f"ledger: expected a write of {self._show_ledger(record.key, record.ledger)}, "
                        "seen no write")
        else:
            address, entry = self._read_ledger()
            expected_address = record.key[0] << self.instrument_bits | record.key[1]
            if address != expected_address or entry != record.ledger:
                self._error(record, f"ledger: expected {self._show_ledger(record.key, record.ledger)}, "
                            f"seen {self._seen_ledger()}")

        self.oot_compares += 1
        self.oot_writes += oot_valid
        if record.oot is None:
            if oot_valid:
                self._error(record, f"open-order table: expected no write, seen {self._seen_oot()}")
        elif not oot_valid:
            self._error(record, f"open-order table: expected a write of {self._show_row(record.set, record.oot)}, "
                        "seen no write")
        else:
            address, ways = self._read_row()
            expected = [self._way_view(way) for way in record.oot]
            if address != record.set or ways != expected:
                self._error(record, f"open-order table: expected {self._show_row(record.set, record.oot)}, "
                            f"seen {self._seen_oot()}")

    def _read_ledger(self):
        address = int(self.ledger_address.value)
        data = int(self.ledger_data.value)
        entry = LedgerEntry(
            position=to_signed(field(data, 2 * LEDGER_W, LEDGER_W), LEDGER_W),
            open_buy=field(data, LEDGER_W, LEDGER_W),
            open_sell=field(data, 0, LEDGER_W),
            saturated=bool(field(data, 3 * LEDGER_W, 1)),
        )
        return address, entry

    def _read_row(self):
        """Set index and the four ways as comparable tuples, None for a way whose valid bit is clear."""
        address = int(self.oot_address.value)
        data = int(self.oot_data.value)
        ways = []
        for way in range(OOT_WAYS):
            bits = field(data, way * self.way_bits, self.way_bits)
            low = 0
            filled = field(bits, low, QUANTITY_W)
            low += QUANTITY_W
            leaves = field(bits, low, QUANTITY_W)
            low += QUANTITY_W
            instrument = field(bits, low, self.instrument_bits)
            low += self.instrument_bits
            account = field(bits, low, self.account_bits)
            low += self.account_bits
            tag = field(bits, low, self.tag_bits)
            low += self.tag_bits
            sell = field(bits, low, 1)
            acked = field(bits, low + 1, 1)
            valid = field(bits, low + 2, 1)
            if not valid:
                ways.append(None)
                continue
            token = tag * self.sets + address
            side = SIDE_SELL if sell else SIDE_BUY
            ways.append((token, account, instrument, side, leaves, filled, bool(acked)))
        return address, ways

    @staticmethod
    def _way_view(way):
        return None if way is None else way.view()

    # MESSAGES

    def _error(self, record, text):
        self.model.error(f"commit monitor: slot {record.slot - 4} committing at ready cycle {record.slot} "
                         f"({record.kind} {record.event}): {text}")

    @staticmethod
    def _show_ledger(key, entry):
        return (f"key {key} position {entry.position} open buy {entry.open_buy} open sell {entry.open_sell} "
                f"saturated {int(entry.saturated)}")

    def _seen_ledger(self):
        address, entry = self._read_ledger()
        key = (address >> self.instrument_bits, address & ((1 << self.instrument_bits) - 1))
        return self._show_ledger(key, entry)

    def _show_row(self, index, ways):
        return self._format_row(index, [self._way_view(way) for way in ways])

    def _seen_oot(self):
        return self._format_row(*self._read_row())

    @staticmethod
    def _format_row(index, views):
        parts = []
        for number, view in enumerate(views):
            if view is None:
                parts.append(f"way {number} free")
                continue
            token, account, instrument, side, leaves, filled, acked = view
            parts.append(f"way {number} token {token:#06x} acct {account} inst {instrument} side {side} "
                         f"leaves {leaves} filled {filled} acked {int(acked)}")
        return f"set {index}: " + ", ".join(parts)

    # END OF TEST

    def finish(self):
        # The buckets are compared before the last commit is set aside, because that commit decides which states
        # they may hold.
        if not self.model.reset_seen or self.in_reset:
            self.model.error("commit monitor: the test ended before reset or in reset, so the buckets were not "
                             "compared at its end")
        else:
            self.buckets.final(self.model, self.pending)

        # A commit in the last sampled cycle has its writes in a cycle that was never sampled.
        if self.pending is not None:
            self.unchecked += 1
            self.pending = None
        buckets = self.buckets
        self.log.info(
            "per-event compares: ledger %d (%d writes), open-order %d (%d writes), buckets %d (%d writes, "
            "%d held before the write, %d into a stalled cycle) over %d commits, %d discarded by reset, "
            "%d unchecked at the end; bucket compares at the end %d (%d drained, %d beside a write)",
            self.ledger_compares,
            self.ledger_writes,
            self.oot_compares,
            self.oot_writes,
            buckets.compares,
            buckets.writes,
            buckets.held,
            buckets.stalled,
            self.commits,
            self.discarded,
            self.unchecked,
            buckets.end_compares,
            buckets.end_drained,
            buckets.end_beside_write,
        )
        if self.model_commits and not (self.ledger_compares and self.oot_compares):
            self.model.error(f"commit monitor: {self.model_commits} commits but no per-event compare was made")
        if self.commits != self.model_commits:
            self.model.error(f"commit monitor: {self.commits} commit records for {self.model_commits} model commits")
        accounted = self.ledger_compares + self.discarded + self.unpaired + self.unchecked
        if accounted != self.commits:
            self.model.error(f"commit monitor: {self.commits} commits, but {self.ledger_compares} compared, "
                             f"{self.discarded} discarded by reset, {self.unpaired} unpaired and "
                             f"{self.unchecked} left unchecked")
        return dict(ledger=self.ledger_compares, oot=self.oot_compares, commits=self.commits,
                    ledger_writes=self.ledger_writes, oot_writes=self.oot_writes, buckets=buckets.compares,
                    bucket_writes=buckets.writes, bucket_writes_stalled=buckets.stalled,
                    bucket_end_compares=buckets.end_compares, bucket_end_drained=buckets.end_drained)
