import logging
from collections import deque

from cocotb.triggers import RisingEdge

from scapy.layers.inet import IP, TCP, IPOption
from scapy.layers.l2 import ARP, Ether
from scapy.packet import Raw

logging.getLogger("scapy.runtime").setLevel(logging.ERROR)

MASK32 = 0xFFFFFFFF
MIN_FRAME = 60
MSS = 1460
HEADER_LENGTH = 54


def mac_text(value):
    return ":".join(f"{b:02x}" for b in value.to_bytes(6, "big"))


def ip_text(value):
    return ".".join(str(b) for b in value.to_bytes(4, "big"))


def diff(a, b):
    d = (a - b) & MASK32
    return d - (1 << 32) if d & 0x80000000 else d


def padded(data):
    return data + bytes(max(0, MIN_FRAME - len(data)))


class PeerConnection:
    """The exchange's end of one connection: what it accepted from the engine and what it sends back."""

    def __init__(self, index, engine_mac, engine_ip, engine_port, mac, ip, port, engine_start, peer_start,
                 window, scale, engine_window):
        self.index = index
        self.engine_mac = engine_mac
        self.engine_ip = engine_ip
        self.engine_port = engine_port
        self.mac = mac
        self.ip = ip
        self.port = port
        self.engine_window = engine_window
        self.scale = scale
        self.window = window  # window field the peer advertises
        self.rcv_nxt = engine_start
        self.edge = (engine_start + (window << scale)) & MASK32  # highest right edge advertised
        self.accepted = bytearray()
        self.peer_start = peer_start
        self.snd_nxt = peer_start  # next new byte of the peer's stream
        self.snd_una = peer_start  # highest ack seen from the engine
        self.stream = bytearray()  # the peer's byte stream from peer_start on
        self.ack_due = None
        self.dup_acks = 0
        self.last_progress = 0
        self.resend_from = None
        self.frames_good = 0
        self.frames_aborted = 0
        self.acks_from_engine = 0
        self.acks_lost = 0
        # Engine side as seen on the wire, before any impairment
        self.sent_high = engine_start  # end of the engine's stream on the wire
        self.wire = {}  # sequence number: payload of each good data frame
        self.wire_ack = None
        self.missing = []  # (start, end) of data frames the peer dropped or still holds
        self.held = []  # (due cycle, frame) delayed on their way to the peer
        self.reordered = None  # (cycle held, frame) waiting for the next frame of the connection
        self.log = []  # (cycle, kind, seq, length) of every good frame: new, resend, ack, probe
        self.retransmissions = 0
        self.probes = 0
        self.rejected = 0
        # Receive window and reset
        self.open_window = window
        self.closed = False
        self.reopen_cycle = None
        self.hold_data = False  # no new data from the peer, for a reset at a known sequence number
        self.fin_sent = False
        self.resetting = False
        self.resets_sent = 0
        self.retired = False

    def unacked(self):
        return diff(self.snd_nxt, self.snd_una)


