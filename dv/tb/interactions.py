"""Interaction bins of the commit sequence, the reject stream and the corner cases, collected from the model."""

import json
from collections import Counter

from model.records import Reason, Reg

# BIN LIST

KINDS = ("order_pass", "order_reject", "ack", "partial_fill", "fill", "cancel", "reject", "unknown")
ORDER_KINDS = ("order_pass", "order_reject")
FILL_KINDS = ("partial_fill", "fill")
GROUPS = ("ledger", "set")
DISTANCES = (1, 2, 3, 4)
ORDER_BEATS = 4
RESULTS_FILE = "interactions.jsonl"
HORIZON = 4096  # clock cycles kept for matching, longer than any stall of the tests
CONTROL = int(Reg.CONTROL)

# Ready cycles from the later event's table read to its commit (stages 5 and 4 to stage 7)
READ_TO_COMMIT = {"ledger": 2, "set": 3}

CORNERS = (
    "fill_meets_order partial_fill d1",
    "fill_meets_order partial_fill d2",
    "fill_meets_order fill d1",
    "fill_meets_order fill d2",
    "fill_meets_order after_order",
    "commit_mid_burst straddle",
    "commit_mid_burst edge",
    "kill_mid_order pin",
    "kill_mid_order register",
    "framing truncated_1",
    "framing truncated_2",
    "framing truncated_3",
    "framing overlong_5",
    "framing overlong_6_plus",
    "framing truncated_back_to_back",
    "framing overlong_back_to_back",
    "rate_rollover account_in_flight",
    "rate_rollover account_at_commit",
    "rate_rollover account_refilled_next",
    "rate_rollover global_in_flight",
    "rate_rollover global_at_commit",
    "rate_rollover global_refilled_next",
)

CLOSE_ORDERS = "two orders' slots are at least four ready cycles apart, since an order is four beats"
NO_KEY = "an unknown report has no ledger key"
QUEUE_AHEAD = (
    "a report accepted with an order's first beat (ready cycle t) finds at most two older reports, which take "
    "slots t and t + 1, so it takes slot t + 1 or t + 2, before the order's slot t + 3"
)

TABLE_GROUPS = ("ledger pairs", "set pairs", "reject stream", "corner cases")


def pair_bin(group, earlier, later, distance, stalled):
    return f"{group} {earlier}>{later} d{distance} {'stall' if stalled else 'flow'}"


def reason_bin(code, stalled):
    return f"reject {Reason(code).name} {'stalled' if stalled else 'flowing'}"


def bins():
    """Every bin in table order, as {name: (table group, reason it cannot be reached or None)}."""
    table = {}
    for group in GROUPS:
        for earlier in KINDS:
            for later in KINDS:
                for distance in DISTANCES:
                    why = None
                    if earlier in ORDER_KINDS and later in ORDER_KINDS and distance < ORDER_BEATS:
                        why = CLOSE_ORDERS
                    elif group == "ledger" and "unknown" in (earlier, later):
                        why = NO_KEY
                    for stalled in (False, True):
                        table[pair_bin(group, earlier, later, distance, stalled)] = (f"{group} pairs", why)
    for reason in Reason:
        for stalled in (False, True):
            table[reason_bin(reason, stalled)] = ("reject stream", None)
    for name in CORNERS:
        table[name] = ("corner cases", QUEUE_AHEAD if name == "fill_meets_order after_order" else None)
    return table


# COLLECTOR


