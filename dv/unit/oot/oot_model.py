from dataclasses import dataclass

from unit_common import (
    INSTALL_WINDOW,
    OOT_WAYS,
    REPORT_ACK,
    REPORT_FILL,
    REPORT_PARTIAL,
)


@dataclass
class Way:
    valid: int = 0
    acked: int = 0
    sell: int = 0
    account: int = 0
    instrument: int = 0
    token: int = 0
    leaves: int = 0
    filled: int = 0
    installed_slot: int = -(1 << 30)

    def view(self):
        # A way with no live order reads as zero in every field
        if not self.valid:
            return (0,) * 8
        return (
            1,
            self.acked,
            self.sell,
            self.account,
            self.instrument,
            self.token,
            self.leaves,
            self.filled,
        )

    def key(self):
        return (self.sell, self.account, self.instrument)


@dataclass
class ReportResult:
    hit: bool
    leaves: int = 0
    key: tuple = None
    unknown: bool = False
    overfill: bool = False
    mismatch: bool = False


EMPTY_ROW = tuple((0,) * 8 for _ in range(OOT_WAYS))


class OpenOrderTable:
    """Sequential open-order table: one call per committed event, in slot order."""

    def __init__(self, open_orders):
        self.sets = open_orders // OOT_WAYS
        self.rows = [[Way() for _ in range(OOT_WAYS)] for _ in range(self.sets)]

    def set_of(self, token):
        return token % self.sets

    def find(self, token):
        for index, way in enumerate(self.rows[self.set_of(token)]):
            if way.valid and way.token == token:
                return index
        return None

    def entry(self, token):
        index = self.find(token)
        return None if index is None else self.rows[self.set_of(token)][index]

    def live_tokens(self):
        return [way.token for row in self.rows for way in row if way.valid]

    def row_view(self, set_index):
        return tuple(way.view() for way in self.rows[set_index])

    # ORDERS
    def order_check(self, token):
        """Returns (duplicate, full) for an order at commit."""
        row = self.rows[self.set_of(token)]
        duplicate = any(way.valid and way.token == token for way in row)
        full = all(way.valid for way in row)
        return duplicate, full

    def install(self, event, slot):
        row = self.rows[self.set_of(event.token)]
        index = next(i for i, way in enumerate(row) if not way.valid)
        row[index] = Way(
            valid=1,
            acked=0,
            sell=event.sell,
            account=event.account,
            instrument=event.instrument,
            token=event.token,
            leaves=event.quantity,
            filled=0,
            installed_slot=slot,
        )

    # REPORTS
    def peek(self, token, slot):
        """Returns the entry a report committed in the given slot would find, or None."""
        index = self.find(token)
        if index is None:
            return None
        way = self.rows[self.set_of(token)][index]
        if 1 <= slot - way.installed_slot <= INSTALL_WINDOW:
            return None
        return way

    def report(self, event, slot):
        """Applies a report committed in the given slot and returns what it did."""
        # An install in one of the four slots before the report hides the entry from it
        way = self.peek(event.token, slot)
        if way is None:
            return ReportResult(hit=False, unknown=True)

        fill = event.quantity
        leaves = way.leaves
        result = ReportResult(hit=True, leaves=leaves, key=way.key())
        if event.report_type == REPORT_ACK:
            way.acked = 1
        elif event.report_type == REPORT_PARTIAL:
            if fill <= leaves:
                way.leaves = leaves - fill
                way.filled += fill
                if way.leaves == 0:
                    way.valid = 0
            else:
                result.overfill = True
                way.valid = 0
        else:
            if event.report_type == REPORT_FILL and fill != leaves:
                result.mismatch = True
            way.valid = 0
        return result
