from dataclasses import dataclass, replace

from unit_common import LEDGER_W, REPORT_ACK, REPORT_FILL, REPORT_PARTIAL

POSITION_MIN = -(1 << (LEDGER_W - 1))
POSITION_MAX = (1 << (LEDGER_W - 1)) - 1
OPEN_MAX = (1 << LEDGER_W) - 1


@dataclass(frozen=True)
class LedgerEntry:
    position: int = 0
    open_buy: int = 0
    open_sell: int = 0
    saturated: int = 0


ZERO_ENTRY = LedgerEntry()


def clip(value, low, high):
    """Saturates value into [low, high] and says whether it had to."""
    if value < low:
        return low, True
    if value > high:
        return high, True
    return value, False


class Ledger:
    """Sequential ledger: one call per committed event, in slot order."""

    def __init__(self):
        self.entries = {}

    def entry(self, key):
        return self.entries.get(key, ZERO_ENTRY)

    def long_exposure(self, key):
        entry = self.entry(key)
        return entry.position + entry.open_buy

    def short_exposure(self, key):
        entry = self.entry(key)
        return entry.open_sell - entry.position

    def order_flags(self, key, sell, long_room, short_room):
        """Returns (saturated, long_fail, short_fail) for an order at commit."""
        entry = self.entry(key)
        long_fail = not sell and self.long_exposure(key) > long_room
        short_fail = bool(sell) and self.short_exposure(key) > short_room
        return bool(entry.saturated), long_fail, short_fail

    def _store(self, key, entry, clipped):
        old = self.entry(key)
        if clipped:
            entry = replace(entry, saturated=1)
        self.entries[key] = entry
        return bool(entry.saturated and not old.saturated)

    def commit_order(self, key, sell, quantity):
        """Adds a passing order to its open quantity; returns whether the flag was newly set."""
        entry = self.entry(key)
        if sell:
            value, clipped = clip(entry.open_sell + quantity, 0, OPEN_MAX)
            entry = replace(entry, open_sell=value)
        else:
            value, clipped = clip(entry.open_buy + quantity, 0, OPEN_MAX)
            entry = replace(entry, open_buy=value)
        return self._store(key, entry, clipped)

    def commit_report(self, key, sell, report_type, fill, leaves):
        """Applies a known report; returns whether the flag was newly set."""
        if report_type == REPORT_ACK:
            return False
        entry = self.entry(key)
        clipped = False
        open_quantity = entry.open_sell if sell else entry.open_buy
        reduce_by = fill if report_type == REPORT_PARTIAL and fill <= leaves else leaves
        open_quantity, clipped_open = clip(open_quantity - reduce_by, 0, OPEN_MAX)
        clipped |= clipped_open
        position = entry.position
        if report_type in (REPORT_PARTIAL, REPORT_FILL):
            position, clipped_position = clip(position + (-fill if sell else fill), POSITION_MIN, POSITION_MAX)
            clipped |= clipped_position
        if sell:
            entry = replace(entry, open_sell=open_quantity, position=position)
        else:
            entry = replace(entry, open_buy=open_quantity, position=position)
        return self._store(key, entry, clipped)

    def restore(self, key, entry):
        self.entries[key] = entry
