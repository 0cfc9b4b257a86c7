"""Order and report records, a session layer that answers forwarded orders with execution reports, and a
planner for bursts of reports that form chosen event pairs."""

from collections import Counter

from model.records import (
    BEAT_BYTES,
    ORDER_BEATS,
    ORDER_LENGTH,
    REPORT_BEATS,
    REPORT_LENGTH,
    SIDE_BUY,
    VERSION,
    ReportType,
    order_beat0,
    report_beat0,
)
from tb.interactions import DISTANCES, KINDS, ORDER_KINDS, pair_bin


def order_bytes(
    rng,
    account,
    instrument,
    side=SIDE_BUY,
    token=0,
    quantity=1,
    price=0,
    version=VERSION,
    length=ORDER_LENGTH,
    beats=ORDER_BEATS,
):
    """An order record of the given number of beats; beats past beat 0 carry random bytes."""
    beat0 = order_beat0(account, instrument, side, token, quantity, price, version, length)
    data = beat0.to_bytes(BEAT_BYTES, "little")
    return data + bytes(rng.getrandbits(8) for _ in range(BEAT_BYTES * (beats - 1)))


def report_bytes(rng, kind, token, quantity=0, price=0, version=VERSION, length=REPORT_LENGTH, beats=REPORT_BEATS):
    beat0 = report_beat0(kind, token, quantity, price, version, length, reserved=rng.getrandbits(24))
    data = beat0.to_bytes(BEAT_BYTES, "little")
    return data + bytes(rng.getrandbits(8) for _ in range(BEAT_BYTES * (beats - 1)))


class Session:
    """Plays the exchange side: every forwarded order gets reports until it closes.

    It follows the orders that the model saw leave on the forward stream, so it never answers an order
    before it has left the gate unless a test asks for that on purpose.
    """

    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.live = {}
        self.closed = 0
        env.subscribers.append(self._on_event)

    def _on_event(self, kind, item, cycle):
        if kind == "output" and item.code == 0:
            self.live[item.fields.token] = [item.fields.quantity, False]
        elif kind == "reset":
            self.live.clear()

    def next_report(self, overfill=0.03, mismatch=0.03):
        """Pick a live token and a report for it; returns record bytes, or None when nothing is live."""
        if not self.live:
            return None
        token = self.rng.choice(list(self.live))
        leaves, acked = self.live[token]
        roll = self.rng.random()
        if not acked and roll < 0.3:
            self.live[token][1] = True
            return report_bytes(self.rng, ReportType.ACK, token)
        if roll < 0.6 and leaves > 1:
            fill = self.rng.randint(1, leaves - 1)
            if self.rng.random() < overfill:
                fill = leaves + self.rng.randint(1, 1000)
                del self.live[token]
                self.closed += 1
            else:
                self.live[token][0] = leaves - fill
            return report_bytes(self.rng, ReportType.PARTIAL_FILL, token, fill, self.rng.randint(-5000, 5000))
        del self.live[token]
        self.closed += 1
        if roll < 0.85:
            fill = leaves
            if self.rng.random() < mismatch:
                fill = max(0, leaves + self.rng.randint(-3, 3))
            return report_bytes(self.rng, ReportType.FILL, token, fill, self.rng.randint(-5000, 5000))
        kind = ReportType.CANCEL if roll < 0.95 else ReportType.REJECT
        return report_bytes(self.rng, kind, token)

    def report_for(self, token, kind):
        """A report of the given type for a live token, keeping the session's leaves in step."""
        leaves = self.live[token][0]
        if kind == ReportType.ACK:
            self.live[token][1] = True
            return report_bytes(self.rng, kind, token)
        if kind == ReportType.PARTIAL_FILL and leaves > 1:
            fill = self.rng.randint(1, leaves - 1)
            self.live[token][0] = leaves - fill
            return report_bytes(self.rng, kind, token, fill, self.rng.randint(-5000, 5000))
        del self.live[token]
        self.closed += 1
        fill = leaves if kind in (ReportType.PARTIAL_FILL, ReportType.FILL) else 0
        return report_bytes(self.rng, kind, token, fill, self.rng.randint(-5000, 5000))


