import bisect
from collections import deque

from .packets import (
    BEAT_BYTES,
    ETHERTYPE_IPV4,
    HEADER_BYTES,
    IP_PROTOCOL_TCP,
    IP_FLAG_DF,
    IP_FLAG_MF,
    IP_FRAGMENT_MASK,
    MASK32,
    MAX_FRAME_BYTES,
    MAX_MESSAGE_BYTES,
    TCP_ACK,
    TCP_FIN,
    TCP_PSH,
    TCP_RST,
    TCP_SYN,
    beat_bytes,
    beats,
    build_segment,
    parse_segment,
    seq_diff,
    words,
)
from .registers import (
    APP_FIFO_SEGMENTS,
    APP_FIFO_WORDS,
    CONN_BASE,
    CONN_STRIDE,
    COUNTER_SATURATE,
    DESCRIPTORS,
    GLOBAL_MASKS,
    GLOBAL_RESET,
    HOST_RX_BAD_FCS,
    HOST_RX_CUT,
    HOST_RX_FIFO_WORDS,
    HOST_TX_BEATS,
    ID_VALUE,
    SETUP_MASKS,
    VERDICTS,
    ConnReg,
    Counter,
    Irq,
    Opcode,
    Reg,
    Resp,
    State,
    LIVE_STATES,
    DISCARD_COUNTERS,
    IRQ_MASK,
    MAX_TIMEOUT_TICKS,
    STATE_ACK_OWED,
    STATE_BACKOFF_SHIFT,
    STATE_DUP_SHIFT,
    STATE_FIELDS,
    STATE_GO_BACK,
    STATE_RETRIES_SHIFT,
    TICK_CYCLES,
    TIMER_RUNNING,
    strobe_mask,
)

# Tolerances for timing that the specification leaves to the design. A segment's effect on the connection
# (rcv_nxt, snd_una, the window, the pending ACK) is taken to be seen by the engine within RX_LAG cycles of
# the segment's last beat, and space is taken to be free within RELEASE_LAG cycles of the event that frees it.
RX_LAG = 8
RELEASE_LAG = 16
GRANT_LEAD = 3
GRANT_PIPE = 16
CSR_LEAD = 4
CLASSIFY_BEATS = 3
OVERSIZE_BEATS = 95
FRAME_LAG = 4
SETTLE = 48
APPLY_LAG = 3  # a segment is applied in the third cycle after its last beat


LARGEST_FRAME_WORDS = words(MAX_FRAME_BYTES)
LARGEST_PAYLOAD_WORDS = words(MAX_FRAME_BYTES - HEADER_BYTES)

PENDING_CLEAR = 0
PENDING_SET = 1
PENDING_MAYBE = 2

# Message states and ends
ARRIVING = "arriving"
ACCEPTED = "accepted"
DROPPED = "dropped"
SENT = "sent"
ACKED = "acked"
CANCELLED = "cancelled"
DISCARDED = "discarded"


class Check:
    """How a register read is compared: under a mask, or against a set of values."""

    def __init__(self, mask=None, values=None):
        self.mask = mask
        self.values = values


class History:
    """Values of one field over time, each visible from the cycle it was recorded with."""

    def __init__(self, cycle, value):
        self.cycles = [cycle]
        self.values = [value]

    def set(self, cycle, value):
        if self.cycles[-1] == cycle:
            self.values[-1] = value
        elif self.values[-1] != value:
            self.cycles.append(cycle)
            self.values.append(value)

    @property
    def last(self):
        return self.values[-1]

    def between(self, low, high):
        """Every value that held in some cycle from low to high."""
        if high < low:
            return []
        first = max(0, bisect.bisect_right(self.cycles, low) - 1)
        last = max(0, bisect.bisect_right(self.cycles, high) - 1)
        return self.values[first : last + 1]

    def copy(self):
        twin = History(self.cycles[0], self.values[0])
        twin.cycles, twin.values = list(self.cycles), list(self.values)
        return twin

    def when(self, value):
        """The cycles in which the value held, as text."""
        spans = []
        for i, v in enumerate(self.values):
            if v == value:
                end = self.cycles[i + 1] - 1 if i + 1 < len(self.cycles) else "now"
                spans.append(f"{self.cycles[i]} to {end}")
        return ", ".join(spans) or "never"

    def since(self, low):
        return self.between(low, 1 << 62)


class Message:
    def __init__(self, serial, conn, generation, length, spec, first_cycle, verdict_index):
        self.serial = serial
        self.conn = conn
        self.generation = generation
        self.length = length
        self.spec = spec
        self.first_cycle = first_cycle
        self.verdict_index = verdict_index
        self.payload = bytearray()
        self.beats_in = 1  # beats transferred so far
        self.state = ARRIVING
        self.drop_reason = None
        self.drop_cycle = None
        self.verdict = None  # True pass, False cancel
        self.verdict_cycle = None
        self.frames = []  # (first cycle, abort)
        self.end = None  # SENT, ACKED, CANCELLED, DISCARDED
        self.end_cycle = None
        self.release_cycle = None  # send-buffer space may be freed from this cycle
        self.release_high = None  # and is freed by this cycle, plus the stated lags
        self.seq = None
        self.late = 0
        self.late_pass_counted = False
        self.retransmissions = 0
        self.resend_asked = False
        self.resend_end = -1  # last cycle of its latest resend frame
        self.discard_reason = None
        self.last_cycle = None  # cycle of its last beat

    @property
    def beats(self):
        return beats(self.length)

    @property
    def words(self):
        return beats(self.length)

    def verdict_known(self, cycle):
        return self.verdict is not None and self.verdict_cycle + 1 <= cycle

    def describe(self):
        kind = "speculative " if self.spec else ""
        return f"{kind}message {self.serial} ({self.length} bytes, connection {self.conn}, first beat {self.first_cycle})"


class Timer:
    """A retransmission timer whose start, and so whose expiry, is known to a range of cycles."""

    def __init__(self):
        self.running = False
        self.probe = False  # started for a window probe
        self.ticks = 0
        self.start_low = self.start_high = None
        self.expire_low = self.expire_high = None


class Connection:
    def __init__(self, index):
        self.index = index
        self.setup = {reg: 0 for reg in SETUP_MASKS}
        self.state = State.CLOSED
        self.generation = 0
        self.open_cycle = None
        self.close_low = self.close_high = None
        self.closed_by_command = False  # an ABORT's close falls in its own BVALID cycle
        self.change_cycle = None  # last cycle in which the connection left the established state
        self.life = []  # (first cycle, live, generation, endpoints) at each open and close
        self.clear_state(0)

    def clear_state(self, cycle):
        self.snd_una = self.snd_nxt = self.snd_gnt = 0
        self.rcv_nxt = 0
        self.snd_wnd = 0
        self.wl1 = self.wl2 = 0
        self.messages = []  # every message since OPEN that has not ended, in message order
        self.buffer = []  # messages that hold send-buffer space, in message order
        self.rcv_history = History(cycle, 0)
        self.edge_history = History(cycle, (0, 0))
        self.pending_history = History(cycle, PENDING_CLEAR)
        self.pending_set_cycle = None
        self.last_ack = None
        self.last_grant_low = cycle
        self.resend_frames = []  # (earliest grant, last cycle) of each retransmission frame seen
        self.sent_bytes = bytearray()  # bytes of messages whose frames ended good, in sequence order
        self.after_close = 0  # bytes of those that ended good after the close, beyond snd_nxt
        self.last_rx_visible = -100  # cycle from which the last good segment's effect may be seen
        self.clear_recovery()
        self.recover = None  # None until the first OPEN
        self.recover_low = None  # the recover point if frames that ended just before the expiry were left out
        self.old_frames = 0  # frames of the previous generation that may still end on the MAC stream
        self.drain_low = None  # first tick at which a drain may have ended
        self.loose = set()  # registers whose value the model cannot fix after an undecided meeting
        self.unapplied = []  # UnappliedSegment of each good segment the engine may not have applied yet

    def clear_recovery(self):
        self.timer = Timer()
        self.backoff = 0
        self.retries = 0
        self.dup_count = 0
        self.fast = None  # message a fast retransmission will resend
        self.fast_optional = False
        self.go_back = []  # [message, optional] still to resend, in message order
        self.withdrawn = []  # (message, last cycle its grant may have come before the ACK that withdrew it)
        self.probe_requests = 0
        self.probe_optional = 0
        self.probe_cycle = 0  # earliest cycle of the expiry that asked for the probe
        self.fin_received = False
        self.nxt_before_end = None  # snd_nxt before the last good message frame end
        self.last_end = -100  # cycle of that end
        self.recent_shape = -100  # last cycle a segment shaped as a duplicate ACK, with nothing outstanding, may apply
        self.go_back_cycles = (0, 0)  # cycles of the expiry that started the go-back
        self.previous_go_back = ([], 0, -1)  # what was left of the go-back before, its start, and its last cycle
        self.fast_cycles = (0, 0)  # cycles of the duplicate ACK that asked for the fast retransmission
        self.ack_stop = (-100, -100)  # cycles of the last ACK that found nothing outstanding
        self.owed = PENDING_CLEAR  # ACK owed after an aborted frame, sure or undecided
        self.owed_end = None  # last cycle of the aborted frame that made it owed

    @property
    def endpoints(self):
        return (self.remote_ip, self.remote_port, self.local_port)

    def mark_life(self, cycle):
        self.life.append((cycle, self.live, self.generation, self.endpoints))

    def life_at(self, cycle):
        """(live, generation, endpoints) as a frame classified in the given cycle saw them."""
        if cycle is None:
            return self.live, self.generation, self.endpoints
        for start, live, generation, endpoints in reversed(self.life):
            if start <= cycle:
                return live, generation, endpoints
        return False, 0, None

    @property
    def established(self):
        return self.state == State.ESTABLISHED

    @property
    def live(self):
        return self.state in LIVE_STATES

    @property
    def pending(self):
        return self.pending_history.last

    @property
    def remote_mac(self):
        return self.setup[ConnReg.REMOTE_MAC_HI] << 32 | self.setup[ConnReg.REMOTE_MAC_LO]

    @property
    def remote_ip(self):
        return self.setup[ConnReg.REMOTE_IP]

    @property
    def local_port(self):
        return self.setup[ConnReg.PORTS] >> 16

    @property
    def remote_port(self):
        return self.setup[ConnReg.PORTS] & 0xFFFF

    @property
    def scale(self):
        return self.setup[ConnReg.SND_WINDOW] >> 16 & 0xF

    @property
    def rcv_window(self):
        return self.setup[ConnReg.RCV_WINDOW]

    @property
    def go_back_active(self):
        return self.recover is not None and seq_diff(self.snd_una, self.recover) < 0

    def head(self):
        """The oldest message not yet sent good and still to be sent, or None."""
        for m in self.messages:
            if m.end is not None or m.state == DROPPED:
                continue
            if m.spec and m.verdict is False:
                continue
            return m
        return None

    def probe_wanted(self):
        if not self.live or not (self.snd_una == self.snd_nxt == self.snd_gnt):
            return False
        m = self.head()
        if m is None or m.state != ACCEPTED:
            return False
        return seq_diff((self.snd_gnt + m.length) & MASK32, self.snd_una) > self.snd_wnd

    def state_word(self):
        live = self.live
        word = int(self.state) | (self.generation & 3) << 4
        if live:
            word |= (1 if self.pending == PENDING_SET else 0) << 8
            word |= int(self.fin_received) << 9
            word |= int(self.go_back_active) << 10
            word |= int(self.probe_wanted()) << 11
            word |= self.dup_count << STATE_DUP_SHIFT
            word |= STATE_ACK_OWED if self.owed == PENDING_SET else 0
            word |= (self.retries & 0xF) << STATE_RETRIES_SHIFT
            word |= (self.backoff & 0xF) << STATE_BACKOFF_SHIFT
        return word


# Counters a segment changes only when it is applied
SEGMENT_COUNTERS = (
    Counter.RX_DELIVERED,
    Counter.RX_TRIMMED,
    Counter.RX_OLD,
    Counter.RX_OUT_OF_ORDER,
    Counter.RX_FINS,
    Counter.RX_CHALLENGES,
    Counter.ACKS,
    Counter.MSG_ACKED,
    Counter.DUP_ACKS,
    Counter.FAST_RETRANSMITS,
)


class UnappliedSegment:
    """The connection as it stood before a good segment that the model took at its last beat, kept until the
    engine applies the segment, so that a close before then can take the segment back."""

    def __init__(self, conn, last_cycle, counters):
        self.last_cycle = last_cycle
        self.rcv_nxt = conn.rcv_nxt
        self.rcv_history = conn.rcv_history.copy()
        self.pending_history = conn.pending_history.copy()
        self.pending_set_cycle = conn.pending_set_cycle
        self.fin_received = conn.fin_received
        self.snd_una, self.snd_wnd, self.wl1, self.wl2 = conn.snd_una, conn.snd_wnd, conn.wl1, conn.wl2
        self.edge_history = conn.edge_history.copy()
        self.sent = [(m, m.end_cycle) for m in conn.buffer if m.end == SENT]
        self.before = [counters[k] for k in SEGMENT_COUNTERS] + [counters[Counter.TIMEOUTS]]
        self.changes = {}
        self.packet = None

    @property
    def applied_cycle(self):
        return self.last_cycle + APPLY_LAG


