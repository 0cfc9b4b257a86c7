"""Order and report records, and a session layer that answers forwarded orders with execution reports."""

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
