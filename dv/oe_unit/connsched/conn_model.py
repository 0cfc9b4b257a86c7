"""Cycle model of the connection table, written from the interface specification and the unit
contract: commands, receive rules, acknowledgements, duplicate ACKs, retransmission timers, window
probes and closes."""

import copy
from dataclasses import dataclass, field

MASK32 = 0xFFFFFFFF
TICK_BITS = 8
BACKOFF_STEPS = 16
TIMER_MAX = 0xFFFF

# Enumerations of the shared package
FRAME_MESSAGE, FRAME_ACK, FRAME_HOST, FRAME_RETRANSMIT, FRAME_PROBE = range(5)
CLOSED, ESTABLISHED, DRAINING, RESET, FAILED = range(5)
CLOSE_ABORT, CLOSE_RESET, CLOSE_FAILED, CLOSE_DRAINED = range(4)
OPEN, DRAIN, ABORT = range(3)
TCP_FIN, TCP_SYN, TCP_RST, TCP_PSH, TCP_ACK = (1 << bit for bit in range(5))
LIVE = (ESTABLISHED, DRAINING)


class Layout:
    """A packed structure: fields listed from the most significant one."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = sum(width for _, width in fields)

    def pack(self, **values):
        word = 0
        for name, width in self.fields:
            word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
        return word

    def unpack(self, word):
        values = {}
        for name, width in reversed(self.fields):
            values[name] = word & ((1 << width) - 1)
            word >>= width
        return values


COMMAND = Layout(("kind", 2), ("conn", 5), ("snd_nxt", 32), ("rcv_nxt", 32), ("snd_window", 16),
                 ("snd_scale", 4))
TIMER_CONFIG = Layout(("timeout", 16), ("backoff_limit", 4), ("retry_limit", 4))
HEAD = Layout(("valid", 1), ("due", 1), ("complete", 1), ("dropped", 1), ("spec", 1), ("vidx", 5),
              ("length", 9), ("desc", 6), ("word_offset", 10), ("sum", 16), ("generation", 2))
GRANT_EVENT = Layout(("kind", 3), ("conn", 5), ("length", 9))
ROLLBACK = Layout(("conn", 5), ("length", 9))
FRAME_DONE = Layout(("kind", 3), ("conn", 5), ("length", 9), ("good", 1), ("late", 1), ("spec", 1),
                    ("dropped", 1), ("vidx", 5), ("desc", 6), ("ack", 32), ("generation", 2), ("stale", 1))
SUMMARY = Layout(("conn", 5), ("seq", 32), ("ack", 32), ("window", 16), ("flags", 8),
                 ("payload_length", 11), ("checksum_ok", 1), ("fcs_ok", 1), ("stored", 1), ("stale", 1))
DECISION = Layout(("deliver", 1), ("conn", 5), ("skip", 11), ("bytes", 11))
RELEASE = Layout(("conn", 5), ("bytes", 16))
VIEW = Layout(("state", 3), ("generation", 2), ("snd_una", 32), ("snd_gnt", 32), ("snd_nxt", 32),
              ("rcv_nxt", 32), ("snd_wnd", 32), ("pending_ack", 1), ("ack_owed", 1), ("fin_received", 1), ("go_back", 1),
              ("probe", 1), ("probe_wanted", 1), ("dup_count", 2), ("retries", 4), ("backoff", 4), ("timer_running", 1),
              ("timer_ticks", 16), ("recover", 32))
EVENT_NAMES = ("delivered", "trimmed", "out_of_order", "old_segment", "acked", "dup_ack", "fast_retransmit",
               "timeout", "peer_reset", "challenge", "fin", "drained", "failed")
EVENTS = Layout(*((name, 1) for name in EVENT_NAMES))


def sdiff(later, earlier):
    """Signed distance of two sequence numbers, modulo 2^32."""
    value = (later - earlier) & MASK32
    return value - (1 << 32) if value & 0x80000000 else value


def timeout_ticks(timeout, backoff):
    return min(TIMER_MAX, max(1, timeout) << backoff)


@dataclass
class Connection:
    state: int = CLOSED
    generation: int = 0
    snd_una: int = 0
    snd_gnt: int = 0
    snd_nxt: int = 0
    rcv_nxt: int = 0
    snd_wnd: int = 0
    wl1: int = 0
    wl2: int = 0
    scale: int = 0
    recover: int = 0
    pending_ack: int = 0
    ack_owed: int = 0
    fin_received: int = 0
    go_back: int = 0
    probe: int = 0
    dup_count: int = 0
    retries: int = 0
    backoff: int = 0
    timer_running: int = 0
    timer_ticks: int = 0
    probe_wanted: int = 0  # as seen one cycle late

    @property
    def live(self):
        return self.state in LIVE

    def view(self):
        return dict(state=self.state, generation=self.generation, snd_una=self.snd_una, snd_gnt=self.snd_gnt,
                    snd_nxt=self.snd_nxt, rcv_nxt=self.rcv_nxt, snd_wnd=self.snd_wnd,
                    pending_ack=self.pending_ack, ack_owed=self.ack_owed, fin_received=self.fin_received,
                    go_back=self.go_back,
                    probe=self.probe, probe_wanted=self.probe_wanted, dup_count=self.dup_count, retries=self.retries, backoff=self.backoff,
                    timer_running=self.timer_running, timer_ticks=self.timer_ticks, recover=self.recover)


@dataclass
class Inputs:
    """Everything the table sees in one cycle. Absent events are None."""

    time: int = 0
    timer_config: dict = field(default_factory=lambda: dict(timeout=1406, backoff_limit=6, retry_limit=8))
    rcv_window: list = field(default_factory=list)
    txbuf_empty: list = field(default_factory=list)
    heads: list = field(default_factory=list)  # dicts with valid, complete, dropped, length
    command: dict = None
    grant_event: dict = None
    rollback: dict = None
    frame_done: dict = None
    summary: dict = None


@dataclass
class Outputs:
    views: list
    retransmit_start: list
    retransmit_single: list
    close: list
    close_reason: list
    release: dict = None
    decision: dict = None
    events: dict = field(default_factory=lambda: {name: 0 for name in EVENT_NAMES})


class ConnModel:
    def __init__(self, connections):
        self.connections = connections
        self.reset()

    def reset(self):
        count = self.connections
        self.conns = [Connection() for _ in range(count)]
        self.timeouts = [TIMER_MAX] * BACKOFF_STEPS
        self.segment = None  # results of the previous cycle's summary, applied this cycle
        self.decision = None  # decision of the previous cycle's stored summary
        self.close_reason = [CLOSE_ABORT] * count
        self.out = Outputs(views=[conn.view() for conn in self.conns], retransmit_start=[0] * count,
                           retransmit_single=[0] * count, close=[0] * count, close_reason=[CLOSE_ABORT] * count)

    # SEGMENT RULES, decided from the fields of the summary cycle
    def decide(self, summary, conn, aborted):
        old = self.conns[conn]
        # A stale summary belongs to a connection that closed after its classification
        ok = (summary["checksum_ok"] and summary["fcs_ok"] and not summary.get("stale", 0) and old.live
              and not aborted)
        flags = summary["flags"]
        seq, ack, payload = summary["seq"], summary["ack"], summary["payload_length"]
        rcv = old.rcv_nxt
        result = dict(conn=conn, ok=ok, advance=False, window=False, dup=False, deliver=False, fin=False,
                      reset=False, challenge=False, pending=False, trimmed=False, old=False, out_of_order=False,
                      seq=seq, ack=ack, window_scaled=(summary["window"] << old.scale) & MASK32,
                      end=(seq + payload) & MASK32, acked=(ack - old.snd_una) & 0xFFFF, skip=0,
                      bytes=payload)
        if not ok:
            return result
        start = sdiff(seq, rcv)
        if flags & TCP_RST:
            if start == 0:
                result["reset"] = True
            elif 0 < (seq - rcv) & MASK32 < self.rcv_window[conn]:
                result["challenge"] = result["pending"] = True
            return result
        if flags & TCP_SYN:
            result["challenge"] = result["pending"] = True
            return result

        has_ack = bool(flags & TCP_ACK)
        if has_ack and sdiff(ack, old.snd_nxt) > 0:
            result["pending"] = True
            return result
        # ACK and window
        if has_ack:
            past_una = sdiff(ack, old.snd_una)
            result["advance"] = past_una > 0
            newer = past_una > 0 or sdiff(seq, old.wl1) > 0 or (seq == old.wl1 and sdiff(ack, old.wl2) >= 0)
            result["window"] = past_una >= 0 and newer
            result["dup"] = (not flags & TCP_FIN and payload == 0 and ack == old.snd_una
                             and result["window_scaled"] == old.snd_wnd and old.snd_una != old.snd_nxt)
        # Data and FIN
        if payload == 0:
            result["pending"] = start != 0
            in_order = start == 0
        else:
            result["pending"] = True
            in_order = False
            if summary["stored"]:
                if start + payload <= 0:
                    result["old"] = True
                elif start > 0:
                    result["out_of_order"] = True
                elif not old.fin_received:
                    in_order = True
                    result["deliver"] = True
                    if start < 0:
                        result["trimmed"] = True
                        result["skip"] = -start
                        result["bytes"] = start + payload
        if flags & TCP_FIN and in_order and not old.fin_received:
            result["fin"] = result["pending"] = True
        return result

    def step(self, inputs):
        count = self.connections
        old = self.conns
        new = copy.deepcopy(old)
        self.rcv_window = inputs.rcv_window
        command = inputs.command
        opened = [False] * count
        drained_by_command = [False] * count
        aborted = [False] * count
        if command is not None:
            {OPEN: opened, DRAIN: drained_by_command, ABORT: aborted}[command["kind"]][command["conn"]] = True
        out = Outputs(views=[], retransmit_start=[0] * count, retransmit_single=[0] * count, close=[0] * count,
                      close_reason=list(self.close_reason))
        events = out.events

        # Second cycle of the previous summary. The segment reaches a live connection that no
        # command closes now; it is applied unless the tick below closes that connection.
        segment = self.segment
        decision = self.decision
        reaching = segment is not None and old[segment["conn"]].live and not aborted[segment["conn"]]
        seg_conn = segment["conn"] if reaching else -1
        applied = False

        # First cycle of this summary
        self.segment = None
        self.decision = None
        summary = inputs.summary
        if summary is not None:
            result = self.decide(summary, summary["conn"], aborted[summary["conn"]])
            if summary["stored"]:
                self.decision = dict(deliver=int(result["deliver"]), conn=summary["conn"],
                                     skip=result["skip"] if result["trimmed"] else 0,
                                     bytes=result["bytes"] if result["trimmed"] else summary["payload_length"])
            if result["ok"]:
                self.segment = result

        # Tick of one connection
        tick = inputs.time & ((1 << TICK_BITS) - 1)
        config = inputs.timer_config

        for conn in range(count):
            was, now = old[conn], new[conn]
            segment_here = conn == seg_conn
            advance = segment_here and segment["advance"]
            reset = segment_here and segment["reset"]
            frame = inputs.frame_done
            done = (frame is not None and frame["kind"] != FRAME_HOST and frame["conn"] == conn
                    and not frame.get("stale", 0) and frame["generation"] == was.generation and was.live)
            good_message = done and frame["kind"] == FRAME_MESSAGE and frame["good"]

            # Tick: drain end, or the expiry unless the ACK of this cycle advanced snd_una. The segment
            # of the cycle goes before the tick, so a pending ACK it sets holds the drain too.
            ticking = tick == conn and was.live and not aborted[conn] and not reset
            pending_at_tick = was.pending_ack or (segment_here and segment["pending"])
            drain_end = (ticking and (was.state == DRAINING or drained_by_command[conn]) and inputs.txbuf_empty[conn]
                         and not pending_at_tick)
            expiry = ticking and not drain_end and not advance and was.timer_running and was.timer_ticks == 1
            outstanding = was.snd_una != was.snd_nxt
            fail = expiry and outstanding and was.retries + 1 > config["retry_limit"]
            go_back = expiry and outstanding and not fail
            probe = expiry and not outstanding and was.probe_wanted
            if expiry and outstanding:
                events["timeout"] = 1
            closing = aborted[conn] or reset or drain_end or fail
            # A close at the tick of the segment's second cycle leaves the segment without effect
            segment_applied = segment_here and not (drain_end or fail)
            applied = applied or segment_applied
            fast = (segment_applied and segment["dup"] and was.dup_count == 2 and not was.go_back
                    and not (expiry and outstanding) and not closing)

            # State and close
            if opened[conn]:
                now.state = ESTABLISHED
                now.generation = (was.generation + 1) % 4
            elif aborted[conn]:
                now.state = CLOSED
                self.close_reason[conn] = CLOSE_ABORT
            elif reset:
                now.state = RESET
                self.close_reason[conn] = CLOSE_RESET
            elif drain_end:
                now.state = CLOSED
                self.close_reason[conn] = CLOSE_DRAINED
                events["drained"] = 1
            elif fail:
                now.state = FAILED
                self.close_reason[conn] = CLOSE_FAILED
                events["failed"] = 1
            elif drained_by_command[conn]:
                now.state = DRAINING
            out.close[conn] = int(was.live and closing)
            out.close_reason[conn] = self.close_reason[conn]
            if fast:
                events["fast_retransmit"] = 1
            out.retransmit_start[conn] = int(go_back or fast)
            out.retransmit_single[conn] = int(fast)

            # Probe wanted: a complete head that does not fit while nothing is outstanding
            head = inputs.heads[conn]
            now.probe_wanted = int(was.live and not closing and head["valid"] and head["complete"] and not head["dropped"]
                                   and was.snd_una == was.snd_nxt == was.snd_gnt
                                   and sdiff(was.snd_gnt + head["length"], was.snd_una) > was.snd_wnd)

            # Sequence fields
            if opened[conn]:
                start, rcv = command["snd_nxt"], command["rcv_nxt"]
                now.snd_una = now.snd_gnt = now.snd_nxt = now.wl2 = now.recover = start
                now.rcv_nxt = rcv
                now.wl1 = (rcv - 1) & MASK32
                now.snd_wnd = (command["snd_window"] << command["snd_scale"]) & MASK32
                now.scale = command["snd_scale"]
            else:
                if was.live:
                    grant = inputs.grant_event
                    if grant is not None and grant["kind"] == FRAME_MESSAGE and grant["conn"] == conn:
                        now.snd_gnt += grant["length"]
                    rollback = inputs.rollback
                    if rollback is not None and rollback["conn"] == conn:
                        now.snd_gnt -= rollback["length"]
                    if done and frame["kind"] == FRAME_MESSAGE and not frame["good"] and not frame["dropped"]:
                        now.snd_gnt -= frame["length"]
                    now.snd_gnt &= MASK32
                if good_message:
                    now.snd_nxt = (was.snd_nxt + frame["length"]) & MASK32
                if go_back:
                    now.recover = was.snd_nxt
                if segment_applied and segment["advance"]:
                    now.snd_una = segment["ack"]
                if segment_applied and segment["window"]:
                    now.snd_wnd = segment["window_scaled"]
                    now.wl1 = segment["seq"]
                    now.wl2 = segment["ack"]
                if segment_applied and (segment["deliver"] or segment["fin"]):
                    now.rcv_nxt = (segment["end"] + int(segment["fin"])) & MASK32

            # Flags and counts
            if opened[conn] or closing:
                now.pending_ack = now.fin_received = now.go_back = now.probe = now.dup_count = 0
                now.ack_owed = 0
            else:
                if segment_applied and segment["pending"]:
                    now.pending_ack = 1
                elif done and frame["good"] and frame["ack"] == was.rcv_nxt:
                    now.pending_ack = 0
                # An ACK is owed from a frame end with the abort mark that leaves the pending ACK set,
                # a segment of the same cycle included, to the next good frame end
                if done and not frame["good"] and now.pending_ack:
                    now.ack_owed = 1
                elif done and frame["good"]:
                    now.ack_owed = 0
                if segment_applied and segment["fin"]:
                    now.fin_received = 1
                if segment_applied and segment["advance"]:
                    now.dup_count = 0
                elif segment_applied and segment["dup"]:
                    now.dup_count = min(3, was.dup_count + 1)
                if go_back:
                    now.go_back = 1
                elif segment_applied and segment["advance"] and sdiff(segment["ack"], was.recover) >= 0:
                    now.go_back = 0
                if probe:
                    now.probe = 1
                elif (inputs.grant_event is not None and inputs.grant_event["kind"] == FRAME_PROBE
                      and inputs.grant_event["conn"] == conn) or not was.probe_wanted:
                    now.probe = 0

            # Timer
            raised = min(was.backoff + 1, config["backoff_limit"])
            if opened[conn] or closing:
                now.timer_running = now.timer_ticks = now.backoff = now.retries = 0
            elif advance:
                now.backoff = now.retries = 0
                # snd_nxt as it stands after a frame end of the same cycle
                restart = segment["ack"] != now.snd_nxt or was.probe_wanted
                now.timer_running = int(restart)
                now.timer_ticks = self.timeouts[0] if restart else 0
            elif expiry:
                if go_back:
                    now.retries = was.retries + 1
                if go_back or probe:
                    now.backoff = raised
                    now.timer_ticks = self.timeouts[raised]
                elif good_message:
                    now.timer_ticks = self.timeouts[was.backoff]
                else:
                    now.timer_running = now.timer_ticks = 0
            elif not was.timer_running and was.live and (good_message or was.probe_wanted):
                now.timer_running = 1
                now.timer_ticks = self.timeouts[was.backoff]
            elif ticking and was.timer_running:
                now.timer_ticks = was.timer_ticks - 1

        # Delivery, writes and counts of the segment all come from its second cycle
        if applied:
            events["delivered"] = int(segment["deliver"])
            events["trimmed"] = int(segment["trimmed"])
            events["old_segment"] = int(segment["old"])
            events["out_of_order"] = int(segment["out_of_order"])
            events["acked"] = int(segment["advance"])
            events["dup_ack"] = int(segment["dup"])
            events["peer_reset"] = int(segment["reset"])
            events["challenge"] = int(segment["challenge"])
            events["fin"] = int(segment["fin"])
            if segment["advance"]:
                out.release = dict(conn=seg_conn, bytes=segment["acked"])
        if decision is not None:
            out.decision = dict(decision, deliver=int(decision["deliver"] and applied))

        # Timeouts by backoff, seen by the timers one cycle after the setting
        self.timeouts = [timeout_ticks(config["timeout"], step) for step in range(BACKOFF_STEPS)]
        self.conns = new
        out.views = [conn.view() for conn in new]
        self.out = out
        return out
