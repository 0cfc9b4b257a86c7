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
        seq, ack = tcp.seq, tcp.ack
        if payload:
            end = (seq + len(payload)) & MASK32
            if seq != conn.rcv_nxt:
                self.error(
                    f"connection {conn.index}: segment at {seq:#010x} of {len(payload)} bytes, expected {conn.rcv_nxt:#010x}"
                )
            else:
                if diff(end, conn.edge) > 0:
                    self.error(f"connection {conn.index}: segment ends at {end:#010x} beyond the window edge {conn.edge:#010x}")
                conn.accepted += payload
                conn.rcv_nxt = end
                if conn.ack_due is None:
                    conn.ack_due = cycle + self.rng.randint(*self.ack_delay)
        elif seq != conn.rcv_nxt:
            self.error(f"connection {conn.index}: pure ACK carries seq {seq:#010x}, expected {conn.rcv_nxt:#010x}")
        if self.ack_loss and self.rng.random() < self.ack_loss:
            # The payload arrives but the acknowledgement is taken as lost, so the peer retransmits old bytes.
            conn.acks_lost += 1
            return conn
        self._engine_ack(conn, ack, cycle, pure=not payload)
        return conn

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
        if diff(ack, conn.snd_nxt) > 0:
            self.error(f"connection {conn.index}: engine acknowledges {ack:#010x} beyond the peer's {conn.snd_nxt:#010x}")
            return
        if diff(ack, conn.snd_una) < 0:
            self.error(f"connection {conn.index}: engine ack {ack:#010x} went back from {conn.snd_una:#010x}")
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
        if self.window_changes and self.rng.random() < 0.3:
            # Zero-window probes are not in this version, so the window always holds a largest message.
            floor = -(-300 >> conn.scale)
            low = max(floor, -(-diff(conn.edge, conn.rcv_nxt) >> conn.scale))
            if low <= 0xFFFF:
                conn.window = self.rng.randint(low, min(0xFFFF, low + self.rng.choice([0, 64, 4096, 0xFFFF])))
        edge = (conn.rcv_nxt + (conn.window << conn.scale)) & MASK32
        if diff(edge, conn.edge) > 0:
            conn.edge = edge
        return conn.window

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
        if self.outbox or not self.env.mac_rx_src.idle():
            return False
        return all(c.ack_due is None and c.resend_from is None and c.unacked() == 0 for c in self.conns.values())

    def describe_waits(self):
        waits = [f"{len(self.outbox)} frames queued"] if self.outbox else []
        for c in self.conns.values():
            if c.ack_due is not None or c.resend_from is not None or c.unacked():
                waits.append(f"connection {c.index}: {c.unacked()} bytes unacknowledged, ack due {c.ack_due}")
        return waits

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
        conn = self.rng.choice(list(self.conns.values()))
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
            return
        frame = self.data_segment(conn, size)
        if roll() < impair.get("loss", 0):
            # The next segment of the connection follows at once, so the engine sees it out of order.
            self.queue("app", self.data_segment(conn, self.rng.randint(*self.sizes)))
            return
        if roll() < impair.get("corrupt", 0):
            broken = bytearray(frame)
            where = 54 + self.rng.randrange(size) if self.rng.random() < 0.7 else 22
            broken[where] ^= 0x5A
            self.queue("app", broken)
        if roll() < impair.get("fcs", 0):
            self.queue("app", frame, fcs_bad=True)
        if roll() < impair.get("reorder", 0) and self.outbox and self.outbox[-1][0] == "app":
            last = self.outbox.pop()
            self.queue("app", frame)
            self.outbox.append(last)
        else:
            self.queue("app", frame)
        if roll() < impair.get("duplicate", 0):
            self.queue("app", frame)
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
            for conn in self.conns.values():
                if conn.ack_due is not None and cycle >= conn.ack_due:
                    self.queue("app", self.ack_segment(conn), front=True)
                if conn.resend_from is None and conn.unacked() > 0 and cycle - conn.last_progress > self.retransmit_timeout:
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