class Tokens:
    """Hands out tokens that are not live, with an option to reuse a live one on purpose."""

    def __init__(self, rng, session, space=1 << 16):
        self.rng = rng
        self.session = session
        self.space = space
        self.next = rng.randrange(space)
        self.pending = set()

    def fresh(self):
        while True:
            token = self.next
            self.next = (self.next + self.rng.randint(1, 7)) % self.space
            if token not in self.session.live:
                return token

    def live(self):
        if not self.session.live:
            return self.fresh()
        return self.rng.choice(list(self.session.live))


# PAIR PLANNING

QUEUED_REPORTS = 3  # reports that can wait for a slot while the gate stalls
REPORT_NAMES = {
    ReportType.ACK: "ack",
    ReportType.PARTIAL_FILL: "partial_fill",
    ReportType.FILL: "fill",
    ReportType.CANCEL: "cancel",
    ReportType.REJECT: "reject",
}
BURST_SIZES = (3, 4, 5, 6)
ORDER_DELAYS = (None, 0, 1, 2)
PLAN_TRIES = 4  # layouts filled in for each burst


def queued_slots(count, order_slot=None, stalled=False):
    """Slots of a burst of reports, counted from the first ready cycle after a stall, when the first three
    waited through the stall and the rest follow back to back, two beats each. A report arrives every two
    cycles, so it arrives every ready cycle while every other cycle stalls."""
    slots = []
    slot = 0
    spacing = 1 if stalled else 2
    for index in range(count):
        eligible = 0 if index < QUEUED_REPORTS else QUEUED_REPORTS + spacing * (index - QUEUED_REPORTS)
        slot = max(slot, eligible)
        if slot == order_slot:
            slot += 1
        slots.append(slot)
        slot += 1
    return slots