class Interactions:
    """Counts bin hits from the model's commit records and the port samples of one test."""

    def __init__(self, env):
        self.env = env
        self.model = env.model
        self.hits = Counter()
        self.model.commit_hooks.append(self._on_commit)
        env.subscribers.append(self._on_event)
        env.sample_hooks.append(self._on_sample)
        self._clear()

    def _clear(self):
        self.recent = {}  # commit index -> record, last few slots
        self.reject_stalled = False
        self.frame = None  # [first cycle, first ready index, beats]
        self.last_frame = None  # (first cycle, first ready index, beats, last ready index)
        self.commits = []  # BVALID cycles of accepted COMMITs
        self.kill_rises = []  # (cycle, source)
        self.kill_pin = 0
        self.kill_active = 0
        self.window_before = None  # (clock cycle, window number) of the cycle before the one being sampled
        self.window_next = None
        self.fills = {}  # accept cycle -> [(key, commit index, kind)]
        self.orders = {}  # first-beat cycle -> [(key, commit index, kind)]
        self.emptied = {}  # account or "global" -> (commit index, stage-4 window)

    # COMMIT SEQUENCE

    def _on_commit(self, record):
        index = record.slot
        self.recent[index] = record
        if len(self.recent) > 2 * DISTANCES[-1]:
            self.recent = {slot: kept for slot, kept in self.recent.items() if slot >= index - DISTANCES[-1]}
        self._pairs(record)
        if record.kind in ORDER_KINDS:
            self._rate(record)
            self._meet(self.orders, self.fills, record.event.cycle0, record)
        elif record.kind in FILL_KINDS:
            self._meet(self.fills, self.orders, record.event.accept_cycle, record)

    def _pairs(self, record):
        for group in GROUPS:
            read = record.ledger_read_cycle if group == "ledger" else record.oot_read_cycle
            if read is None:
                continue
            stalled = record.cycle - read > READ_TO_COMMIT[group]
            for distance in DISTANCES:
                earlier = self.recent.get(record.slot - distance)
                if earlier is None:
                    continue
                if group == "ledger":
                    same = record.key is not None and earlier.key == record.key
                else:
                    same = earlier.set == record.set
                if same:
                    self.hits[pair_bin(group, earlier.kind, record.kind, distance, stalled)] += 1

    def _meet(self, own, other, cycle, record):
        """A fill accepted in the cycle of an order's first beat, on the same key, whichever commits second."""
        if record.key is None:
            return
        for key, index, kind in other.get(cycle, ()):
            if key != record.key:
                continue
            if (record.kind in ORDER_KINDS) != (index < record.slot):
                self.hits["fill_meets_order after_order"] += 1
            else:
                fill = kind if record.kind in ORDER_KINDS else record.kind
                self.hits[f"fill_meets_order {fill} d{abs(record.slot - index)}"] += 1
        own.setdefault(cycle, []).append((record.key, record.slot, record.kind))
        if len(own) > 256:
            for table in (own, other):
                for old in [c for c in table if c < cycle - HORIZON]:
                    del table[old]

    def _rate(self, record):
        order = record.event
        window = order.window
        account = record.key[0]
        model = self.model
        for bucket in (account, "global"):
            name = "account" if bucket == account else "global"
            emptied = self.emptied.pop(bucket, None)
            if emptied is not None and emptied[0] == record.slot - ORDER_BEATS and window > emptied[1]:
                self.hits[f"rate_rollover {name}_refilled_next"] += 1
            if record.kind != "order_pass":
                continue
            level = model.buckets[account][0] if bucket == account else model.global_bucket[0]
            if level:
                continue
            self.emptied[bucket] = (record.slot, window)
            if model.win_w > window:
                self.hits[f"rate_rollover {name}_in_flight"] += 1
            before = self.window_before
            if before is not None and before[0] == record.cycle - 1 and model.win_w > before[1]:
                self.hits[f"rate_rollover {name}_at_commit"] += 1

    # PORTS AND REGISTERS

    def _on_event(self, kind, item, cycle):
        if kind == "reset":
            self._clear()
        elif kind == "csr_write":
            address, _, resp = item
            if address == Reg.COMMIT and resp == 0:
                self.commits.append(cycle)
                del self.commits[:-8]

    def _on_sample(self, s):
        model = self.model
        if not s.rst_n or not model.init_done:
            return
        cycle = model.cycle
        # The model has already stepped its window counter to the next cycle.
        self.window_before = self.window_next
        self.window_next = (cycle + 1, model.win_w)

        # reject stream
        if s.rej_valid:
            if s.rej_ready:
                self.hits[reason_bin(s.rej_data >> 8 & 0xFF, self.reject_stalled)] += 1
                self.reject_stalled = False
            else:
                self.reject_stalled = True

        # kill switch
        register = model.regs[CONTROL] & 1
        active = s.kill | register
        if active and not self.kill_active:
            self.kill_rises.append((cycle, "pin" if s.kill and not self.kill_pin else "register"))
            del self.kill_rises[:-8]
        self.kill_pin = s.kill
        self.kill_active = active

        # order frames
        if not (s.order_valid and s.order_ready):
            return
        ready = model.ready_index - 1
        if self.frame is None:
            self.frame = [cycle, ready, 0]
            self._first_beat(cycle, ready)
        self.frame[2] += 1
        if s.order_last:
            self._frame_end(cycle, ready)

    def _first_beat(self, cycle, ready):
        last = self.last_frame
        if last is None or last[3] != ready - 1:
            return
        if last[2] != ORDER_BEATS:
            self.hits["framing " + ("truncated" if last[2] < ORDER_BEATS else "overlong") + "_back_to_back"] += 1
            return
        if last[1] != ready - ORDER_BEATS:
            return
        for commit in self.commits:
            if last[0] <= commit < cycle:
                self.hits["commit_mid_burst straddle"] += 1
                if commit == cycle - 1:
                    self.hits["commit_mid_burst edge"] += 1

    def _frame_end(self, cycle, ready):
        first, first_ready, beats = self.frame
        self.frame = None
        self.last_frame = (first, first_ready, beats, ready)
        if beats < ORDER_BEATS:
            self.hits[f"framing truncated_{beats}"] += 1
        elif beats == ORDER_BEATS + 1:
            self.hits["framing overlong_5"] += 1
        elif beats > ORDER_BEATS + 1:
            self.hits["framing overlong_6_plus"] += 1
        else:
            for rise, source in self.kill_rises:
                if first < rise <= cycle:
                    self.hits[f"kill_mid_order {source}"] += 1

    # RESULTS

    def write(self, path, module):
        with open(path, "a") as stream:
            stream.write(json.dumps(dict(module=module, hits=dict(self.hits))) + "\n")