class Peer:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.log = env.log
        self.conns = {}
        self.by_tuple = {}
        self.errors = []
        self.ack_delay = (0, 40)
        self.window_changes = False
        self.retransmit_timeout = 400
        self.outbox = deque()  # (FIFO it lands in, frame, FCS bad)
        self.sending = False
        self.data_rate = 0.02  # chance per cycle of a new data segment
        self.sizes = (1, MSS)
        self.gap = (0, 6)  # idle cycles between frames
        self.back_to_back = False
        self.impair = {}  # loss, duplicate, reorder, corrupt, fcs, old, keepalive: chance per data segment
        self.ack_loss = 0.0  # chance that the acknowledgement of a good frame from the engine is lost
        self.host_rate = 0.0  # chance per cycle of a frame for the host stream
        self.margin = 8  # words kept free beyond the room the engine needs for a largest frame
        self.next_send = 0
        self.sent_frames = 0
        self.extra_padding = 0.0  # chance of bytes beyond the IP total length
        # Impairments of the engine's good frames on their way to the peer, each a chance per frame:
        # loss, duplicate, reorder, corrupt (bad checksum), fcs (bad FCS), delay, ack_drop (pure ACKs only)
        self.impair_engine = {}
        self.delay = (20, 300)  # cycles a delayed frame is held
        self.reorder_hold = 200  # cycles a reordered frame waits at most for the next one
        # Zero windows: chance per cycle and connection that the peer stops reading, and how long
        self.close_rate = 0.0
        self.close_hold = (200, 2000)
        self.update_loss = 0.0  # chance that the window update at a reopen is lost
        self.answer_rejected = True
        self.engine_filter = None  # filter(conn, kind, seq, payload) true drops a good frame of the engine
        self.applied = {}  # impairments applied, by name
        self.swapped = None  # (connection, segment) held back to follow the connection's next one (impair key swap)

    def error(self, text):
        text = f"peer, cycle {self.env.cycle}: {text}"
        self.errors.append(text)
        if len(self.errors) <= 20:
            self.log.error(text)

    def add(self, conn):
        self.conns[conn.index] = conn
        self.by_tuple[(conn.ip, conn.port, conn.engine_port)] = conn

    def clear(self):
        self.conns.clear()
        self.by_tuple.clear()

    # FRAMES FROM THE ENGINE

    def note(self, name, count=1):
        self.applied[name] = self.applied.get(name, 0) + count

    def chance(self, table, name):
        """Draw for an impairment only when it is set, so runs without it keep their random streams."""
        probability = table.get(name, 0)
        return probability > 0 and self.rng.random() < probability

    def on_frame(self, data, abort, cycle):
        """A frame on the MAC transmit stream; returns the connection it belongs to, or None for other frames."""
        packet = Ether(bytes(data))
        if IP not in packet or TCP not in packet:
            return None
        ip, tcp = packet[IP], packet[TCP]
        conn = self.by_tuple.get((_ip_value(ip.dst), tcp.dport, tcp.sport))
        if conn is None:
            return None
        if abort:
            # A MAC emits a bad FCS for the frame, so the exchange never sees it.
            conn.frames_aborted += 1
            return conn
        conn.frames_good += 1
        self._check_frame(conn, packet, bytes(data))
        payload = bytes(tcp.payload)[: ip.len - 40]
        kind = self._classify(conn, tcp.seq, tcp.ack, payload, cycle)
        frame = (kind, tcp.seq, tcp.ack, payload, bytes(data))
        self._impair(conn, frame, cycle)
        return conn

    def _classify(self, conn, seq, ack, payload, cycle):
        """Check a good frame against the engine's stream on the wire: new data, a resend, a pure ACK or a probe."""
        size = len(payload)
        if conn.wire_ack is not None and diff(ack, conn.wire_ack) < 0:
            self.error(f"connection {conn.index}: engine ack {ack:#010x} went back from {conn.wire_ack:#010x}")
        if diff(ack, conn.snd_nxt) > 0:
            self.error(f"connection {conn.index}: engine acknowledges {ack:#010x} beyond the peer's {conn.snd_nxt:#010x}")
        conn.wire_ack = ack
        if size:
            end = (seq + size) & MASK32
            if seq == conn.sent_high:
                kind = "new"
                if diff(end, conn.edge) > 0:
                    self.error(f"connection {conn.index}: segment ends at {end:#010x} beyond the window edge {conn.edge:#010x}")
                conn.wire[seq] = payload
                conn.sent_high = end
            elif diff(end, conn.sent_high) <= 0 and conn.wire.get(seq) == payload:
                kind = "resend"
                conn.retransmissions += 1
            else:
                kind = "bad"
                known = conn.wire.get(seq)
                what = "a frame of other bytes" if known is not None else "no frame"
                self.error(
                    f"connection {conn.index}: segment at {seq:#010x} of {size} bytes is not new data at "
                    f"{conn.sent_high:#010x} and repeats {what} sent before at that sequence number"
                )
        elif seq == conn.sent_high:
            kind = "ack"
        elif seq == (conn.sent_high - 1) & MASK32:
            kind = "probe"
            conn.probes += 1
        else:
            kind = "bad"
            self.error(
                f"connection {conn.index}: segment without payload carries seq {seq:#010x}, expected "
                f"{conn.sent_high:#010x} (ACK) or {(conn.sent_high - 1) & MASK32:#010x} (probe)"
            )
        conn.log.append((cycle, kind, seq, size))
        return kind

    def _impair(self, conn, frame, cycle):
        kind, seq, _, payload, data = frame
        chance = self.impair_engine
        if conn.retired:
            return
        if self.engine_filter is not None and self.engine_filter(conn, kind, seq, payload):
            self.note("engine frame dropped by the test")
            self._missing(conn, seq, payload)
            return
        if not payload and kind == "ack" and self.chance(chance, "ack_drop"):
            self.note("engine ack dropped")
            return
        lost = None
        if self.chance(chance, "loss"):
            lost = "engine frame lost"
        elif self.chance(chance, "corrupt"):
            self._corrupted(conn, data)
            lost = "engine frame corrupted"
        elif self.chance(chance, "fcs"):
            lost = "engine frame with bad FCS"
        if lost is not None:
            self.note(lost)
            self._missing(conn, seq, payload)
            return
        copies = 2 if self.chance(chance, "duplicate") else 1
        if copies == 2:
            self.note("engine frame duplicated")
        for _ in range(copies):
            if self.chance(chance, "delay"):
                self.note("engine frame delayed")
                due = cycle + self.rng.randint(*self.delay)
            else:
                due = cycle
            if conn.held:
                # Frames leave the delay line in order, so a delay holds back the frames behind it.
                due = max(due, conn.held[-1][0])
            if due > cycle or conn.held:
                self._missing(conn, seq, payload)
                conn.held.append((due, frame))
            else:
                self._pass_reorder(conn, frame, cycle)

    def _corrupted(self, conn, data):
        """Flip one byte of the frame and confirm that the peer's checksum test rejects it."""
        broken = bytearray(data)
        where = self.rng.randrange(HEADER_LENGTH, len(broken)) if len(broken) > HEADER_LENGTH else 24
        broken[where] ^= 1 << self.rng.randrange(8)
        ip = Ether(bytes(broken))[IP]
        rebuilt = IP(bytes(ip)[: ip.len])
        del rebuilt.chksum
        del rebuilt[TCP].chksum
        rebuilt = IP(bytes(rebuilt))
        if rebuilt.chksum == ip.chksum and rebuilt[TCP].chksum == ip[TCP].chksum:
            self.error(f"connection {conn.index}: a corrupted frame passed the peer's checksum test")

    def _missing(self, conn, seq, payload):
        if payload:
            conn.missing.append((seq, (seq + len(payload)) & MASK32))

    def _found(self, conn, seq, payload):
        if payload and (seq, (seq + len(payload)) & MASK32) in conn.missing:
            conn.missing.remove((seq, (seq + len(payload)) & MASK32))

    def _pass_reorder(self, conn, frame, cycle):
        """The last step on the way: a frame may wait for the next one of its connection and arrive behind it."""
        if conn.reordered is not None:
            held_frame = conn.reordered[1]
            conn.reordered = None
            self._deliver(conn, frame, cycle)
            self._found(conn, held_frame[1], held_frame[3])
            self._deliver(conn, held_frame, cycle)
            return
        if self.chance(self.impair_engine, "reorder"):
            self.note("engine frame reordered")
            self._missing(conn, frame[1], frame[3])
            conn.reordered = (cycle, frame)
            return
        self._deliver(conn, frame, cycle)

    def _release_held(self, conn, cycle):
        while conn.held and conn.held[0][0] <= cycle:
            _, frame = conn.held.pop(0)
            self._found(conn, frame[1], frame[3])
            self._pass_reorder(conn, frame, cycle)
        if conn.reordered is not None and cycle - conn.reordered[0] >= self.reorder_hold:
            _, frame = conn.reordered
            conn.reordered = None
            self._found(conn, frame[1], frame[3])
            self._deliver(conn, frame, cycle)

    def _deliver(self, conn, frame, cycle):
        """The peer's TCP receiver: in-order data only, and an ACK at once for every segment it rejects."""
        kind, seq, ack, payload, _ = frame
        if conn.retired:
            return
        end = (seq + len(payload)) & MASK32
        rejected = False
        if payload:
            start = diff(seq, conn.rcv_nxt)
            if start > 0:
                if not any(diff(conn.rcv_nxt, a) >= 0 and diff(b, conn.rcv_nxt) > 0 for a, b in conn.missing):
                    self.error(
                        f"connection {conn.index}: segment at {seq:#010x} arrived ahead of {conn.rcv_nxt:#010x} "
                        "though no earlier frame was lost or held"
                    )
                # The peer keeps no segment out of order, so this one is a hole until the engine resends it.
                self._missing(conn, seq, payload)
                rejected = True
            elif diff(end, conn.rcv_nxt) <= 0:
                rejected = True
            else:
                conn.accepted += payload[-start:] if start < 0 else payload
                conn.rcv_nxt = end
                conn.missing = [(a, b) for a, b in conn.missing if diff(b, conn.rcv_nxt) > 0]
                if conn.ack_due is None:
                    conn.ack_due = cycle + self.rng.randint(*self.ack_delay)
        else:
            window = diff(conn.edge, conn.rcv_nxt)
            start = diff(seq, conn.rcv_nxt)
            rejected = start != 0 if window <= 0 else not 0 <= start < window
        if rejected:
            conn.rejected += 1
            if self.answer_rejected and not conn.resetting:
                self.queue("app", self.ack_segment(conn), front=True)
        if conn.resetting:
            self._answer_challenge(conn, ack)
            return
        if self.ack_loss and self.rng.random() < self.ack_loss:
            # The payload arrives but the acknowledgement is taken as lost, so the peer retransmits old bytes.
            conn.acks_lost += 1
            return
        self._engine_ack(conn, ack, cycle, pure=not payload)

    def _check_frame(self, conn, packet, data):
        ip, tcp = packet[IP], packet[TCP]
        problems = []
        model = self.env.model
        expect = [
            ("destination MAC", packet.dst, mac_text(conn.mac)),
            ("source MAC", packet.src, mac_text(conn.engine_mac)),
            ("EtherType", packet.type, 0x0800),
            ("IP version", ip.version, 4),
            ("IHL", ip.ihl, 5),
            ("TOS", ip.tos, model.tos),
            ("identification", ip.id, 0),
            ("IP flags", int(ip.flags), 2),
            ("fragment offset", ip.frag, 0),
            ("TTL", ip.ttl, model.ttl),
            ("protocol", ip.proto, 6),
            ("source IP", ip.src, ip_text(conn.engine_ip)),
            ("frame length", len(data), 14 + ip.len),
            ("data offset", tcp.dataofs, 5),
            ("reserved", tcp.reserved, 0),
            ("urgent pointer", tcp.urgptr, 0),
            ("window", tcp.window, conn.engine_window),
            ("TCP flags", int(tcp.flags), 0x18 if ip.len > 40 else 0x10),
        ]
        for name, got, want in expect:
            if got != want:
                problems.append(f"{name} {got!r}, expected {want!r}")
        rebuilt = IP(bytes(ip)[: ip.len])
        del rebuilt.chksum
        del rebuilt[TCP].chksum
        rebuilt = IP(bytes(rebuilt))
        if rebuilt.chksum != ip.chksum:
            problems.append(f"IP checksum {ip.chksum:#06x}, expected {rebuilt.chksum:#06x}")
        if rebuilt[TCP].chksum != tcp.chksum:
            problems.append(f"TCP checksum {tcp.chksum:#06x}, expected {rebuilt[TCP].chksum:#06x}")
        if problems:
            self.error(f"connection {conn.index}: frame with {'; '.join(problems)}")

    def _engine_ack(self, conn, ack, cycle, pure):
        conn.acks_from_engine += 1
        # Both were checked on the wire; an older ACK here is a frame that was delayed or duplicated.
        if diff(ack, conn.snd_nxt) > 0 or diff(ack, conn.snd_una) < 0:
            return
        if ack == conn.snd_una:
            if conn.unacked() > 0 and pure:
                conn.dup_acks += 1
                if conn.dup_acks >= 3 and conn.resend_from is None:
                    conn.resend_from = ack
                    conn.dup_acks = 0
            return
        conn.snd_una = ack
        conn.dup_acks = 0
        conn.last_progress = cycle
        if conn.resend_from is not None and diff(conn.resend_from, ack) < 0:
            conn.resend_from = ack if conn.unacked() > 0 else None

    # FRAMES TO THE ENGINE

    def segment(self, conn, seq, payload=b"", flags=None, window=None, ack=None, ip_checksum=None,
                tcp_checksum=None, ip_options=False, fragment=False):
        if flags is None:
            flags = "PA" if payload else "A"
        ip = IP(src=ip_text(conn.ip), dst=ip_text(conn.engine_ip), flags="DF", id=self.rng.randrange(1 << 16))
        if fragment:
            ip.flags = "MF"
        if ip_options:
            ip.options = [IPOption(b"\x01\x01\x01\x00")]
        tcp = TCP(
            sport=conn.port,
            dport=conn.engine_port,
            seq=seq & MASK32,
            ack=(conn.rcv_nxt if ack is None else ack) & MASK32,
            flags=flags,
            window=conn.window if window is None else window,
        )
        frame = Ether(dst=mac_text(conn.engine_mac), src=mac_text(conn.mac)) / ip / tcp
        if payload:
            frame = frame / Raw(payload)
        if ip_checksum is not None:
            frame[IP].chksum = ip_checksum
        if tcp_checksum is not None:
            frame[TCP].chksum = tcp_checksum
        data = bytes(frame)
        if self.rng.random() < self.extra_padding and len(data) < 1500:
            data += bytes(self.rng.randrange(256) for _ in range(self.rng.randint(1, 14)))
        return padded(data)

    def data_segment(self, conn, size):
        """New bytes of the peer's stream in one segment."""
        payload = bytes(self.rng.randrange(256) for _ in range(size))
        if conn.unacked() == 0:
            conn.last_progress = self.env.cycle
        seq = conn.snd_nxt
        conn.stream += payload
        conn.snd_nxt = (conn.snd_nxt + size) & MASK32
        conn.ack_due = None
        return self.segment(conn, seq, payload, window=self.next_window(conn))

    def fin_segment(self, conn, payload=b""):
        """The peer's FIN after new bytes of its stream, if any; the FIN takes one sequence number."""
        if conn.unacked() == 0:
            conn.last_progress = self.env.cycle
        seq = conn.snd_nxt
        conn.stream += payload
        conn.snd_nxt = (conn.snd_nxt + len(payload) + 1) & MASK32
        conn.fin_sent = True
        conn.ack_due = None
        return self.segment(conn, seq, payload, flags="FPA" if payload else "FA", window=self.next_window(conn))

    def resend_segment(self, conn, start, size):
        """Bytes of the peer's stream that were sent before, from sequence number start."""
        offset = diff(start, conn.peer_start)
        payload = bytes(conn.stream[offset : offset + size])
        conn.ack_due = None
        return self.segment(conn, start, payload, window=self.next_window(conn))

    def ack_segment(self, conn, window=None):
        conn.ack_due = None
        return self.segment(conn, conn.snd_nxt, window=self.next_window(conn) if window is None else window)

    def keepalive(self, conn):
        return self.segment(conn, (conn.snd_nxt - 1) & MASK32, window=self.next_window(conn))

    def next_window(self, conn):
        """The window field to advertise; it may change but never moves the right edge back."""
        if conn.closed:
            # The application stopped reading, so the edge stays where it is and the window runs down to zero.
            room = max(0, diff(conn.edge, conn.rcv_nxt))
            conn.window = min(0xFFFF, -(-room >> conn.scale))
        elif self.window_changes and self.rng.random() < 0.3:
            # A changed window still holds a largest message, so only a closed window makes the engine probe.
            floor = -(-300 >> conn.scale)
            low = max(floor, -(-diff(conn.edge, conn.rcv_nxt) >> conn.scale))
            if low <= 0xFFFF:
                conn.window = self.rng.randint(low, min(0xFFFF, low + self.rng.choice([0, 64, 4096, 0xFFFF])))
        edge = (conn.rcv_nxt + (conn.window << conn.scale)) & MASK32
        if diff(edge, conn.edge) > 0:
            conn.edge = edge
        return conn.window

    def close_window(self, conn, hold=None):
        """Stop reading, so the window falls to zero; reopen after hold cycles, or when the test says."""
        conn.closed = True
        conn.reopen_cycle = None if hold is None else self.env.cycle + hold
        self.note("window closed")

    def reopen_window(self, conn, lose_update=False):
        """Read again and send a window update: an ACK of the same number with the window open again."""
        conn.closed = False
        conn.reopen_cycle = None
        room = max(0, diff(conn.edge, conn.rcv_nxt))
        conn.window = max(conn.open_window, min(0xFFFF, -(-room >> conn.scale)))
        update = self.ack_segment(conn)
        if lose_update:
            self.note("window update lost")
        else:
            self.queue("app", update, front=True)

    def reset_connection(self, conn):
        """Send a RST at the peer's next sequence number; a challenge ACK is answered with a RST at its ACK."""
        conn.resetting = True
        conn.ack_due = None
        conn.resend_from = None
        self.note("peer reset")
        self._send_reset(conn, conn.snd_nxt)

    def _send_reset(self, conn, seq):
        conn.resets_sent += 1
        self.queue("app", self.segment(conn, seq, flags="R", ack=0), front=True)

    def _answer_challenge(self, conn, ack):
        if conn.resets_sent < 4 and diff(ack, conn.peer_start) >= 0 and diff(conn.snd_nxt, ack) >= 0:
            self._send_reset(conn, ack)

    def retire(self, conn):
        """Forget a connection that the engine has closed: nothing more is sent to it or taken from it."""
        conn.retired = True
        conn.held.clear()
        conn.reordered = None
        conn.ack_due = None
        conn.resend_from = None
        ports = conn.port.to_bytes(2, "big") + conn.engine_port.to_bytes(2, "big")
        self.outbox = deque(item for item in self.outbox if item[1][34:38] != ports)
        if self.swapped is not None and self.swapped[0] is conn:
            self.swapped = None
        if self.conns.get(conn.index) is conn:
            del self.conns[conn.index]
        self.by_tuple.pop((conn.ip, conn.port, conn.engine_port), None)

    def arp_request(self, source_mac, source_ip, target_ip):
        frame = Ether(dst="ff:ff:ff:ff:ff:ff", src=mac_text(source_mac)) / ARP(
            op=1, hwsrc=mac_text(source_mac), psrc=ip_text(source_ip), pdst=ip_text(target_ip)
        )
        return padded(bytes(frame))

    def foreign_tcp(self, conn, size):
        """A TCP frame for the engine's addresses but a port no connection uses."""
        frame = Ether(dst=mac_text(conn.engine_mac), src=mac_text(conn.mac)) / IP(
            src=ip_text(conn.ip), dst=ip_text(conn.engine_ip)
        ) / TCP(sport=conn.port, dport=1, flags="S", seq=self.rng.randrange(1 << 32)) / Raw(bytes(size))
        return padded(bytes(frame))

    # TRAFFIC TO THE ENGINE

    def queue(self, kind, frame, fcs_bad=False, front=False):
        item = (kind, bytes(frame), fcs_bad)
        if front:
            self.outbox.appendleft(item)
        else:
            self.outbox.append(item)

    def idle(self):
        if self.outbox or self.swapped is not None or not self.env.mac_rx_src.idle():
            return False
        return all(
            c.ack_due is None and c.resend_from is None and c.unacked() == 0 and not c.held and c.reordered is None
            and c.rcv_nxt == c.sent_high
            for c in self.conns.values()
            if not c.resetting
        )

    def describe_waits(self):
        waits = [f"{len(self.outbox)} frames queued"] if self.outbox else []
        for c in self.conns.values():
            if c.ack_due is not None or c.resend_from is not None or c.unacked():
                waits.append(f"connection {c.index}: {c.unacked()} bytes unacknowledged, ack due {c.ack_due}")
            if c.rcv_nxt != c.sent_high:
                waits.append(f"connection {c.index}: {diff(c.sent_high, c.rcv_nxt)} bytes sent by the engine not accepted")
            if c.held or c.reordered is not None:
                waits.append(f"connection {c.index}: {len(c.held) + (c.reordered is not None)} engine frames held")
            if c.closed:
                waits.append(f"connection {c.index}: window closed")
        return waits

    def calm(self):
        """End every impairment: the engine's frames pass straight through and closed windows open again."""
        self.impair = {}
        self.impair_engine = {}
        self.close_rate = 0.0
        self.update_loss = 0.0
        self.ack_loss = 0.0
        if self.swapped is not None:
            self.queue("app", self.swapped[1])
            self.swapped = None
        for conn in self.conns.values():
            if conn.closed:
                self.reopen_window(conn)

    def room(self, kind, frame, cycle):
        """True when the frame's FIFO surely has room for a largest frame when its first beat arrives."""
        model = self.env.model
        if kind == "app":
            used, count = model.fifo_use_high("app", cycle)
            return 256 - used >= 95 + self.margin and count <= 30
        if kind == "host":
            used, _ = model.fifo_use_high("host", cycle)
            return 128 - used >= 95 + (self.margin if len(frame) > 200 else 0)
        return True

    def new_data(self, cycle):
        live = [c for c in self.conns.values() if not c.resetting and not c.hold_data]
        if not live:
            return
        conn = self.rng.choice(live)
        size = self.rng.randint(*self.sizes)
        roll = self.rng.random
        impair = self.impair
        sent = diff(conn.snd_nxt, conn.peer_start)
        if roll() < impair.get("overlap", 0) and sent > 0:
            # New bytes behind some the engine already has, so it trims the segment.
            back = self.rng.randint(1, min(sent, 200, MSS - 1))
            size = min(size, MSS - back)
            start = (conn.snd_nxt - back) & MASK32
            self.data_segment(conn, size)
            self.queue("app", self.resend_segment(conn, start, back + size))
            self.note("peer segment overlapping old bytes")
            return
        frame = self.data_segment(conn, size)
        if roll() < impair.get("loss", 0):
            # The next segment of the connection follows at once, so the engine sees it out of order.
            self.note("peer segment lost")
            self.queue("app", self.data_segment(conn, self.rng.randint(*self.sizes)))
            return
        if roll() < impair.get("corrupt", 0):
            broken = bytearray(frame)
            where = 54 + self.rng.randrange(size) if self.rng.random() < 0.7 else 22
            broken[where] ^= 0x5A
            self.queue("app", broken)
            self.note("peer segment corrupted")
        if roll() < impair.get("fcs", 0):
            self.queue("app", frame, fcs_bad=True)
            self.note("peer segment with bad FCS")
        if roll() < impair.get("reorder", 0) and self.outbox and self.outbox[-1][0] == "app":
            last = self.outbox.pop()
            self.note("peer segment reordered")
            self.queue("app", frame)
            self.outbox.append(last)
        elif self.swapped is None and self.chance(impair, "swap"):
            self.note("peer segment swapped with the next")
            self.swapped = (conn, frame)
        else:
            self.queue("app", frame)
            if self.swapped is not None and self.swapped[0] is conn:
                self.queue("app", self.swapped[1])
                self.swapped = None
        if roll() < impair.get("duplicate", 0):
            self.queue("app", frame)
            self.note("peer segment duplicated")
        if roll() < impair.get("old", 0) and diff(conn.snd_una, conn.peer_start) > 0:
            done = diff(conn.snd_una, conn.peer_start)
            start = self.rng.randrange(done)
            size = self.rng.randint(1, min(MSS, diff(conn.snd_nxt, conn.peer_start) - start))
            self.queue("app", self.resend_segment(conn, (conn.peer_start + start) & MASK32, size))
        if roll() < impair.get("keepalive", 0):
            self.queue("app", self.keepalive(conn))

    def host_traffic(self):
        conn = self.rng.choice(list(self.conns.values()))
        roll = self.rng.random()
        if roll < 0.5:
            frame = self.arp_request(conn.mac, conn.ip, conn.engine_ip)
        elif roll < 0.7:
            frame = self.foreign_tcp(conn, self.rng.randint(0, 200))
        elif roll < 0.85:
            frame = self.segment(conn, conn.snd_nxt, bytes(8), ip_options=True)
        else:
            frame = self.segment(conn, conn.snd_nxt, bytes(8), fragment=True)
        self.queue("host", frame)

    async def run(self):
        clock = self.env.dut.i_clk
        source = self.env.mac_rx_src
        while True:
            await RisingEdge(clock)
            cycle = self.env.cycle + 1
            if self.env.in_reset:
                self.outbox.clear()
                continue
            for conn in list(self.conns.values()):
                self._release_held(conn, cycle)
                if conn.resetting:
                    continue
                if conn.closed and conn.reopen_cycle is not None and cycle >= conn.reopen_cycle:
                    self.reopen_window(conn, lose_update=self.update_loss > 0 and self.rng.random() < self.update_loss)
                elif not conn.closed and self.close_rate and self.rng.random() < self.close_rate:
                    self.close_window(conn, self.rng.randint(*self.close_hold))
                if conn.ack_due is not None and cycle >= conn.ack_due:
                    ack = self.ack_segment(conn)
                    if self.chance(self.impair, "ack_lost"):
                        self.note("peer ack lost")
                    else:
                        self.queue("app", ack, front=True)
                # A FIN is never resent, so its sequence number alone does not count as unacknowledged.
                waiting = conn.unacked() - int(conn.fin_sent)
                if conn.resend_from is None and waiting > 0 and cycle - conn.last_progress > self.retransmit_timeout:
                    conn.resend_from = conn.snd_una
                    conn.last_progress = cycle
                if conn.resend_from is not None:
                    start = conn.resend_from
                    while diff(conn.snd_nxt, start) > 0:
                        size = min(diff(conn.snd_nxt, start), self.rng.randint(*self.sizes))
                        self.queue("app", self.resend_segment(conn, start, size))
                        start = (start + size) & MASK32
                    conn.resend_from = None
                    conn.last_progress = cycle
            if self.sending and len(self.outbox) < 4 and self.conns and self.rng.random() < self.data_rate:
                self.new_data(cycle)
            if self.host_rate and len(self.outbox) < 6 and self.conns and self.rng.random() < self.host_rate:
                self.host_traffic()
            if not self.outbox or cycle < self.next_send:
                continue
            if not self.back_to_back and not source.idle():
                continue
            if self.back_to_back and source.count() > 1:
                continue
            kind, frame, fcs_bad = self.outbox[0]
            if not self.back_to_back and not self.room(kind, frame, cycle):
                continue
            self.outbox.popleft()
            self.env.receive(frame, fcs_bad)
            self.sent_frames += 1
            gap = 0 if self.back_to_back else self.rng.randint(*self.gap)
            self.next_send = cycle + (0 if self.back_to_back else -(-len(frame) // 16)) + gap

    # END OF TEST

    def check_streams(self, model, app_bytes):
        """The peer accepted each connection's passed messages once and in order, and the app stream got the peer's bytes."""
        for c, conn in self.conns.items():
            expected = model.expected_stream(c)
            if bytes(conn.accepted) != expected:
                self.error(
                    f"connection {c}: peer accepted {len(conn.accepted)} bytes, the good frames of passed messages "
                    f"make {len(expected)} bytes, or the bytes differ"
                )
            delivered = bytes(app_bytes.get(c, b""))
            sent = diff(model.conns[c].rcv_nxt, conn.peer_start)
            if delivered != bytes(conn.stream[:sent]):
                self.error(
                    f"connection {c}: app stream carried {len(delivered)} bytes, the peer's first {sent} bytes differ"
                )


def _ip_value(text):
    parts = [int(p) for p in text.split(".")]
    return parts[0] << 24 | parts[1] << 16 | parts[2] << 8 | parts[3]