class PairPlan:
    """Lays out a burst of reports, and perhaps one order, on one ledger key so that the event pairs it forms
    are the ones that are furthest below the quota. The key's orders use a few open-order sets, and two
    events pair in the set group only when their tokens share a set."""

    def __init__(self, rng, hits, quota, sets):
        self.rng = rng
        self.hits = hits
        self.quota = quota
        self.sets = sets  # number of open-order sets
        self.names = {}  # (same set, earlier kind, later kind, distance, stalled) -> bin names of the pair
        self.pairs = {False: [], True: []}  # stalled -> (bin name, earlier kind, later kind, distance)
        for earlier in KINDS:
            for later in KINDS:
                for distance in DISTANCES:
                    for stalled in (False, True):
                        ledger = pair_bin("ledger", earlier, later, distance, stalled)
                        same = pair_bin("set", earlier, later, distance, stalled)
                        known = "unknown" not in (earlier, later)
                        self.names[(False, earlier, later, distance, stalled)] = (ledger,) if known else ()
                        self.names[(True, earlier, later, distance, stalled)] = (same, ledger) if known else (same,)
                        if earlier not in ORDER_KINDS or later not in ORDER_KINDS:
                            self.pairs[stalled] += [(name, earlier, later, distance)
                                                    for name in self.names[(True, earlier, later, distance,
                                                                            stalled)]]

    def _pairs(self, timeline, slot, event, stalled):
        kind, index = event
        names = ()
        for earlier_slot, (earlier_kind, earlier_set) in timeline:
            distance = slot - earlier_slot
            if distance in DISTANCES:
                names += self.names[(earlier_set == index, earlier_kind, kind, distance, stalled)]
        return names

    def _choices(self, item, live, free):
        if item == "order":
            return [("order_pass", None, index) for index, ways in free.items() if ways > 0] + \
                [("order_reject", None, index) for index in free]
        choices = [("unknown", None, index) for index in free]
        by_set = {index: [token for token in sorted(live) if token % self.sets == index] for index in free}
        for name in REPORT_NAMES.values():
            for index, tokens in by_set.items():
                if not tokens:
                    continue
                if name == "partial_fill":
                    token = max(tokens, key=lambda token: live[token])
                else:
                    token = self.rng.choice(tokens)
                choices.append((name, token, index))
        return choices

    def _fill(self, events, earlier, live, free, stalled, last, forced):
        live = dict(live)
        free = dict(free)
        timeline = list(earlier)
        planned = Counter()
        layout = []
        score = 0
        final = max(number for number, (_, item) in enumerate(events) if item == "report")
        for number, (slot, item) in enumerate(events):
            choices = self._choices(item, live, free)
            if number in forced:
                choices = [choice for choice in choices if choice[0] == forced[number]] or choices
            if last is not None and number == final:
                choices = [last]
            # Among equal gains, a report that leaves its order open is preferred while few are open, so that
            # later reports have tokens, and one that closes it while the sets are nearly full, so that orders
            # can pass.
            crowded = len(live) > sum(free.values()) + len(live) // 2
            best = None
            for kind, token, index in choices:
                names = self._pairs(timeline, slot, (kind, index), stalled)
                gain = sum(max(0, self.quota - self.hits[name] - planned[name]) for name in names)
                keeps = token is None or kind == "ack" or (kind == "partial_fill" and live[token] > 1)
                rank = (gain, keeps != crowded, self.rng.random())
                if best is None or rank > best[0]:
                    best = (rank, kind, token, index, names)
            (gain, _, _), kind, token, index, names = best
            score += gain
            planned.update(names)
            timeline.append((slot, (kind, index)))
            layout.append((slot, item, kind, token, index))
            if kind == "order_pass":
                free[index] -= 1
            elif token in live:
                if kind == "partial_fill" and live[token] > 1:
                    live[token] = 1
                elif kind != "ack":
                    del live[token]
                    free[index] += 1
        return score, layout

    def _shortfalls(self, stalled):
        """(hits missing, earlier kind, later kind, distance) of every pair bin below the quota."""
        return [(self.quota - self.hits[name], earlier, later, distance)
                for name, earlier, later, distance in self.pairs[stalled] if self.hits[name] < self.quota]

    def need(self, stalled):
        """Hits still missing from the stalled or the flowing pair bins."""
        return sum(need for need, *_ in self._shortfalls(stalled))

    def _place(self, target, events, earlier):
        """Event numbers at which the target pair fits the layout, as {number: kind}, or None."""
        first, second, distance = target
        places = []
        for number, (slot, item) in enumerate(events):
            if (item == "order") != (second in ORDER_KINDS):
                continue
            for earlier_slot, (kind, _) in earlier:
                if earlier_slot == slot - distance and kind == first:
                    places.append({number: second})
            for other, (other_slot, other_item) in enumerate(events):
                if other_slot == slot - distance and (other_item == "order") == (first in ORDER_KINDS):
                    places.append({other: first, number: second})
        return self.rng.choice(places) if places else None

    def plan(self, earlier, live, free, stalled, sizes=BURST_SIZES, delays=ORDER_DELAYS, last=None):
        """earlier holds (slot, (kind, set)) of the events in flight, live maps each usable token to its
        leaves, free maps each set of the key to its free ways, and last, if given, fixes (kind, token, set)
        of the last report. Only a few layouts are tried, those that can form the pair furthest below the
        quota first. Returns the score, the layout as a list of (slot, "report" or "order", kind, token, set),
        and the number of ready cycles the order waits."""
        missing = self._shortfalls(stalled)
        target = None
        if missing:
            most = max(need for need, *_ in missing)
            target = tuple(self.rng.choice([pair for need, *pair in missing if need == most]))
        candidates = []
        for count in sizes:
            for delay in delays:
                order_slot = None if delay is None else QUEUED_REPORTS + delay
                events = [(slot, "report") for slot in queued_slots(count, order_slot, stalled)]
                if order_slot is not None:
                    events = sorted(events + [(order_slot, "order")])
                forced = self._place(target, events, earlier) if target is not None else None
                candidates.append((forced is not None, self.rng.random(), events, forced or {}, delay))
        best = None
        for _, _, events, forced, delay in sorted(candidates, reverse=True)[:PLAN_TRIES]:
            score, layout = self._fill(events, earlier, live, free, stalled, last, forced)
            if best is None or score > best[0]:
                best = (score, layout, delay)
        return best