class StoredSegment:
    """A frame written into a receive FIFO, for the bounds on its room."""

    def __init__(self, first_cycle, last_cycle, words_low, words_high, delivers):
        self.first_cycle = first_cycle
        self.last_cycle = last_cycle
        self.words_low = words_low
        self.words_high = words_high
        self.delivers = delivers
        self.start_cycle = None  # first beat out on its stream
        self.done_cycle = None  # last beat out, or the cycle it was known to be discarded
        self.out_cycles = []  # cycles of the beats out on its stream

    def out_before(self, cycle):
        return bisect.bisect_left(self.out_cycles, cycle)


class ExpectedPacket:
    def __init__(self, conn, data, last_cycle, stored, optional=False, mark=0):
        self.conn = conn
        self.data = bytes(data)
        self.last_cycle = last_cycle
        self.stored = stored
        self.optional = optional
        self.mark = mark  # host receive tuser on the last beat


class HostFrame:
    def __init__(self, data, ready_cycle):
        self.data = bytes(data)
        self.ready_cycle = ready_cycle


class EngineModel:
    def __init__(self, connections=8, send_buffer=4096, log=None):
        self.connections = connections
        self.send_buffer = send_buffer
        self.buffer_words = send_buffer // BEAT_BYTES
        self.log = log
        self.errors = []
        self.listeners = []
        self.cycle = -1
        self.in_reset = True
        self.release_cycle = None
        self.serial = 0
        self._reset_state(0)

    # ERRORS AND EVENTS

    def error(self, text):
        text = f"cycle {self.cycle}: {text}"
        self.errors.append(text)
        if self.log is not None:
            self.log.error(text)

    def notify(self, kind, item=None):
        for listener in self.listeners:
            listener(kind, item, self.cycle)

    def count(self, counter, amount=1):
        self.counters[counter] = min(COUNTER_SATURATE, self.counters[counter] + amount)

    def loosen(self, counter, below=0, above=0):
        """Let a counter read up to below less or above more than the model's count, after an undecided meeting."""
        low, high = self.counter_loose.get(counter, (0, 0))
        self.counter_loose[counter] = (low + below, high + above)

    def counter_range(self, counter):
        low, high = self.counter_loose.get(counter, (0, 0))
        value = self.counters[counter]
        return max(0, value - low), min(COUNTER_SATURATE, value + high)

    def irq(self, bit):
        self.irq_status |= 1 << bit

    # RESET

    def _reset_state(self, cycle):
        self.regs = dict(GLOBAL_RESET)
        self.irq_status = 0
        self.irq_loose = 0  # status bits that may or may not be set
        self.irq_history = History(cycle, 0)
        self.irq_write_cycle = cycle
        self.counters = [0] * len(Counter)
        self.counter_loose = {}
        self.conserved = True  # end-state counters add up to MSG_ACCEPTED (false after a clear with messages held)
        self.conns = [Connection(c) for c in range(self.connections)]
        self.input_state = "idle"
        self.current = None
        self.close_drop = None  # (message, last cycle of its close) while its beats are discarded
        self.spec_entries = []  # one per speculative first beat: the message or None when dropped at its first beat
        self.spec_first_cycles = []
        self.verdicts_in = 0
        self.verdict_log = []  # (cycle, pass)
        self.host_tx = deque()
        self.app_expected = deque()
        self.host_expected = deque()
        self.host_early = deque()  # cut host frames that left before their input frame ended
        self.app_fifo = []
        self.host_fifo = []
        self.ready_counts = {"app": [], "host": []}  # ready cycles so far, one entry per cycle
        self.ready_base = {"app": None, "host": None}
        self.last_activity = cycle
        self.messages = []  # every message past its first-beat checks since reset
        self.previous_first = None
        self.grant_low = 0
        self.mac_idle = None  # last cycle without a valid beat on the MAC transmit stream

    def reset(self, cycle):
        """Called for every cycle in which the reset input is low."""
        self.cycle = cycle
        if not self.in_reset or self.release_cycle is not None:
            self.notify("reset")
        self.in_reset = True
        self.release_cycle = None
        self._reset_state(cycle)

    def begin_cycle(self, cycle):
        """Called first for every cycle outside reset."""
        if self.in_reset:
            self.in_reset = False
            self.release_cycle = cycle
        self.cycle = cycle
        for conn in self.conns:
            if conn.live and conn.timer.running and cycle > conn.timer.expire_high:
                self._expire(conn)
            if conn.state == State.DRAINING and self.is_tick(conn.index, cycle):
                self._drain_tick(conn, cycle)

    def active(self):
        self.last_activity = self.cycle

    # TICKS AND TIMERS

    def is_tick(self, c, cycle):
        return self.release_cycle is not None and (cycle - self.release_cycle) % TICK_CYCLES == c

    def tick_after(self, c, cycle, count=1):
        """The count-th tick of connection c after the given cycle."""
        base = self.release_cycle if self.release_cycle is not None else 0
        first = cycle + 1 + (c - (cycle + 1 - base)) % TICK_CYCLES
        return first + TICK_CYCLES * (count - 1)

    def ticks_between(self, c, low, high):
        """Ticks of connection c in cycles low to high."""
        first = self.tick_after(c, low - 1)
        return 0 if first > high else (high - first) // TICK_CYCLES + 1

    @property
    def retransmit_timeout(self):
        return max(1, self.regs[Reg.RETRANSMIT_TIMEOUT])

    @property
    def backoff_limit(self):
        return self.regs[Reg.RETRANSMIT_LIMITS] & 0xF

    @property
    def retry_limit(self):
        return self.regs[Reg.RETRANSMIT_LIMITS] >> 8 & 0xF

    def _start_timer(self, conn, low, high, probe=False):
        timer = conn.timer
        timer.running = True
        timer.probe = probe
        timer.ticks = min(MAX_TIMEOUT_TICKS, self.retransmit_timeout << conn.backoff)
        timer.start_low, timer.start_high = low, max(low, high)
        timer.expire_low = self.tick_after(conn.index, timer.start_low, timer.ticks)
        timer.expire_high = self.tick_after(conn.index, timer.start_high, timer.ticks)
        self.notify("timer_start", (conn.index, timer.expire_low, timer.expire_high))

    def _stop_timer(self, conn):
        conn.timer.running = False

    def _expire(self, conn, optional=False):
        """The timer of conn expired somewhere in its expiry range; optional when an ACK may have come first."""
        timer = conn.timer
        low, high = timer.expire_low, timer.expire_high
        timer.running = False
        self.active()
        if conn.snd_una != conn.snd_nxt:
            conn.retries += 1
            self.count(Counter.TIMEOUTS)
            if optional:
                self.loosen(Counter.TIMEOUTS, below=1)
            self.notify("expiry", (conn.index, low, high))
            if conn.retries > self.retry_limit:
                if optional:
                    self.error(f"testbench: connection {conn.index} may fail or not, its last expiry met an ACK")
                self._close(conn, State.FAILED, low, high)
                return
            if optional:
                # The ACK may have come first and kept the old recover point, so only that one is sure.
                conn.recover = conn.snd_nxt
                conn.loose.add(ConnReg.RECOVER)
            else:
                conn.recover = conn.recover_low = conn.snd_nxt
            if conn.fast is not None:
                conn.fast_optional = True
            queue = []
            for m in conn.buffer:
                if m.end == SENT and seq_diff((m.seq + m.length) & MASK32, conn.snd_una) > 0:
                    # A frame that ended just before the expiry may be applied after it, and so be left out of
                    # the recover point and the go-back.
                    late = m.end_cycle + FRAME_LAG >= low
                    if late:
                        conn.recover_low = m.seq if conn.recover_low == conn.recover else conn.recover_low
                        conn.loose.add(ConnReg.RECOVER)
                    queue.append([m, optional or late])
                    m.resend_asked = True
            conn.previous_go_back = ([entry[0] for entry in conn.go_back], conn.go_back_cycles[0], high)
            conn.go_back = queue
            conn.go_back_cycles = (low, high)
            conn.backoff = min(conn.backoff + 1, self.backoff_limit)
            self._start_timer(conn, low, high)
        elif conn.probe_wanted():
            self.notify("probe_request", (conn.index, low, high))
            conn.probe_requests = 1
            conn.probe_optional = int(optional)
            conn.probe_cycle = low
            conn.backoff = min(conn.backoff + 1, self.backoff_limit)
            self._start_timer(conn, low, high, probe=True)

    def _tick_failures(self):
        """Failures decided in this cycle's tick. They take effect after the message input of the cycle, as a
        command does, and ahead of its frames and segments."""
        for conn in self.conns:
            timer = conn.timer
            if not (conn.live and timer.running and self.cycle == timer.expire_high):
                continue
            if conn.snd_una != conn.snd_nxt and conn.retries + 1 > self.retry_limit:
                self._expire(conn)

    def _drain_tick(self, conn, cycle):
        _, low_desc, _, high_desc = self._buffer_use(conn.index, cycle)
        # A segment applied in this tick goes first, so the pending ACK it sets holds the drain. Segments applied
        # later are not seen. A frame end's clear comes some cycles after the model records it.
        waiting = [entry for entry in conn.unapplied if entry.applied_cycle > cycle]
        history = waiting[0].pending_history if waiting else conn.pending_history
        if history.last == PENDING_SET:
            return
        recent = history.between(cycle - RX_LAG, cycle)
        surely_clear = all(state == PENDING_CLEAR for state in recent)
        maybe_clear = any(state != PENDING_SET for state in recent)
        if high_desc == 0 and surely_clear and not self._unended(conn):
            self._close(conn, State.CLOSED, conn.drain_low if conn.drain_low is not None else cycle, cycle, drain=True)
        elif low_desc == 0 and maybe_clear and not self._unended(conn) and conn.drain_low is None:
            conn.drain_low = cycle

    def _unended(self, conn):
        return any(m.end is None and not (m.spec and m.verdict is False) and m.state != DROPPED for m in conn.messages)

    # REGISTERS

    @property
    def verdict_latency(self):
        return self.regs[Reg.VERDICT_LATENCY]

    @property
    def local_mac(self):
        return self.regs[Reg.LOCAL_MAC_HI] << 32 | self.regs[Reg.LOCAL_MAC_LO]

    @property
    def local_ip(self):
        return self.regs[Reg.LOCAL_IP]

    @property
    def ttl(self):
        return self.regs[Reg.IP_CONFIG] & 0xFF

    @property
    def tos(self):
        return self.regs[Reg.IP_CONFIG] >> 8 & 0xFF

    def decode(self, address):
        """(kind, key) of a register address; kind is None for unmapped addresses."""
        address &= 0xFFC
        if address in (Reg.ID, Reg.CONFIG, Reg.TIME):
            return "ro", Reg(address)
        if address in GLOBAL_MASKS:
            return "rw", Reg(address)
        if address == Reg.IRQ_STATUS:
            return "w1c", Reg.IRQ_STATUS
        if address == Reg.COMMAND:
            return "command", Reg.COMMAND
        if Reg.COUNTER <= address < Reg.COUNTER + 4 * len(Counter):
            return "counter", Counter((address - Reg.COUNTER) // 4)
        if address >= CONN_BASE:
            c, offset = divmod(address - CONN_BASE, CONN_STRIDE)
            if c < self.connections and offset in ConnReg._value2member_map_:
                reg = ConnReg(offset)
                return ("setup" if reg in SETUP_MASKS else "conn_ro"), (c, reg)
        return None, None

    def _may_be_live(self, conn, cycle):
        """(surely live, possibly live) in a cycle, for closes whose cycle is known to a range."""
        if conn.live:
            return conn.drain_low is None or cycle < conn.drain_low, True
        # A command's state check comes up to CSR_LEAD cycles before its BVALID, so a connection that closed by
        # itself in those cycles may still be taken as live.
        recent = (conn.close_high is not None and conn.close_high >= cycle - CSR_LEAD and conn.open_cycle is not None
                  and not conn.closed_by_command)
        return False, recent

    def expected_write_response(self, address, data, strobe):
        """The set of responses a write may get."""
        kind, key = self.decode(address)
        if kind is None:
            return {Resp.SLVERR}
        if kind == "command":
            if strobe != 0xF:
                return {Resp.SLVERR}
            opcode, c = data & 0xF, data >> 8 & 0x1F
            if opcode == Opcode.COUNTER_CLEAR:
                return {Resp.OKAY}
            if opcode not in (Opcode.OPEN, Opcode.DRAIN, Opcode.ABORT) or c >= self.connections:
                return {Resp.SLVERR}
            conn = self.conns[c]
            surely, possibly = self._may_be_live(conn, self.cycle)
            if opcode == Opcode.OPEN:
                ok, maybe = not possibly, not surely
            elif opcode == Opcode.ABORT:
                ok, maybe = surely, possibly
            else:
                ok, maybe = surely and conn.established, possibly and conn.state in (State.ESTABLISHED, State.CLOSED)
            if ok:
                return {Resp.OKAY}
            return {Resp.OKAY, Resp.SLVERR} if maybe else {Resp.SLVERR}
        if kind == "setup":
            c, _ = key
            surely, possibly = self._may_be_live(self.conns[c], self.cycle)
            if not possibly:
                return {Resp.OKAY}
            # A write without strobes to a setup register of a live connection meets two rules.
            return {Resp.OKAY, Resp.SLVERR} if strobe == 0 or not surely else {Resp.SLVERR}
        return {Resp.OKAY}

    def csr_write(self, cycle, address, data, strobe, resp):
        """A write whose BVALID is first asserted in this cycle."""
        self._tick_failures()
        allowed = self.expected_write_response(address, data, strobe)
        if resp not in allowed:
            self.error(f"write {address:#05x} <= {data:#010x} strobe {strobe:#x} answered {resp}, expected {sorted(allowed)}")
        kind, key = self.decode(address)
        self.notify("csr_write", (address, data, strobe, resp))
        # Where two responses are allowed the one seen decides whether the write took effect.
        if kind is None or resp != Resp.OKAY or Resp.OKAY not in allowed:
            return
        mask = strobe_mask(strobe)
        if key in (Reg.IRQ_ENABLE, Reg.IRQ_STATUS):
            self.irq_write_cycle = cycle
        if kind == "rw":
            self.regs[key] = (self.regs[key] & ~mask | data & mask) & GLOBAL_MASKS[key]
        elif kind == "w1c":
            self.irq_status &= ~(data & mask & IRQ_MASK)
            self.irq_loose &= ~(data & mask & IRQ_MASK)
            self.irq_history.set(cycle, self.irq_status)
        elif kind == "setup":
            c, reg = key
            old = self.conns[c].setup[reg]
            self.conns[c].setup[reg] = (old & ~mask | data & mask) & SETUP_MASKS[reg]
        elif kind == "command":
            opcode, c = data & 0xF, data >> 8 & 0x1F
            if opcode == Opcode.OPEN:
                self.open(c, cycle)
            elif opcode == Opcode.COUNTER_CLEAR:
                self.counters = [0] * len(Counter)
                self.counter_loose = {}
                if any(m.state == ACCEPTED and m.end in (None, SENT) for m in self.messages):
                    self.conserved = False
            elif opcode == Opcode.DRAIN and self.conns[c].established:
                self.drain(c, cycle)
            elif opcode == Opcode.ABORT and self.conns[c].live:
                self._close(self.conns[c], State.CLOSED, cycle, cycle)

    def open(self, c, cycle):
        conn = self.conns[c]
        if conn.live:
            # The response allowed an OPEN of a connection the model had not yet closed: its drain ended first.
            self._close(conn, State.CLOSED, conn.drain_low if conn.drain_low is not None else cycle, cycle, drain=True)
        old_frames = conn.old_frames
        conn.state = State.ESTABLISHED
        conn.generation = (conn.generation + 1) & 3
        conn.open_cycle = cycle
        conn.clear_state(cycle + 1)
        conn.old_frames = old_frames
        start = conn.setup[ConnReg.SND_START]
        conn.snd_una = conn.snd_nxt = conn.snd_gnt = start
        conn.recover = conn.recover_low = start
        conn.rcv_nxt = conn.setup[ConnReg.RCV_START]
        conn.snd_wnd = (conn.setup[ConnReg.SND_WINDOW] & 0xFFFF) << conn.scale
        conn.wl1 = (conn.rcv_nxt - 1) & MASK32
        conn.wl2 = start
        conn.rcv_history = History(cycle + 1, conn.rcv_nxt)
        conn.edge_history = History(cycle + 1, (conn.snd_una, conn.snd_wnd))
        conn.pending_history = History(cycle + 1, PENDING_CLEAR)
        conn.last_grant_low = cycle + 1
        conn.mark_life(cycle + 1)
        self.notify("open", c)

    def drain(self, c, cycle):
        conn = self.conns[c]
        conn.state = State.DRAINING
        conn.change_cycle = cycle
        self.notify("drain", c)

    def _close(self, conn, state, low, high, drain=False):
        """The change from live to closed, reset or failed, somewhere in cycles low to high."""
        c = conn.index
        reason = DISCARD_COUNTERS[state]
        undecided = high > low
        was_established = conn.established
        conn.state = state
        conn.close_low, conn.close_high = low, high
        conn.closed_by_command = state == State.CLOSED and not drain
        conn.mark_life(low)
        if was_established:
            conn.change_cycle = high
        conn.drain_low = None
        self.active()

        # Segments not yet applied at the close
        waiting = [entry for entry in conn.unapplied if entry.applied_cycle >= high]
        if waiting:
            self._take_back(conn, waiting)
        conn.unapplied = []

        # Message in progress on the input, or dropped for its framing in the cycle of the close
        m = self.current
        if self.input_state == "message" and m is not None and m.conn == c and m.generation == conn.generation:
            self._drop(m, Counter.MSG_DROP_CONN, self.cycle)
            self.input_state = "discard"
            self.close_drop = (m, high)
        framing = (Counter.MSG_DROP_GAP, Counter.MSG_DROP_SHORT, Counter.MSG_DROP_LONG)
        for m in conn.messages:
            if m.state == DROPPED and m.drop_reason in framing and low <= m.drop_cycle <= high:
                if low == high:
                    self.counters[m.drop_reason] -= 1
                    self.count(Counter.MSG_DROP_CONN)
                    m.drop_reason = Counter.MSG_DROP_CONN
                else:
                    self.loosen(m.drop_reason, below=1)
                    self.loosen(Counter.MSG_DROP_CONN, above=1)

        # Messages held, sent or not
        applied = self._ack_releases(conn, low)
        for m in list(conn.buffer) + list(conn.messages):
            if m.end == ACKED and id(m) in applied:
                released = applied[id(m)] is not None and applied[id(m)] + RELEASE_LAG < low
            else:
                released = m.end == ACKED and m.release_high + RX_LAG + RELEASE_LAG < low
            if m.end in (CANCELLED, DISCARDED) or released:
                continue
            if m.end == ACKED:
                # Released or not by the close, so counted as acknowledged or discarded.
                self.loosen(Counter.MSG_ACKED, below=1)
                self.loosen(reason, above=1)
                continue
            if m.state == DROPPED:
                if not m.frames:
                    self.loosen(Counter.MSG_DROPPED_HEAD, above=1)
                self._end(m, DISCARDED, self.cycle)
                continue
            if m.spec and m.verdict is False and m.verdict_cycle + 1 <= high:
                # The cycle in which a cancel removes a message without a frame is not stated, so one still queued
                # behind others may be counted as cancelled or as discarded by the close.
                self._cancel(m, self.cycle)
                self.loosen(Counter.MSG_CANCELLED, below=1)
                self.loosen(reason, above=1)
                if m.late:
                    self.loosen(Counter.LATE_CANCEL, below=1)
                continue
            if m.state == ARRIVING:
                continue
            if m.last_cycle is not None and m.last_cycle >= low:
                # The last beat met the close: accepted and discarded, or dropped.
                self.loosen(Counter.MSG_ACCEPTED, below=1)
                self.loosen(reason, below=1)
                self.loosen(Counter.MSG_DROP_CONN, above=1)
            self.count(reason)
            m.discard_reason = state
            self._end(m, DISCARDED, self.cycle)
        conn.messages = []
        conn.buffer = []

        # Timer and recovery
        if conn.timer.running and conn.timer.expire_low < high:
            self.loosen(Counter.TIMEOUTS, above=1)
        conn.clear_recovery()
        conn.pending_history.set(self.cycle + 1, PENDING_CLEAR)
        conn.old_frames = 2
        if undecided:
            conn.loose.update({ConnReg.SND_UNA, ConnReg.SND_NXT, ConnReg.SND_GNT, ConnReg.RCV_NXT, ConnReg.SND_WND})
        elif conn.last_rx_visible + RX_LAG > low:
            # Segments that met the close were taken back, but the window and ACK fields of those applied just
            # before it are compared loosely.
            conn.loose.update({ConnReg.SND_UNA, ConnReg.SND_WND})
        if drain:
            self.irq(Irq.DRAIN_ENDED)
        elif state == State.RESET:
            self.irq(Irq.PEER_RESET)
            self.count(Counter.RX_RESETS)
        elif state == State.FAILED:
            self.irq(Irq.FAILED)
        self.notify("close", (c, state, low, high))

    def _take_back(self, conn, waiting):
        """Undo segments that a close met before they were applied: they have no effect at all."""
        first = waiting[0]
        conn.rcv_nxt = first.rcv_nxt
        conn.rcv_history = first.rcv_history
        conn.pending_history = first.pending_history
        conn.pending_set_cycle = first.pending_set_cycle
        conn.fin_received = first.fin_received
        conn.snd_una, conn.snd_wnd, conn.wl1, conn.wl2 = first.snd_una, first.snd_wnd, first.wl1, first.wl2
        conn.edge_history = first.edge_history
        for m, end_cycle in first.sent:
            if m.end == ACKED:
                m.end, m.end_cycle = SENT, end_cycle
                m.release_cycle = m.release_high = None
        for entry in waiting:
            for k, amount in entry.changes.items():
                self.counters[k] = max(0, self.counters[k] - amount)
            if entry.changes.get(Counter.RX_FINS):
                self.irq_loose |= 1 << Irq.PEER_FIN
            packet = entry.packet
            if packet is not None and packet in self.app_expected:
                self.app_expected.remove(packet)
                packet.stored.delivers = False
                packet.stored.words_low = 0
                packet.stored.done_cycle = packet.stored.last_cycle
            self.notify("segment_taken_back", (conn.index, entry.last_cycle))

    def read_value(self, address, sample_cycle):
        """(value, response, check): check is True for an exact value, False where the value moves with traffic
        at times the model does not fix, or a Check with the bits or values allowed."""
        kind, key = self.decode(address)
        if kind is None:
            return 0, Resp.SLVERR, True
        settled = self.settled(sample_cycle)
        if kind == "ro":
            if key == Reg.ID:
                return ID_VALUE, Resp.OKAY, True
            if key == Reg.CONFIG:
                log2 = self.send_buffer.bit_length() - 1
                return self.connections | log2 << 8 | DESCRIPTORS << 16 | VERDICTS << 24, Resp.OKAY, True
            return (sample_cycle - self.release_cycle) & 0xFFFF, Resp.OKAY, True
        if kind == "rw":
            return self.regs[key], Resp.OKAY, True
        if kind == "w1c":
            if settled and self.irq_loose & ~self.irq_status:
                return self.irq_status, Resp.OKAY, Check(mask=IRQ_MASK & ~self.irq_loose)
            return self.irq_status, Resp.OKAY, settled
        if kind == "command":
            return 0, Resp.OKAY, True
        if kind == "counter":
            low, high = self.counter_range(key)
            if settled and low != high:
                return self.counters[key], Resp.OKAY, Check(values=range(low, high + 1))
            return self.counters[key], Resp.OKAY, settled
        c, reg = key
        conn = self.conns[c]
        if kind == "setup":
            return conn.setup[reg], Resp.OKAY, True
        if conn.open_cycle is None and reg != ConnReg.STATE:
            # The live fields of a connection not opened since reset have no stated value.
            return 0, Resp.OKAY, False
        if reg == ConnReg.STATE:
            mask = STATE_FIELDS
            if not conn.live:
                mask &= ~STATE_GO_BACK
            if conn.recover is None or ConnReg.RECOVER in conn.loose:
                mask &= ~STATE_GO_BACK
            if conn.owed == PENDING_MAYBE:
                mask &= ~STATE_ACK_OWED
            exact = settled and ConnReg.STATE not in conn.loose
            return conn.state_word(), Resp.OKAY, Check(mask=mask) if exact else False
        if reg == ConnReg.TIMER:
            return self._timer_read(conn, sample_cycle, settled)
        if reg == ConnReg.RECOVER:
            exact = settled and conn.recover is not None and reg not in conn.loose
            return conn.recover or 0, Resp.OKAY, exact
        values = {
            ConnReg.SND_UNA: conn.snd_una,
            ConnReg.SND_NXT: conn.snd_nxt,
            ConnReg.SND_GNT: conn.snd_gnt,
            ConnReg.RCV_NXT: conn.rcv_nxt,
            ConnReg.SND_WND: conn.snd_wnd,
        }
        return values[reg], Resp.OKAY, settled and reg not in conn.loose

    def state_word_of(self, c):
        return self.conns[c].state_word()

    def _timer_read(self, conn, sample, settled):
        timer = conn.timer
        if not settled or ConnReg.TIMER in conn.loose:
            return 0, Resp.OKAY, False
        if not timer.running:
            # Ticks left of a stopped timer are not stated.
            return 0, Resp.OKAY, Check(mask=TIMER_RUNNING)
        values = set()
        for expire in (timer.expire_low, timer.expire_high):
            if sample <= expire:
                values.add(TIMER_RUNNING | self.ticks_between(conn.index, sample, expire))
        if not values:
            return 0, Resp.OKAY, False
        return min(values), Resp.OKAY, Check(values=values)

    def settled(self, cycle):
        return cycle - self.last_activity >= SETTLE and not self.outstanding()

    def irq_expected(self, cycle):
        """The value o_irq must have in this cycle, or None within a cycle of a change it follows."""
        if cycle - self.irq_write_cycle < 2:
            return None
        enable = self.regs[Reg.IRQ_ENABLE]
        if self.irq_status & enable:
            return 1
        return None if self.irq_loose & enable else 0

    def conservation(self, counters=None):
        """MSG_ACCEPTED minus the end-state counters and the messages held; zero while conserved."""
        counters = self.counters if counters is None else counters
        ends = (
            Counter.MSG_ACKED,
            Counter.MSG_CANCELLED,
            Counter.MSG_DISCARDED_ABORT,
            Counter.MSG_DISCARDED_RESET,
            Counter.MSG_DISCARDED_FAILED,
        )
        held = sum(1 for m in self.messages if m.state in (ACCEPTED, SENT) and m.end in (None, SENT))
        return counters[Counter.MSG_ACCEPTED] - sum(counters[k] for k in ends) - held

    # MESSAGE INPUT

    def message_cycle(self, cycle, valid, ready, data=0, user=0, last=0, conn_ready=0):
        """One cycle of the message input outside reset; conn_ready is the sampled o_conn_ready vector."""
        if self.input_state == "message" and not ready:
            self.error(f"o_msg_tready low inside {self.current.describe()}")
        low = self.spec_held_low()
        if low >= VERDICTS and ready and self.input_state != "message":
            self.error(f"o_msg_tready high with {low} speculative messages awaiting verdicts")
        if not ready and self.input_state != "message" and self.spec_held_high(cycle) < VERDICTS:
            self.error("o_msg_tready low with the verdict queue not full")
        transfer = valid and ready
        if transfer:
            self.active()
        self._message_input(cycle, transfer, data, user, last, conn_ready)
        self._tick_failures()

    def _message_input(self, cycle, transfer, data, user, last, conn_ready):
        if self.input_state == "message":
            m = self.current
            if not transfer:
                self._drop(m, Counter.MSG_DROP_GAP, cycle)
                self.input_state = "discard"
                return
            k = len(m.payload) // BEAT_BYTES
            m.beats_in += 1
            expected_last = k == m.beats - 1
            m.payload += beat_bytes(data, min(BEAT_BYTES, m.length - BEAT_BYTES * k))
            if expected_last and last:
                self._accept(m, cycle)
                self.input_state = "idle"
            elif expected_last:
                self._drop(m, Counter.MSG_DROP_LONG, cycle)
                self.input_state = "discard"
            elif last:
                self._drop(m, Counter.MSG_DROP_SHORT, cycle)
                self.input_state = "idle"
            return
        if self.input_state == "discard" and self.close_drop is not None:
            self._after_close_drop(cycle, transfer, last)
        if not transfer:
            return
        if self.input_state == "discard":
            if last:
                self.input_state = "idle"
                self.close_drop = None
            return
        self._first_beat(cycle, data, user, last, conn_ready)

    def _after_close_drop(self, cycle, transfer, last):
        """Beats of a message the model dropped at a close that the engine may apply up to some cycles later."""
        m, high = self.close_drop
        if cycle > high:
            self.close_drop = None
            return
        if not transfer:
            # A gap before the close was applied drops the message for the gap.
            self.loosen(Counter.MSG_DROP_CONN, below=1)
            self.loosen(Counter.MSG_DROP_GAP, above=1)
            self.close_drop = None
            return
        m.beats_in += 1
        if last:
            self.close_drop = None
            self.loosen(Counter.MSG_DROP_CONN, below=1)
            if m.beats_in == m.beats:
                # The whole message arrived before the close was applied: accepted, then discarded.
                self.loosen(Counter.MSG_ACCEPTED, above=1)
                self.loosen(DISCARD_COUNTERS[self.conns[m.conn].state], above=1)
            else:
                self.loosen(Counter.MSG_DROP_SHORT, above=1)

    def _first_beat(self, cycle, data, user, last, conn_ready):
        length = user & 0x1FF
        c = user >> 9 & 0x1F
        spec = bool(user >> 14 & 1)
        verdict_index = None
        if spec:
            verdict_index = len(self.spec_entries)
            self.spec_entries.append(None)
            self.spec_first_cycles.append(cycle)
        reason = None
        if length == 0 or length > MAX_MESSAGE_BYTES:
            reason = Counter.MSG_DROP_LENGTH
        elif c >= self.connections or not self.conns[c].established:
            reason = Counter.MSG_DROP_CONN
            conn = self.conns[c] if c < self.connections else None
            if conn is not None and not conn.live and conn.close_high is not None and cycle <= conn.close_high:
                # The close is not yet applied in every reading, so a one-beat message may be accepted and
                # then discarded; a longer one is dropped at the close anyway.
                if beats(length) == 1:
                    self.loosen(Counter.MSG_DROP_CONN, below=1)
                    self.loosen(Counter.MSG_ACCEPTED, above=1)
                    self.loosen(DISCARD_COUNTERS[conn.state], above=1)
        else:
            self.check_conn_ready(c, cycle, conn_ready >> c & 1, strict=True)
            if not conn_ready >> c & 1:
                reason = Counter.MSG_DROP_ROOM
        if reason is not None:
            self.count(reason)
            self.irq(Irq.MSG_DROPPED)
            self.notify("first_beat_drop", (c, length, spec, reason))
            self.input_state = "idle" if last else "discard"
            return
        conn = self.conns[c]
        self.serial += 1
        m = Message(self.serial, c, conn.generation, length, spec, cycle, verdict_index)
        m.payload += beat_bytes(data, min(BEAT_BYTES, length))
        if spec:
            self.spec_entries[verdict_index] = m
        conn.messages.append(m)
        conn.buffer.append(m)
        self.messages.append(m)
        self.notify("first_beat", m)
        if m.beats == 1:
            if last:
                self._accept(m, cycle)
            else:
                self._drop(m, Counter.MSG_DROP_LONG, cycle)
                self.input_state = "discard"
                return
            self.input_state = "idle"
        elif last:
            self._drop(m, Counter.MSG_DROP_SHORT, cycle)
            self.input_state = "idle"
        else:
            self.current = m
            self.input_state = "message"

    def _accept(self, m, cycle):
        m.state = ACCEPTED
        m.last_cycle = cycle
        self.count(Counter.MSG_ACCEPTED)
        self.notify("accepted", m)
        conn = self.conns[m.conn]
        if conn.generation == m.generation:
            self._probe_check(conn, cycle, cycle + RX_LAG)

    def _drop(self, m, reason, cycle):
        m.state = DROPPED
        m.drop_reason = reason
        m.drop_cycle = cycle
        m.release_cycle = cycle + 1
        self.count(reason)
        self.irq(Irq.MSG_DROPPED)
        self.current = None
        self.notify("dropped", m)

    # SEND-BUFFER ROOM

    def _buffer_use(self, c, cycle):
        """Lower and upper bounds of (words, descriptors) held in the send buffer of c, as o_conn_ready sees them."""
        conn = self.conns[c]
        low_words = low_desc = high_words = high_desc = 0
        freed_prefix = True
        applied = self._ack_releases(conn, cycle)
        for m in conn.buffer:
            if m.first_cycle > cycle - 1:
                break
            # A cancel frees the message once it is known, though the model ends the message only at its next frame.
            cancelled = m.spec and m.verdict is False and m.verdict_cycle + 1 <= cycle
            held = (m.release_cycle is None or m.release_cycle > cycle) and not cancelled
            if held:
                low_words += m.words
                low_desc += 1
            if m.end == ACKED:
                surely_free = applied[id(m)] is not None and applied[id(m)] + RELEASE_LAG <= cycle
            else:
                release = m.release_cycle
                if release is None and cancelled and m.frames == []:
                    # With the MAC stream idle this long after the cancel, no frame of the message can be granted,
                    # so it left the buffer without one.
                    known = m.verdict_cycle + 1 + GRANT_PIPE
                    if self.mac_idle is not None and self.mac_idle >= known:
                        release = known
                surely_free = release is not None and release + RX_LAG + RELEASE_LAG <= cycle
            freed_prefix = freed_prefix and surely_free
            if not freed_prefix:
                high_words += m.words
                high_desc += 1
        return low_words, low_desc, high_words, high_desc

    def _ack_releases(self, conn, cycle):
        """Latest cycle in which each acknowledged message of the buffer is released, keyed by id, or None where
        a frame the model has not yet seen may still hold it back."""
        applied = {}
        previous = None
        for m in conn.buffer:
            if m.end != ACKED:
                continue
            release = m.release_high
            if m.resend_asked:
                # A resend granted before the ACK holds the message until its frame ends. Once the MAC stream has
                # idled after every grant that could come before the ACK, the last resend seen is that frame.
                if self.mac_idle is None or self.mac_idle < m.release_cycle + RX_LAG + GRANT_PIPE:
                    release = None
                else:
                    release = max(release, m.resend_end + 1)
            if release is not None and previous is not None:
                # Released oldest first, one per cycle.
                release = self._release_gap(conn, max(release + RX_LAG, previous + 1), cycle)
            elif release is not None:
                release = self._release_gap(conn, release + RX_LAG, cycle)
            applied[id(m)] = release
            previous = release if release is not None else 1 << 62
        return applied

    def _release_gap(self, conn, start, cycle):
        """First cycle from start in which no retransmission frame of the connection is granted or on the MAC
        stream, or None if a frame not yet seen may cover it."""
        moved = True
        while moved:
            moved = False
            for grant, end in conn.resend_frames:
                if grant <= start <= end:
                    start = end + 1
                    moved = True
        unseen = (self.previous_first if self.previous_first is not None else 0) - GRANT_LEAD
        if self.mac_idle is not None:
            unseen = max(unseen, self.mac_idle - GRANT_PIPE)
        if start >= unseen and self._resend_possible(conn, unseen, cycle):
            return None
        return start

    def _resend_possible(self, conn, grant_low, cycle):
        """True if a retransmission of the connection may be granted from grant_low on."""
        if conn.go_back or conn.fast is not None:
            return True
        if any(high >= grant_low for _, high in conn.withdrawn):
            return True
        previous, _, high = conn.previous_go_back
        if previous and high >= grant_low:
            return True
        timer = conn.timer
        return timer.running and not timer.probe and timer.expire_low is not None and timer.expire_low <= cycle

    def conn_ready_bounds(self, c, cycle):
        """(must be low, must be high) for o_conn_ready[c] in this cycle."""
        if c >= self.connections:
            return True, False
        conn = self.conns[c]
        if not conn.established:
            # The bit may fall in the cycle after the command or event that ends the established state.
            changed = conn.change_cycle if conn.change_cycle is not None else -1
            return cycle > changed + 2, False
        if cycle <= conn.open_cycle + 2:
            return False, False
        low_words, low_desc, high_words, high_desc = self._buffer_use(c, cycle)
        must_low = self.buffer_words - low_words < 16 or low_desc >= DESCRIPTORS
        must_high = self.buffer_words - high_words >= 16 and high_desc < DESCRIPTORS
        return must_low, must_high

    def check_conn_ready(self, c, cycle, bit, strict=False):
        must_low, must_high = self.conn_ready_bounds(c, cycle)
        if bit and must_low:
            self.error(f"o_conn_ready[{c}] high without room or not established")
        elif not bit and must_high:
            self.error(
                f"o_conn_ready[{c}] low with room on an established connection (words and descriptors held at most "
                f"{self._buffer_use(c, cycle)[2:]} of {self.buffer_words} and {DESCRIPTORS})"
            )

    def check_conn_ready_vector(self, cycle, vector):
        for c in range(self.connections):
            self.check_conn_ready(c, cycle, vector >> c & 1)
        if vector >> self.connections:
            self.error(f"o_conn_ready has bits above CONNECTIONS: {vector:#x}")

    # VERDICTS

    def spec_held_low(self):
        return len(self.spec_entries) - self.verdicts_in

    def spec_held_high(self, cycle):
        """Speculative messages that may still hold a verdict queue entry, under any reading of their end."""
        held = self.spec_held_low()
        for index in range(self.verdicts_in):
            m = self.spec_entries[index]
            if m is None:
                verdict_cycle = self.verdict_log[index][0]
                if verdict_cycle + 1 + RELEASE_LAG > cycle:
                    held += 1
            elif m.end_cycle is None or m.end_cycle + RELEASE_LAG > cycle or m.end == SENT:
                held += 1
        return held

    def verdict_cycle(self, cycle, valid, ready, passed):
        expected_ready = len(self.spec_entries) > self.verdicts_in
        if ready != expected_ready:
            self.error(f"o_verdict_ready {ready} with {self.spec_held_low()} speculative first beats without a verdict")
        if not (valid and ready):
            return
        self.active()
        if self.verdicts_in >= len(self.spec_entries):
            self.error("verdict transferred with no speculative first beat waiting for it")
            return
        index = self.verdicts_in
        self.verdicts_in += 1
        self.verdict_log.append((cycle, bool(passed)))
        self.count(Counter.VERDICT_PASS if passed else Counter.VERDICT_CANCEL)
        m = self.spec_entries[index]
        self.notify("verdict", (index, m, bool(passed)))
        if m is None:
            return
        m.verdict = bool(passed)
        m.verdict_cycle = cycle

    # MESSAGE ENDS

    def _end(self, m, end, cycle):
        m.end = end
        m.end_cycle = cycle
        if end in (CANCELLED, DISCARDED):
            m.release_cycle = cycle + 1
        conn = self.conns[m.conn]
        if end != SENT and m in conn.messages:
            conn.messages.remove(m)
        self.notify("end", m)

    def _cancel(self, m, cycle):
        self.count(Counter.MSG_CANCELLED)
        if m.late:
            self.count(Counter.LATE_CANCEL)
        self._end(m, CANCELLED, cycle)

    # TRANSMIT FRAMES

    def mac_tx_idle(self, cycle):
        """A cycle in which o_mac_tx_tvalid was low."""
        self.mac_idle = cycle

    def host_tx_frame(self, cycle, data):
        """A host frame whose last beat entered on the host transmit input in this cycle."""
        self.active()
        if beats(len(data)) > HOST_TX_BEATS:
            self.count(Counter.TX_HOST_DISCARDS)
            self.notify("host_tx_discarded", data)
            return
        self.host_tx.append(HostFrame(data, cycle + 1))

    def tx_frame(self, first_cycle, last_offer_cycle, end_cycle, data, abort):
        """A frame on the MAC transmit stream, reported in the cycle of its last transfer."""
        self._tick_failures()
        self.active()
        data = bytes(data)
        if self.host_tx and self.host_tx[0].data == data:
            self.previous_first = first_cycle
            host = self.host_tx.popleft()
            self.count(Counter.TX_HOST_FRAMES)
            if first_cycle < host.ready_cycle:
                self.error(f"host frame started in cycle {first_cycle} before its last beat was buffered")
            if abort:
                self.error("host frame ended with the abort mark")
                self.count(Counter.TX_ABORTED_FRAMES)
            self.notify("tx_host", (data, host.ready_cycle, first_cycle))
            return
        # A frame is granted no earlier than the first beat of the frame before it, which had left the grant
        # register by then, nor more than GRANT_PIPE cycles before a cycle in which the MAC stream was idle, and
        # no later than GRANT_LEAD cycles before its own first beat.
        self.grant_low = (self.previous_first if self.previous_first is not None else 0) - GRANT_LEAD
        if self.mac_idle is not None and self.mac_idle < first_cycle:
            self.grant_low = max(self.grant_low, self.mac_idle - GRANT_PIPE)
        self.previous_first = first_cycle
        segment = parse_segment(data)
        conn = self._match_tx(segment) if segment is not None else None
        if conn is None:
            expected = f", next host frame has {len(self.host_tx[0].data)} bytes" if self.host_tx else ""
            self.error(f"frame of {len(data)} bytes in cycle {first_cycle} matches no host frame and no connection{expected}")
            return
        if len(data) != HEADER_BYTES + segment.payload_length:
            self.error(f"frame has {len(data)} bytes for an IP total length of {segment.total_length}")
        if self._old_generation(conn, segment, data, first_cycle, last_offer_cycle, end_cycle, abort):
            return
        if not conn.live:
            self.error(
                f"frame in cycle {first_cycle} of connection {conn.index}, granted after its close in cycles "
                f"{conn.close_low} to {conn.close_high}"
            )
            return
        conn.old_frames = 0
        header_only = segment.payload_length == 0 and segment.total_length == 40
        if header_only and segment.seq == (conn.snd_una - 1) & MASK32 and segment.seq != conn.snd_gnt:
            self._probe(conn, segment, data, first_cycle, end_cycle, abort)
        elif header_only:
            self._pure_ack(conn, segment, data, first_cycle, end_cycle, abort)
        elif segment.seq != conn.snd_gnt and self._sent_message(conn, segment) is not None:
            self._retransmission(conn, segment, data, first_cycle, last_offer_cycle, end_cycle, abort)
        else:
            self._message_frame(conn, segment, data, first_cycle, last_offer_cycle, end_cycle, abort)

    def _match_tx(self, segment):
        """The connection a frame belongs to: a live one, or one just closed whose frame may still be in flight."""
        found = None
        for conn in self.conns:
            if (
                (conn.live or conn.old_frames)
                and segment.destination_ip == conn.remote_ip
                and segment.destination_port == conn.remote_port
                and segment.source_port == conn.local_port
            ):
                if conn.live and not conn.old_frames:
                    return conn
                found = found or conn
        return found

    def _old_generation(self, conn, segment, data, first_cycle, last_offer_cycle, end_cycle, abort):
        """A frame granted before its connection closed: sent whole, with the abort mark once the close is seen."""
        if not conn.old_frames or self.grant_low > conn.close_high:
            return False
        if conn.live and self._new_generation_fits(conn, segment, abort):
            return False
        conn.old_frames -= 1
        what = f"frame in cycle {first_cycle} of connection {conn.index} granted before its close"
        header_only = segment.payload_length == 0 and segment.total_length == 40
        if header_only:
            self.count(Counter.TX_ACK_FRAMES if segment.seq == conn.snd_gnt else Counter.TX_PROBE_FRAMES)
        elif seq_diff(segment.seq, conn.snd_nxt) < 0:
            self.count(Counter.TX_RETRANSMIT_FRAMES)
        else:
            self.count(Counter.TX_MESSAGE_FRAMES)
        if abort:
            self.count(Counter.TX_ABORTED_FRAMES)
        if not abort and last_offer_cycle >= conn.close_high:
            self.error(f"{what} (in cycles {conn.close_low} to {conn.close_high}) ended without the abort mark")
        elif not abort and not conn.live and segment.payload_length and segment.seq == (conn.snd_nxt + conn.after_close) & MASK32:
            # Its mark was latched before the close, so the peer takes a message counted as discarded.
            conn.sent_bytes += segment.payload
            conn.after_close += segment.payload_length
        if not conn.live and segment.payload_length and seq_diff(segment.seq, conn.snd_nxt) >= 0:
            # The grant advanced snd_gnt, and the end of a frame of a closed connection takes nothing back. A
            # dropped message may have moved it back before the close.
            conn.snd_gnt = (segment.seq + segment.payload_length) & MASK32
            if abort:
                conn.loose.add(ConnReg.SND_GNT)
        self.notify("tx_old", (conn.index, segment, bool(abort), first_cycle))
        return True

    def _new_generation_fits(self, conn, segment, abort):
        if segment.payload_length == 0:
            # A header-only frame ends with the abort mark only when a close meets it.
            if abort:
                return False
            probe = conn.probe_requests and segment.seq == (conn.snd_una - 1) & MASK32
            return segment.seq == conn.snd_gnt or bool(probe)
        if self._sent_message(conn, segment) is not None:
            return True
        return segment.seq == conn.snd_gnt and any(bytes(m.payload) == bytes(segment.payload) for m in conn.messages)

    def _sent_message(self, conn, segment):
        """The message sent good earlier whose sequence number and bytes the frame carries."""
        for m in conn.buffer:
            if m.end in (SENT, ACKED) and m.seq == segment.seq and bytes(m.payload) == bytes(segment.payload):
                return m
        return None

    def expected_frame(self, conn, seq, ack, payload):
        return build_segment(
            destination_mac=conn.remote_mac,
            source_mac=self.local_mac,
            source_ip=self.local_ip,
            destination_ip=conn.remote_ip,
            source_port=conn.local_port,
            destination_port=conn.remote_port,
            seq=seq,
            ack=ack,
            window=conn.rcv_window,
            payload=payload,
            tos=self.tos,
            ttl=self.ttl,
        )

    def _check_header(self, conn, data, segment, seq, payload, abort, what):
        """Compare every header field with the frame the model builds; checksums only for frames that end good."""
        expected = self.expected_frame(conn, seq, segment.ack, payload)
        got = bytes(data)
        if abort:
            expected = expected[:24] + got[24:26] + expected[26:50] + got[50:52] + expected[52:HEADER_BYTES]
            got = got[:HEADER_BYTES]
        if got != expected:
            fields = [i for i in range(min(len(got), len(expected))) if got[i] != expected[i]]
            self.error(
                f"{what} on connection {conn.index}: bytes differ from the model's frame at offsets {fields[:12]}"
                f" (lengths {len(got)} and {len(expected)})"
            )
            return False
        return True

    def _check_ack(self, conn, segment, low, first_cycle, what):
        ack = segment.ack
        high = first_cycle - GRANT_LEAD
        allowed = conn.rcv_history.between(low - RX_LAG, high)
        if ack not in allowed:
            held = conn.rcv_history.when(ack)
            self.error(
                f"{what} on connection {conn.index} carries ack {ack:#010x}, rcv_nxt held {[hex(v) for v in allowed]}"
                f" from cycle {low - RX_LAG} to {high}; the carried value held {held}"
            )
        elif conn.last_ack is not None and seq_diff(ack, conn.last_ack) < 0:
            self.error(f"{what} on connection {conn.index} carries ack {ack:#010x} below the last one {conn.last_ack:#010x}")
        conn.last_ack = ack

    def _pure_ack(self, conn, segment, data, first_cycle, end_cycle, abort):
        self.count(Counter.TX_ACK_FRAMES)
        what = f"pure ACK in cycle {first_cycle}"
        if abort:
            self.count(Counter.TX_ABORTED_FRAMES)
            self.error(f"{what} on connection {conn.index} ended with the abort mark")
        low = conn.last_grant_low
        states = conn.pending_history.between(low, first_cycle - GRANT_LEAD)
        if PENDING_SET not in states and PENDING_MAYBE not in states:
            self.error(f"{what} on connection {conn.index} without a pending ACK")
        if segment.seq != conn.snd_gnt:
            self.error(f"{what} on connection {conn.index} carries seq {segment.seq:#010x}, snd_gnt {conn.snd_gnt:#010x}")
        self._check_header(conn, data, segment, conn.snd_gnt, b"", abort, what)
        self._check_ack(conn, segment, low, first_cycle, what)
        self._check_resends_first(conn, what)
        conn.last_grant_low = max(conn.last_grant_low, low)
        if not abort:
            self._clear_pending(conn, end_cycle, segment.ack)
            self._clear_owed(conn)
        self.notify("tx_ack", (conn.index, segment))

    def _probe(self, conn, segment, data, first_cycle, end_cycle, abort):
        self.count(Counter.TX_PROBE_FRAMES)
        what = f"window probe in cycle {first_cycle}"
        if abort:
            self.count(Counter.TX_ABORTED_FRAMES)
            self.error(f"{what} on connection {conn.index} ended with the abort mark")
        if not conn.probe_requests:
            self._commit_expiry(conn, first_cycle - GRANT_LEAD)
        if not conn.probe_requests:
            self.error(f"{what} on connection {conn.index} without a timer expiry that requested it")
        conn.probe_requests = max(0, conn.probe_requests - 1)
        conn.probe_optional = 0
        self._check_owed_first(conn, what)
        self._check_resends_first(conn, what)
        self._check_header(conn, data, segment, (conn.snd_una - 1) & MASK32, b"", abort, what)
        self._check_ack(conn, segment, max(conn.last_grant_low, conn.probe_cycle), first_cycle, what)
        if not abort:
            self._clear_pending(conn, end_cycle, segment.ack)
            self._clear_owed(conn)
        self.notify("tx_probe", (conn.index, segment))

    def _commit_expiry(self, conn, grant_high):
        """Apply a running timer's expiry that a frame granted by grant_high needs, when it may have come."""
        timer = conn.timer
        if timer.running and timer.expire_low <= grant_high:
            self._expire(conn)

    def _retransmission(self, conn, segment, data, first_cycle, last_offer_cycle, end_cycle, abort):
        self.count(Counter.TX_RETRANSMIT_FRAMES)
        m = self._sent_message(conn, segment)
        what = f"retransmission in cycle {first_cycle} of {m.describe()}"
        if abort:
            self.count(Counter.TX_ABORTED_FRAMES)
            self.error(f"{what} ended with the abort mark")
        grant_high = first_cycle - GRANT_LEAD
        asked = self._take_retransmission(conn, m, grant_high)
        if asked is None:
            self._commit_expiry(conn, grant_high)
            asked = self._take_retransmission(conn, m, grant_high)
        if asked is None:
            self.error(
                f"{what} is neither the next message of a go-back nor a fast retransmission (snd_una {conn.snd_una:#010x}, "
                f"snd_nxt {conn.snd_nxt:#010x}, recover {conn.recover}, duplicate ACKs {conn.dup_count}, go-back "
                f"{[e[0].serial for e in conn.go_back[:4]]}, fast {conn.fast.serial if conn.fast else None})"
            )
            asked = 0
        m.retransmissions += 1
        m.resend_end = max(m.resend_end, end_cycle)
        # Frames older than every acknowledged message still held can hold nothing back.
        oldest = min((x.release_high for x in conn.buffer if x.end == ACKED), default=self.cycle)
        conn.resend_frames = [frame for frame in conn.resend_frames if frame[1] >= oldest]
        conn.resend_frames.append((max(self.grant_low, asked), end_cycle))
        self._check_header(conn, data, segment, m.seq, bytes(m.payload), abort, what)
        self._check_ack(conn, segment, max(conn.last_grant_low, asked), first_cycle, what)
        if not abort:
            self._clear_pending(conn, end_cycle, segment.ack)
            self._clear_owed(conn)
        self.notify("tx_retransmit", (m, segment, bool(abort), first_cycle))

    def _take_retransmission(self, conn, m, grant_high):
        """Consume the go-back entry or fast retransmission that the frame of m answers; returns the first cycle in
        which the resend was asked for, or None."""
        acked_before = self._una_at(conn, self.grant_low - RX_LAG)
        if seq_diff((m.seq + m.length) & MASK32, acked_before) <= 0:
            self.error(f"retransmission of {m.describe()} granted after an ACK had covered it")
        takers = [self._take_go_back, self._take_fast, self._take_withdrawn, self._take_previous]
        if grant_high < conn.go_back_cycles[0]:
            # Granted before the latest expiry, so it answers an older request.
            takers = takers[1:] + takers[:1]
        for take in takers:
            asked = take(conn, m)
            if asked is not None:
                return asked
        return self._take_go_back(conn, m, passing=True)

    def _take_go_back(self, conn, m, passing=False):
        """The go-back entry of m; with passing, also when it passes over entries still owed, which is an error."""
        entries = [entry[0] for entry in conn.go_back]
        if m not in entries:
            return None
        index = entries.index(m)
        owed = [x for x, optional in conn.go_back[:index] if not optional and not self._covered(conn, x)]
        if owed and not passing:
            return None
        for skipped in owed:
            self.error(f"go-back passes over {skipped.describe()}, not yet acknowledged")
        del conn.go_back[: index + 1]
        return conn.go_back_cycles[0]

    def _take_fast(self, conn, m):
        if conn.fast is not m:
            return None
        conn.fast = None
        conn.fast_optional = False
        return conn.fast_cycles[0]

    def _take_withdrawn(self, conn, m):
        for entry in list(conn.withdrawn):
            if entry[0] is m and self.grant_low <= entry[1]:
                conn.withdrawn.remove(entry)
                return 0
        return None

    def _take_previous(self, conn, m):
        previous, low, high = conn.previous_go_back
        if m in previous and self.grant_low <= high:
            previous.remove(m)
            return low
        return None

    def _check_resends_first(self, conn, what):
        """A new message granted surely after a resend was asked for, while that resend is still to come."""
        waiting = [(m, conn.go_back_cycles[1]) for m, optional in conn.go_back if not optional]
        if conn.fast is not None and not conn.fast_optional:
            waiting.append((conn.fast, conn.fast_cycles[1]))
        for m, asked in waiting:
            if self.grant_low > asked + FRAME_LAG:
                kind = "fast retransmission" if m is conn.fast else "go-back"
                self.error(f"{what} granted after cycle {self.grant_low} while {m.describe()} waits for its {kind} asked for by cycle {asked}")
                break

    def _covered(self, conn, m):
        return seq_diff((m.seq + m.length) & MASK32, conn.snd_una) <= 0

    def _una_at(self, conn, cycle):
        values = conn.edge_history.between(cycle, cycle)
        return values[0][0] if values else conn.snd_una

    def _probe_check(self, conn, low, high):
        """Start the timer when a probe becomes wanted with the timer stopped."""
        if conn.live and not conn.timer.running and conn.probe_wanted():
            self._start_timer(conn, low, high, probe=True)

    def earliest_start(self, m):
        n = m.beats
        fb = beats(HEADER_BYTES + m.length)
        ordinary = m.first_cycle + max(4, n)
        if not m.spec:
            return ordinary
        speculative = m.first_cycle + max(4, n, self.verdict_latency + 2 - fb)
        if m.verdict:
            return min(speculative, max(ordinary, m.verdict_cycle + 1 + GRANT_LEAD))
        return speculative

    def _frame_options(self, conn, segment, first_cycle, abort):
        """Messages of the connection this frame can belong to, in message order."""
        length = segment.payload_length
        options = []
        for m in conn.messages:
            if m.end is not None:
                continue
            fits = m.length == length and first_cycle >= self.earliest_start(m)
            if m.state == DROPPED:
                if fits and abort and m.frames == []:
                    options.append(m)
                continue
            if fits and bytes(segment.payload) == bytes(m.payload[:length]):
                options.append(m)
            cancelled = m.spec and m.verdict is False and m.verdict_cycle + 1 <= first_cycle - GRANT_LEAD + 1
            if not cancelled:
                break
        return options

    def _skip(self, conn, m, first_cycle):
        """A message left behind by a later frame: removed before any frame of its own."""
        if m.state == DROPPED:
            if not m.frames:
                self.count(Counter.MSG_DROPPED_HEAD)
            self._end(m, DISCARDED, first_cycle)
        elif m.spec and m.verdict is False:
            self._cancel(m, first_cycle)
        else:
            self.error(f"frame in cycle {first_cycle} passes over {m.describe()}")
            self._end(m, DISCARDED, first_cycle)

    def _message_frame(self, conn, segment, data, first_cycle, last_offer_cycle, end_cycle, abort):
        self.count(Counter.TX_MESSAGE_FRAMES)
        if abort:
            self.count(Counter.TX_ABORTED_FRAMES)
        what = f"message frame in cycle {first_cycle}"
        options = self._frame_options(conn, segment, first_cycle, abort)
        if not options:
            heads = [m.describe() + f" {m.state}" for m in conn.messages[:3]]
            self.error(
                f"{what} of {segment.payload_length} bytes on connection {conn.index} matches no waiting message; "
                f"next: {heads}"
            )
            return
        # The first message whose abort rule agrees with the mark owns the frame. A message with the frame's
        # payload goes ahead of a dropped one before it, whose frame content is unspecified.
        agreeing = [m for m in options if self._expected_abort(m, last_offer_cycle) == bool(abort)] or options[:1]
        m = next((m for m in agreeing if m.state != DROPPED), agreeing[0])
        for earlier in list(conn.messages):
            if earlier is m:
                break
            if earlier.end is None:
                self._skip(conn, earlier, first_cycle)
        m.frames.append((first_cycle, abort))
        what = f"{what} of {m.describe()}"

        if segment.seq != conn.snd_gnt:
            self.error(f"{what} carries seq {segment.seq:#010x}, snd_gnt {conn.snd_gnt:#010x}")
        payload = segment.payload if m.state == DROPPED else bytes(m.payload)
        self._check_header(conn, data, segment, conn.snd_gnt, payload, abort, what)
        self._check_ack(conn, segment, max(m.first_cycle, conn.last_grant_low), first_cycle, what)
        self._check_window(conn, m, first_cycle, what)
        self._check_owed_first(conn, what)
        # The next frame of the connection is granted once this one is resolved: at its end when it was granted
        # before its verdict could be known, and not before the message's last beat otherwise.
        granted_unknown = m.spec and not m.verdict_known(first_cycle - GRANT_LEAD)
        resolved = end_cycle + 1 if granted_unknown else (m.last_cycle if m.last_cycle is not None else m.drop_cycle)
        conn.last_grant_low = max(conn.last_grant_low, m.first_cycle, resolved or 0)

        self._check_resends_first(conn, what)
        expected_abort = self._expected_abort(m, last_offer_cycle)
        if m.state == ARRIVING and not m.spec:
            self.error(f"{what} ended before the message's last beat arrived")
        if m.late and m.verdict and m.frames[:-1] and not m.late_pass_counted:
            m.late_pass_counted = True
            self.count(Counter.LATE_PASS)
        if bool(abort) != expected_abort:
            known = "known" if m.verdict_known(last_offer_cycle) else "not known"
            self.error(
                f"{what} abort mark {int(abort)}, expected {int(expected_abort)} "
                f"(last beat first valid in cycle {last_offer_cycle}, verdict {m.verdict} {known})"
            )
        self.notify("tx_message", (m, segment, bool(abort), first_cycle, last_offer_cycle))

        if not abort:
            m.seq = conn.snd_gnt
            conn.nxt_before_end, conn.last_end = conn.snd_nxt, end_cycle
            if conn.recent_shape >= end_cycle + 1 and conn.snd_una == conn.snd_nxt:
                # A segment that found nothing outstanding may have been applied after this end, as a duplicate ACK.
                self.loosen(Counter.DUP_ACKS, above=1)
                conn.loose.add(ConnReg.STATE)
                if conn.dup_count == 2 and conn.fast is None:
                    self.loosen(Counter.FAST_RETRANSMITS, above=1)
                    conn.fast = m
                    m.resend_asked = True
                    conn.fast_optional = True
                    conn.fast_cycles = (end_cycle, end_cycle + FRAME_LAG)
            conn.snd_gnt = conn.snd_nxt = (conn.snd_nxt + m.length) & MASK32
            conn.sent_bytes += m.payload
            m.state = SENT
            self._end(m, SENT, end_cycle)
            conn.messages.remove(m)
            self._clear_pending(conn, end_cycle, segment.ack)
            self._clear_owed(conn)
            if not conn.timer.running:
                low, high = end_cycle, end_cycle + FRAME_LAG
                stop_low, stop_high = conn.ack_stop
                if stop_high >= end_cycle:
                    # The engine may have applied this end first, and the ACK that stopped the timer then restarts it.
                    low, high = min(low, stop_low), max(high, stop_high)
                self._start_timer(conn, low, high)
            self._probe_check(conn, end_cycle, end_cycle + FRAME_LAG)
            return
        self._set_owed(conn, end_cycle)
        if m.state == DROPPED:
            self._end(m, DISCARDED, end_cycle)
        elif m.spec and m.verdict_known(last_offer_cycle) and m.verdict is False:
            self._cancel(m, end_cycle)
        elif m.spec:
            m.late += 1
            self.count(Counter.LATE_VERDICT)
            self.irq(Irq.LATE_VERDICT)
            if m.verdict is False:
                # The cancel arrived during the stall of the last beat, after the mark was decided.
                self._cancel(m, end_cycle)
        self._probe_check(conn, end_cycle, end_cycle + FRAME_LAG)

    def _expected_abort(self, m, last_offer_cycle):
        if m.state == DROPPED:
            return True
        if m.spec:
            return not (m.verdict_known(last_offer_cycle) and m.verdict)
        return False

    def _check_window(self, conn, m, first_cycle, what):
        end = (conn.snd_gnt + m.length) & MASK32
        edges = conn.edge_history.between(m.first_cycle - RX_LAG, first_cycle - GRANT_LEAD)
        if not any(((end - una) & MASK32) <= wnd for una, wnd in edges):
            self.error(f"{what} ends at {end:#010x}, beyond every window the engine could have seen: {edges[-4:]}")

    def _clear_pending(self, conn, end_cycle, ack):
        values = conn.rcv_history.between(end_cycle - RX_LAG, end_cycle)
        if ack not in values or conn.pending == PENDING_CLEAR:
            return
        recent = conn.pending_set_cycle is not None and conn.pending_set_cycle >= end_cycle - RX_LAG
        state = PENDING_MAYBE if recent or len(values) > 1 else PENDING_CLEAR
        conn.pending_history.set(end_cycle + 1, state)

    def _set_pending(self, conn, cycle):
        conn.pending_set_cycle = cycle
        conn.pending_history.set(cycle, PENDING_SET)
        self.notify("pending_set", conn.index)

    # OWED ACK

    def _pending_after(self, conn, cycle):
        """The pending ACK as the engine holds it after a cycle, with a segment's lag left undecided."""
        history = conn.pending_history
        index = bisect.bisect_right(history.cycles, cycle + 1) - 1
        if index < 0:
            return PENDING_CLEAR
        value = history.values[index]
        if value == PENDING_SET and history.cycles[index] > cycle + 1 - RX_LAG:
            # Set by a segment that the engine may apply after the cycle.
            return PENDING_MAYBE
        return value

    def _set_owed(self, conn, end_cycle):
        """An aborted frame of a live connection ended in end_cycle."""
        after = self._pending_after(conn, end_cycle)
        if after == PENDING_CLEAR or conn.owed == PENDING_SET:
            return
        conn.owed = after
        conn.owed_end = end_cycle
        self.notify("owed", (conn.index, after == PENDING_SET, end_cycle))

    def _clear_owed(self, conn):
        conn.owed = PENDING_CLEAR
        conn.owed_end = None

    def _check_owed_first(self, conn, what):
        """A new message or probe must not be granted while an owed ACK of its connection is eligible."""
        if conn.owed != PENDING_SET:
            return
        grant_low = max(self.grant_low, conn.last_grant_low)
        if grant_low > conn.owed_end:
            self.error(
                f"{what} on connection {conn.index} granted after cycle {grant_low} while the connection owes an ACK "
                f"since the aborted frame that ended in cycle {conn.owed_end}"
            )

    # RECEIVE

    def classify(self, data, cycle=None):
        """The connection a received frame belongs to, or None for the host stream, from its first three beats as
        the connections stood in the given cycle (by default the current one)."""
        data = bytes(data)
        if beats(len(data)) < CLASSIFY_BEATS:
            return None, None
        head = data[: CLASSIFY_BEATS * BEAT_BYTES].ljust(CLASSIFY_BEATS * BEAT_BYTES, b"\0")
        if int.from_bytes(head[12:14], "big") != ETHERTYPE_IPV4 or int.from_bytes(head[0:6], "big") != self.local_mac:
            return None, None
        total_length = int.from_bytes(head[16:18], "big")
        fragment = int.from_bytes(head[20:22], "big")
        if head[14] != 0x45 or head[23] != IP_PROTOCOL_TCP or not 40 <= total_length <= 1500:
            return None, None
        if int.from_bytes(head[30:34], "big") != self.local_ip or fragment & (IP_FLAG_MF | IP_FRAGMENT_MASK):
            return None, None
        if head[46] >> 4 != 5:
            return None, None
        source_ip = int.from_bytes(head[26:30], "big")
        source_port = int.from_bytes(head[34:36], "big")
        destination_port = int.from_bytes(head[36:38], "big")
        for conn in self.conns:
            live, generation, endpoints = conn.life_at(cycle)
            if live and endpoints == (source_ip, source_port, destination_port):
                return conn, parse_segment(data)
        return None, None

    def output_ready(self, which, cycle, ready):
        """The tready of the app or host receive stream in this cycle, for the release of frames that deliver nothing."""
        counts = self.ready_counts[which]
        if not counts:
            self.ready_base[which] = cycle
        counts.append((counts[-1] if counts else 0) + int(bool(ready)))

    def _ready_after(self, which, start, cycles):
        """The first cycle by which the stream was ready in cycles cycles after start, or None."""
        counts = self.ready_counts[which]
        base = self.ready_base[which]
        if base is None or start - base >= len(counts):
            return None
        before = counts[start - base - 1] if start - base > 0 else 0
        index = bisect.bisect_left(counts, before + cycles, max(0, start - base))
        return base + index if index < len(counts) else None

    def _fifo_bounds(self, fifo, cycle):
        """Bounds of (words, frames) held in a receive FIFO at the first beat of a frame in this cycle."""
        used_low = used_high = count_low = count_high = 0
        prefix_free = -1  # cycle by which every earlier frame has surely left, None while unknown
        for s in fifo:
            if s.first_cycle >= cycle:
                continue
            if s.delivers:
                free_at = None if s.done_cycle is None else s.done_cycle + 2
                out = s.out_before(cycle)
                low = max(0, s.words_low - out)
                high = max(0, s.words_high - max(0, s.out_before(cycle - 2)))
            else:
                # A frame that delivers nothing leaves once it is at the head of its FIFO. The engine may read
                # its words out one per cycle and only while the stream is ready, so it is surely gone after
                # that many ready cycles there, and RELEASE_LAG more.
                if prefix_free is None:
                    free_at = None
                else:
                    which = "app" if fifo is self.app_fifo else "host"
                    free_at = self._ready_after(which, max(prefix_free, s.last_cycle) + 1, s.words_high + RELEASE_LAG)
                low = s.words_low if s.last_cycle >= cycle else 0
                high = s.words_high
            prefix_free = None if prefix_free is None or free_at is None else max(prefix_free, free_at)
            if low:
                used_low += low
                count_low += 1
            if free_at is None or free_at > cycle:
                used_high += high
                count_high += 1
        return used_low, used_high, count_low, count_high

    def _fifo_room(self, fifo, cycle, capacity_words, capacity_frames, need_low, need_high):
        """True to store, False to drop, None when the bounds leave both open."""
        used_low, used_high, count_low, count_high = self._fifo_bounds(fifo, cycle)
        if capacity_words - used_high >= need_high and count_high < capacity_frames:
            return True
        if capacity_words - used_low < need_low or count_low >= capacity_frames:
            return False
        return None

    def app_room(self, cycle):
        return self._fifo_room(
            self.app_fifo, cycle, APP_FIFO_WORDS, APP_FIFO_SEGMENTS, LARGEST_PAYLOAD_WORDS, LARGEST_FRAME_WORDS
        )

    def host_room(self, cycle):
        return self._fifo_room(self.host_fifo, cycle, HOST_RX_FIFO_WORDS, 1 << 30, LARGEST_FRAME_WORDS, LARGEST_FRAME_WORDS)

    def fifo_use_high(self, which, cycle):
        """Upper bounds of (words, frames) held in a receive FIFO, for a source that must not overfill it."""
        _, used_high, _, count_high = self._fifo_bounds(self.app_fifo if which == "app" else self.host_fifo, cycle + 1)
        return used_high, count_high

    def describe_fifo(self, which):
        fifo = self.app_fifo if which == "app" else self.host_fifo
        return "; ".join(
            f"{x.first_cycle}-{x.last_cycle} {'d' if x.delivers else 'n'} {x.words_low}/{x.words_high} "
            f"out {x.start_cycle}-{x.done_cycle} {len(x.out_cycles)}"
            for x in fifo[-8:]
        )

    def _prune(self, fifo):
        which = "app" if fifo is self.app_fifo else "host"
        while fifo:
            head = fifo[0]
            if head.delivers:
                free_at = None if head.done_cycle is None else head.done_cycle + 2
            else:
                free_at = self._ready_after(which, head.last_cycle + 1, head.words_high + RELEASE_LAG)
            if free_at is None or free_at + 4 * SETTLE >= self.cycle:
                break
            fifo.pop(0)

    def rx_frame(self, first_cycle, last_cycle, data, fcs_bad):
        """A frame on the MAC receive input, reported at its last beat."""
        self._tick_failures()
        self.active()
        data = bytes(data)
        self.count(Counter.RX_FRAMES)
        if fcs_bad:
            self.count(Counter.RX_BAD_FCS)
            self.irq(Irq.RX_ERROR)
        oversize = beats(len(data)) > OVERSIZE_BEATS
        if oversize:
            self.count(Counter.RX_OVERSIZE)
            self.irq(Irq.RX_ERROR)
        conn, segment = self.classify(data, first_cycle + CLASSIFY_BEATS - 1)
        stale = conn is not None and (not conn.live or conn.life_at(first_cycle + CLASSIFY_BEATS - 1)[1] != conn.generation)
        for other in self.conns:
            if other.drain_low is not None and other.live and conn in (None, other) and first_cycle >= other.drain_low - RX_LAG:
                if self._tuple_of(other, data):
                    self.error(f"testbench: frame in cycle {first_cycle} meets the undecided end of connection {other.index}'s drain")
        if conn is None:
            optional = False
            for other in self.conns:
                closing = other.close_high is not None and first_cycle + CLASSIFY_BEATS - 1 <= other.close_high
                if not other.live and closing and self._tuple_of(other, data):
                    # Classified before the close was applied, it is a segment discarded without effect.
                    self.loosen(Counter.RX_APP_SEGMENTS, above=1)
                    optional = True
            # A cut frame ends before its FCS mark is known, so it carries the cut mark alone.
            if oversize:
                mark = HOST_RX_CUT
            else:
                mark = HOST_RX_BAD_FCS if fcs_bad else 0
            self._rx_host(first_cycle, last_cycle, data[: OVERSIZE_BEATS * BEAT_BYTES], mark, optional)
            return
        self.count(Counter.RX_APP_SEGMENTS)
        self._prune(self.app_fifo)
        declared = int.from_bytes(data[16:18], "big") - 40
        # A segment without payload stores nothing, so it needs no room.
        room = self.app_room(first_cycle) if declared else True
        self.notify("app_room", (first_cycle, room, self._fifo_bounds(self.app_fifo, first_cycle), self.describe_fifo("app")))
        if room is None:
            self.error(f"testbench: app FIFO room for the segment in cycle {first_cycle} is not decided by the bounds")
            room = True
        visible = last_cycle + 1
        truncated = segment is None
        if truncated:
            self.count(Counter.RX_TRUNCATED)
            self.irq(Irq.RX_ERROR)
        checksums = not truncated and not oversize and segment.ip_checksum_good and segment.tcp_checksum_good
        good = checksums and not fcs_bad
        if not checksums and not fcs_bad:
            self.count(Counter.RX_BAD_CHECKSUM)
            self.irq(Irq.RX_ERROR)
        control = good and segment.flags & (TCP_SYN | TCP_RST)
        if good and not stale:
            conn.last_rx_visible = visible
        if stale:
            # Classified for a generation that has closed since, so it reaches a connection it cannot change.
            if not room:
                self.count(Counter.RX_DROP_APP_ROOM)
                self.irq(Irq.RX_ROOM)
            elif declared:
                self.app_fifo.append(StoredSegment(first_cycle, last_cycle, 0, words(declared) + 1, False))
                self.app_fifo[-1].done_cycle = last_cycle
            self.notify("rx_stale", (conn.index, segment))
            return
        undo = UnappliedSegment(conn, last_cycle, self.counters) if good else None
        if not room:
            self.count(Counter.RX_DROP_APP_ROOM)
            self.irq(Irq.RX_ROOM)
            self.notify("rx_drop_app", (conn.index, segment))
            if good and not control:
                self._rx_ack(conn, segment, visible)
                if conn.live:
                    self._set_pending(conn, visible)
                self._hold_unapplied(conn, undo)
            return
        if not declared:
            stored = StoredSegment(first_cycle, last_cycle, 0, 0, False)
        # The FIFO holds payload, aligned or not, so a segment takes at most one word more than its payload.
        elif good:
            stored = StoredSegment(first_cycle, last_cycle, words(segment.payload_length), words(segment.payload_length) + 1, False)
        else:
            stored = StoredSegment(first_cycle, last_cycle, 0, words(max(0, min(len(data), OVERSIZE_BEATS * BEAT_BYTES) - HEADER_BYTES)) + 1, False)
        if declared:
            self.app_fifo.append(stored)
        delivered = b""
        if control:
            self._rx_control(conn, segment, visible)
        elif good:
            if self._rx_ack(conn, segment, visible):
                delivered = self._rx_data(conn, segment, visible)
            elif conn.live:
                self._set_pending(conn, visible)
        packet = None
        if delivered:
            stored.delivers = True
            packet = ExpectedPacket(conn.index, delivered, last_cycle, stored)
            self.app_expected.append(packet)
        else:
            stored.done_cycle = last_cycle
        self._hold_unapplied(conn, undo, packet)
        self.notify("rx_segment", (conn.index, segment, good, delivered))

    def _hold_unapplied(self, conn, undo, packet=None):
        if undo is None or not conn.live:
            return
        after = [self.counters[k] for k in SEGMENT_COUNTERS] + [self.counters[Counter.TIMEOUTS]]
        conn.unapplied = [entry for entry in conn.unapplied if entry.applied_cycle >= self.cycle]
        if after[-1] != undo.before[-1]:
            # The segment met an expiry that the model took with it; a close after both keeps the loose reading.
            conn.unapplied = []
            return
        undo.changes = {k: a - b for k, a, b in zip(SEGMENT_COUNTERS, after, undo.before) if a != b}
        undo.packet = packet
        conn.unapplied.append(undo)

    def _tuple_of(self, conn, data):
        data = bytes(data)
        if len(data) < 38:
            return False
        return (
            int.from_bytes(data[26:30], "big") == conn.remote_ip
            and int.from_bytes(data[34:36], "big") == conn.remote_port
            and int.from_bytes(data[36:38], "big") == conn.local_port
        )

    def _rx_control(self, conn, segment, visible):
        """A good segment with RST or SYN, handled instead of the ACK and data steps."""
        offset = (segment.seq - conn.rcv_nxt) & MASK32
        if segment.flags & TCP_RST:
            if offset == 0:
                self.notify("rx_reset", conn.index)
                self._close(conn, State.RESET, visible, visible + RX_LAG - 1)
            elif 0 < offset < conn.rcv_window:
                self.count(Counter.RX_CHALLENGES)
                self._set_pending(conn, visible)
        else:
            self.count(Counter.RX_CHALLENGES)
            self._set_pending(conn, visible)

    def _rx_ack(self, conn, segment, visible):
        """ACK and window step; False when the segment is ignored for an ACK above snd_nxt."""
        if not segment.flags & TCP_ACK:
            return True
        ack = segment.ack
        if seq_diff(ack, conn.snd_nxt) > 0:
            self.notify("ack_above", (conn.index, ack))
            return False
        high = visible + RX_LAG - 1
        timer = conn.timer
        if seq_diff(ack, conn.snd_una) > 0 and timer.running and timer.expire_low <= high:
            # The expiry and the ACK may meet: the expiry is taken, its frames allowed but not required.
            self._expire(conn, optional=timer.expire_high >= visible)
            if not conn.live:
                return False
        shape = (
            not segment.flags & (TCP_SYN | TCP_FIN | TCP_RST)
            and segment.payload_length == 0
            and ack == conn.snd_una
            and segment.window << conn.scale == conn.snd_wnd
        )
        duplicate = shape and conn.snd_una != conn.snd_nxt
        # A frame end applied in the same few cycles may come before or after the segment, and decide whether
        # anything was outstanding when it was applied.
        undecided = False
        if shape and duplicate and conn.snd_una == conn.nxt_before_end and conn.last_end + FRAME_LAG >= visible:
            undecided = True
        if shape and not duplicate:
            conn.recent_shape = high
        advanced = seq_diff(ack, conn.snd_una) > 0
        if advanced:
            self._ack_advance(conn, ack, visible, high)
        if seq_diff(ack, conn.snd_una) >= 0:
            # An ACK that advances snd_una takes its window whatever SND.WL1 says, so a reordered older
            # segment cannot leave a window larger than the one the peer sent with that ACK.
            if advanced or seq_diff(conn.wl1, segment.seq) < 0 or conn.wl1 == segment.seq and seq_diff(conn.wl2, ack) <= 0:
                conn.snd_wnd = segment.window << conn.scale
                conn.wl1 = segment.seq
                conn.wl2 = ack
        conn.edge_history.set(visible, (conn.snd_una, conn.snd_wnd))
        if duplicate:
            self._duplicate_ack(conn, visible, undecided)
        if advanced:
            if conn.snd_una != conn.snd_nxt:
                self._start_timer(conn, visible, high)
            elif conn.probe_wanted():
                self._start_timer(conn, visible, high, probe=True)
                conn.ack_stop = (visible, high)
            else:
                self._stop_timer(conn)
                conn.ack_stop = (visible, high)
        self._probe_check(conn, visible, high)
        self._trim_buffer(conn)
        return True

    def _ack_advance(self, conn, ack, visible, high):
        # Retries, backoff and the timer are set afresh by the ACK, whatever an undecided expiry did before it.
        conn.loose.difference_update({ConnReg.STATE, ConnReg.TIMER})
        conn.snd_una = ack
        self.count(Counter.ACKS)
        released = 0
        for m in list(conn.buffer):
            if m.end == SENT and seq_diff(ack, (m.seq + m.length) & MASK32) >= 0:
                m.end = ACKED
                m.end_cycle = visible
                m.release_cycle = visible
                # The buffer releases one message per cycle.
                m.release_high = visible + released
                released += 1
                self.count(Counter.MSG_ACKED)
                self.notify("acked", m)
        conn.dup_count = 0
        conn.backoff = 0
        conn.retries = 0
        if conn.fast is not None:
            conn.withdrawn.append((conn.fast, high))
            conn.fast = None
        kept = []
        for entry in conn.go_back:
            m = entry[0]
            if seq_diff((m.seq + m.length) & MASK32, ack) <= 0:
                conn.withdrawn.append((m, high))
            else:
                kept.append(entry)
        conn.go_back = kept
        conn.withdrawn = [entry for entry in conn.withdrawn if entry[1] >= self.cycle - 4 * SETTLE]

    def _duplicate_ack(self, conn, visible, undecided=False):
        self.count(Counter.DUP_ACKS)
        if undecided:
            self.loosen(Counter.DUP_ACKS, below=1)
            conn.loose.add(ConnReg.STATE)
        if conn.dup_count >= 3:
            return
        conn.dup_count += 1
        if undecided and conn.dup_count == 3:
            self.loosen(Counter.FAST_RETRANSMITS, below=1)
            head = next((m for m in conn.buffer if m.end == SENT and seq_diff((m.seq + m.length) & MASK32, conn.snd_una) > 0), None)
            if head is not None and not conn.go_back_active:
                self.count(Counter.FAST_RETRANSMITS)
                conn.fast = head
                head.resend_asked = True
                conn.fast_optional = True
                conn.fast_cycles = (visible, visible + RX_LAG - 1)
            return
        surely_in_go_back = conn.recover_low is not None and seq_diff(conn.snd_una, conn.recover_low) < 0
        if conn.dup_count == 3 and surely_in_go_back:
            self.notify("third_duplicate_in_go_back", (conn.index, [e[0].serial for e in conn.go_back]))
        if conn.dup_count == 3 and not surely_in_go_back:
            head = next((m for m in conn.buffer if m.end == SENT and seq_diff((m.seq + m.length) & MASK32, conn.snd_una) > 0), None)
            if head is not None and conn.go_back_active:
                # The recover point is undecided, so the go-back may be over and a fast retransmission may start.
                self.loosen(Counter.FAST_RETRANSMITS, above=1)
                conn.fast = head
                head.resend_asked = True
                conn.fast_optional = True
                conn.fast_cycles = (visible, visible + RX_LAG - 1)
            elif head is not None:
                conn.fast_cycles = (visible, visible + RX_LAG - 1)
                self.count(Counter.FAST_RETRANSMITS)
                conn.fast = head
                head.resend_asked = True
                conn.fast_optional = False
                self.notify("fast_retransmit", (conn.index, head))

    def _trim_buffer(self, conn):
        applied = self._ack_releases(conn, self.cycle)
        while conn.buffer and conn.buffer[0].release_cycle is not None and conn.buffer[0].release_cycle + 4 * SETTLE < self.cycle:
            m = conn.buffer[0]
            if m.end == ACKED and (applied[id(m)] is None or applied[id(m)] + RELEASE_LAG >= self.cycle):
                break
            conn.buffer.pop(0)

    def _rx_data(self, conn, segment, visible):
        p = segment.payload_length
        r = conn.rcv_nxt
        start = seq_diff(segment.seq, r)
        fin = segment.flags & TCP_FIN
        delivered = b""
        if p == 0:
            if fin and start == 0 and not conn.fin_received:
                self._fin(conn, visible)
            elif start != 0:
                self._set_pending(conn, visible)
            return delivered
        if conn.fin_received and start + p > 0:
            # Bytes after the peer's FIN are never delivered and count only when out of order.
            if start > 0:
                self.count(Counter.RX_OUT_OF_ORDER)
            self._set_pending(conn, visible)
            return delivered
        if start == 0:
            delivered = segment.payload
            self.count(Counter.RX_DELIVERED)
        elif start < 0 < start + p:
            delivered = segment.payload[-start:]
            self.count(Counter.RX_DELIVERED)
            self.count(Counter.RX_TRIMMED)
        elif start + p <= 0:
            self.count(Counter.RX_OLD)
        else:
            self.count(Counter.RX_OUT_OF_ORDER)
        if delivered:
            conn.rcv_nxt = (segment.seq + p) & MASK32
            conn.rcv_history.set(visible, conn.rcv_nxt)
            if fin:
                self._fin(conn, visible)
        self._set_pending(conn, visible)
        return delivered

    def _fin(self, conn, visible):
        conn.rcv_nxt = (conn.rcv_nxt + 1) & MASK32
        conn.rcv_history.set(visible, conn.rcv_nxt)
        conn.fin_received = True
        self.count(Counter.RX_FINS)
        self.irq(Irq.PEER_FIN)
        self._set_pending(conn, visible)
        self.notify("rx_fin", conn.index)

    def _rx_host(self, first_cycle, last_cycle, data, mark, optional=False):
        self._prune(self.host_fifo)
        room = self.host_room(first_cycle)
        if room is None:
            self.error(f"testbench: host FIFO room for the frame in cycle {first_cycle} is not decided by the bounds")
            room = True
        if not room:
            self.count(Counter.RX_DROP_HOST_ROOM)
            if optional:
                self.loosen(Counter.RX_DROP_HOST_ROOM, below=1)
            self.irq(Irq.RX_ROOM)
            self.notify("rx_drop_host", data)
            return
        stored = StoredSegment(first_cycle, last_cycle, words(len(data)), words(len(data)), True)
        self.host_fifo.append(stored)
        packet = ExpectedPacket(None, data, last_cycle, stored, optional=optional, mark=mark)
        self.notify("rx_host", data)
        if self.host_early:
            first, end, early, early_mark = self.host_early.popleft()
            stored.start_cycle, stored.done_cycle = first, end
            self.count(Counter.RX_HOST_FRAMES)
            if early != packet.data or early_mark != mark:
                self.error(f"host frame of {len(early)} bytes that ended in cycle {end} differs from the cut frame expected")
            self.notify("host_rx", packet)
            return
        self.host_expected.append(packet)

    # RECEIVE OUTPUTS

    def app_beat(self, cycle, first):
        """A beat transferred on the app stream; returns the packet it belongs to."""
        for packet in self.app_expected:
            if packet.stored.done_cycle is None:
                if first and packet.stored.start_cycle is None:
                    packet.stored.start_cycle = cycle
                packet.stored.out_cycles.append(cycle)
                return packet
        return None

    def app_packet(self, first_cycle, end_cycle, conn, data):
        self.active()
        if not self.app_expected:
            self.error(f"app packet of {len(data)} bytes for connection {conn} with none expected")
            return None
        packet = self.app_expected.popleft()
        packet.stored.done_cycle = end_cycle
        if packet.conn != conn or packet.data != bytes(data):
            self.error(
                f"app packet for connection {conn} of {len(data)} bytes, expected connection {packet.conn} "
                f"with {len(packet.data)} bytes{'' if packet.conn != conn else ' (bytes differ)'}"
            )
        self.notify("app", packet)
        return packet

    def host_beat(self, cycle, first):
        for packet in self.host_expected:
            if packet.stored.done_cycle is None and not packet.optional:
                if first and packet.stored.start_cycle is None:
                    packet.stored.start_cycle = cycle
                packet.stored.out_cycles.append(cycle)
                return packet
        return None

    def host_rx_frame(self, first_cycle, end_cycle, data, mark=0):
        """A frame on the host receive stream, with the tuser of its last beat."""
        self.active()
        data = bytes(data)
        while self.host_expected and self.host_expected[0].optional and self.host_expected[0].data != data:
            skipped = self.host_expected.popleft()
            skipped.stored.done_cycle = end_cycle
        if not self.host_expected and len(data) == OVERSIZE_BEATS * BEAT_BYTES and mark == HOST_RX_CUT:
            # A cut frame leaves the host stream before the rest of its input frame has arrived.
            self.host_early.append((first_cycle, end_cycle, data, mark))
            return
        if not self.host_expected:
            self.error(f"host frame of {len(data)} bytes with none expected")
            return
        packet = self.host_expected.popleft()
        packet.stored.done_cycle = end_cycle
        self.count(Counter.RX_HOST_FRAMES)
        if packet.data != data:
            self.error(f"host frame of {len(data)} bytes differs from the expected frame of {len(packet.data)} bytes")
        elif mark != packet.mark:
            self.error(f"host frame of {len(data)} bytes ends with tuser {mark:#x}, expected {packet.mark:#x}")
        self.notify("host_rx", packet)

    # QUIET POINTS AND THE END OF A TEST

    def outstanding(self):
        """What the model still waits for; empty when the engine should be idle."""
        waits = []
        if self.input_state == "message":
            waits.append("message input inside a message")
        if self.spec_held_low():
            waits.append(f"{self.spec_held_low()} verdicts")
        for conn in self.conns:
            if not conn.live:
                continue
            for m in conn.messages:
                if m.state == ACCEPTED and m.end is None and not (m.spec and m.verdict is False):
                    waits.append(f"unsent {m.describe()}")
                    break
            if conn.pending == PENDING_SET:
                waits.append(f"pending ACK of connection {conn.index}")
            if any(not optional for _, optional in conn.go_back):
                waits.append(f"{len(conn.go_back)} retransmissions of connection {conn.index}")
            if conn.fast is not None and not conn.fast_optional:
                waits.append(f"fast retransmission of connection {conn.index}")
            if conn.probe_requests and not conn.probe_optional:
                waits.append(f"window probe of connection {conn.index}")
            if conn.state == State.DRAINING:
                waits.append(f"end of the drain of connection {conn.index}")
        if self.app_expected:
            waits.append(f"{len(self.app_expected)} app packets")
        if any(not p.optional for p in self.host_expected):
            waits.append(f"{len(self.host_expected)} host receive frames")
        if self.host_tx:
            waits.append(f"{len(self.host_tx)} host transmit frames")
        if self.host_early:
            waits.append(f"the input frames of {len(self.host_early)} cut host frames already out")
        return waits

    def window_blocked(self, conn):
        """True when the oldest unsent message of the connection does not fit the peer's window."""
        for m in conn.messages:
            if m.state == ACCEPTED and m.end is None:
                return seq_diff((conn.snd_gnt + m.length) & MASK32, conn.snd_una) > conn.snd_wnd
        return False

    def settle(self):
        """Resolve what only a quiet engine can show: dropped or cancelled messages that never got a frame."""
        for conn in self.conns:
            for m in list(conn.messages):
                if m.end is not None:
                    continue
                if m.state == DROPPED:
                    if not m.frames:
                        self.count(Counter.MSG_DROPPED_HEAD)
                    self._end(m, DISCARDED, self.cycle)
                elif m.spec and m.verdict is False:
                    self._cancel(m, self.cycle)
        while self.host_expected and self.host_expected[0].optional:
            self.host_expected.popleft().stored.done_cycle = self.cycle
        for conn in self.conns:
            if conn.pending == PENDING_MAYBE:
                conn.pending_history.set(self.cycle, PENDING_CLEAR)

    def finish(self):
        """End-of-test checks on a quiet engine."""
        self.settle()
        for reason in self.outstanding():
            self.error(f"at the end of the test the engine still owes: {reason}")
        for m in self.messages:
            if m.state == DROPPED:
                continue
            if m.end == DISCARDED and m.discard_reason is not None:
                continue
            if m.end not in (ACKED, CANCELLED):
                self.error(
                    f"{m.describe()} ends the test {m.end or m.state}, neither acknowledged, cancelled nor discarded at a close"
                )
            if m.spec and m.end == ACKED and m.verdict is not True:
                self.error(f"{m.describe()} was acknowledged without a pass verdict")
            if not m.spec and m.end == CANCELLED:
                self.error(f"{m.describe()} was cancelled without being speculative")

    def expected_stream(self, c):
        """Bytes of the connection's messages that ended good, in sequence order."""
        return bytes(self.conns[c].sent_bytes)
