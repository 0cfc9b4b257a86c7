from dataclasses import dataclass, field

from scapy.layers.inet import ICMP, IP, TCP, UDP, IPOption_NOP
from scapy.layers.l2 import ARP, Ether
from scapy.packet import Raw

# SIZES FROM THE INTERFACE SPECIFICATION
BEAT_BYTES = 16
APP_FIFO_WORDS = 256
APP_FIFO_SEGMENTS = 32
HOST_FIFO_WORDS = 128
MAX_FRAME_BYTES = 1514
FRAME_WORDS = (MAX_FRAME_BYTES + BEAT_BYTES - 1) // BEAT_BYTES
MAX_PAYLOAD = MAX_FRAME_BYTES - 54
MIN_FRAME_BYTES = 60
CONN_W = 5
PAYLOAD_LENGTH_W = 11
# Host receive tuser bits on the last beat of a frame
HOST_USER_BAD_FCS = 1 << 0
HOST_USER_CUT = 1 << 1


class Layout:
    """Bit layout of a packed struct, fields listed from the most significant."""

    def __init__(self, *fields):
        self.width = sum(width for _, width in fields)
        self.fields = []
        low = self.width
        for name, width in fields:
            low -= width
            self.fields.append((name, low, width))

    def pack(self, values):
        word = 0
        for name, low, width in self.fields:
            word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << low
        return word

    def unpack(self, word):
        return {name: (word >> low) & ((1 << width) - 1) for name, low, width in self.fields}


SUMMARY = Layout(
    ("conn", CONN_W),
    ("seq", 32),
    ("ack", 32),
    ("window", 16),
    ("flags", 8),
    ("payload_length", PAYLOAD_LENGTH_W),
    ("checksum_ok", 1),
    ("fcs_ok", 1),
    ("stored", 1),
    ("stale", 1),
)
DECISION = Layout(("deliver", 1), ("conn", CONN_W), ("skip", PAYLOAD_LENGTH_W), ("bytes", PAYLOAD_LENGTH_W))
CONN_SETUP = Layout(
    ("remote_mac", 48), ("remote_ip", 32), ("local_port", 16), ("remote_port", 16), ("rcv_window", 16)
)
EVENTS = Layout(
    ("frame", 1),
    ("app_segment", 1),
    ("host_frame", 1),
    ("drop_app_room", 1),
    ("drop_host_room", 1),
    ("bad_checksum", 1),
    ("bad_fcs", 1),
    ("truncated", 1),
    ("oversize", 1),
)
EVENT_NAMES = [name for name, _, _ in EVENTS.fields]


# CHECKSUMS, RFC 1071
def ones_sum(data):
    if len(data) % 2:
        data = data + b"\0"
    total = 0
    for index in range(0, len(data), 2):
        total += (data[index] << 8) | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def words_of(length):
    return (length + BEAT_BYTES - 1) // BEAT_BYTES


def ip_text(value):
    return ".".join(str((value >> shift) & 0xFF) for shift in (24, 16, 8, 0))


def mac_text(value):
    return ":".join(f"{(value >> shift) & 0xFF:02x}" for shift in range(40, -8, -8))


def stream_byte(conn, position):
    """Byte at a sequence position of a connection's byte stream, the same on every retransmission."""
    position &= 0xFFFFFFFF
    return ((position * 2654435761) >> 11 ^ (conn * 0x9E) ^ (position >> 7)) & 0xFF


@dataclass
class Connection:
    index: int
    remote_ip: int
    remote_port: int
    local_port: int
    remote_mac: int
    open: bool = True

    def setup_word(self):
        return CONN_SETUP.pack(
            dict(
                remote_mac=self.remote_mac,
                remote_ip=self.remote_ip,
                local_port=self.local_port,
                remote_port=self.remote_port,
                rcv_window=0xFFFF,
            )
        )


@dataclass
class Frame:
    data: bytes
    bad_fcs: bool = False
    kind: str = ""
    serial: int = 0
    # Filled by the model
    app_conn: int = None
    summary: dict = None
    payload: bytes = b""
    # Filled by the bench
    last_cycle: int = None
    stored: bool = None
    room: list = None
    decision: dict = None


@dataclass
class Config:
    local_mac: int
    local_ip: int
    connections: list = field(default_factory=list)

    def setup_vector(self):
        vector = 0
        for conn in self.connections:
            vector |= conn.setup_word() << (CONN_SETUP.width * conn.index)
        return vector

    def open_vector(self):
        return sum(1 << conn.index for conn in self.connections if conn.open)


def make_config(rng, connections):
    """Connections that share remote addresses and ports in pairs, so every field of the four-tuple matters."""
    local_mac = 0x02_00_5E_10_00_01 ^ rng.getrandbits(24)
    local_ip = (10 << 24) | rng.getrandbits(24)
    remote_ips = [(172 << 24) | (16 << 16) | rng.getrandbits(16) for _ in range(max(2, connections // 3))]
    conns = []
    for index in range(connections):
        conns.append(
            Connection(
                index=index,
                remote_ip=remote_ips[index % len(remote_ips)],
                remote_port=20000 + (index // 2),
                local_port=40000 + (index % 3),
                remote_mac=0x02_AA_00_00_00_00 | index,
                open=(index % 5) != 3,
            )
        )
    # Distinct four-tuples across every connection
    seen = set()
    for conn in conns:
        while (conn.remote_ip, conn.remote_port, conn.local_port) in seen:
            conn.local_port += 7
        seen.add((conn.remote_ip, conn.remote_port, conn.local_port))
    return Config(local_mac=local_mac, local_ip=local_ip, connections=conns)


# CLASSIFICATION FROM THE SPECIFICATION
def classify(config, data):
    """Connection index of a segment, or None for the host stream.

    A total length above the frame is not known when the frame is classified: the frame is taken as a
    segment and reported with a bad checksum, as the receive notes of the bench state. A frame of fewer
    than three beats goes to the host stream; the first three beats of a longer one decide, bytes past its
    end taken as zero.
    """
    if len(data) <= 2 * BEAT_BYTES:
        return None
    data = classified_bytes(data)
    if int.from_bytes(data[0:6], "big") != config.local_mac or data[12:14] != b"\x08\x00":
        return None
    if data[14] != 0x45 or data[23] != 6:
        return None
    total_length = int.from_bytes(data[16:18], "big")
    if total_length < 40 or total_length > MAX_FRAME_BYTES - 14:
        return None
    if int.from_bytes(data[20:22], "big") & 0x3FFF:
        return None
    if int.from_bytes(data[30:34], "big") != config.local_ip:
        return None
    if data[46] >> 4 != 5:
        return None
    source_ip = int.from_bytes(data[26:30], "big")
    source_port = int.from_bytes(data[34:36], "big")
    dest_port = int.from_bytes(data[36:38], "big")
    for conn in config.connections:
        if conn.open and (conn.remote_ip, conn.remote_port, conn.local_port) == (source_ip, source_port, dest_port):
            return conn.index
    return None


def classified_bytes(data):
    """The first three beats of a frame, zero past its end."""
    return data[: 3 * BEAT_BYTES].ljust(3 * BEAT_BYTES, b"\0")


def truncated(data):
    """A segment whose frame ends before its IP total length."""
    return 14 + int.from_bytes(data[16:18], "big") > len(data)


def oversize(data):
    """A frame longer than the largest frame's beat count, whatever it carries."""
    return len(data) > FRAME_WORDS * BEAT_BYTES


def checksum_ok(data):
    """A truncated or oversize segment is discarded as if its checksum were wrong."""
    total_length = int.from_bytes(data[16:18], "big")
    if truncated(data) or oversize(data):
        return False
    if ones_sum(data[14:34]) != 0xFFFF:
        return False
    pseudo = data[26:34] + b"\x00\x06" + (total_length - 20).to_bytes(2, "big")
    return ones_sum(pseudo + data[34 : 14 + total_length]) == 0xFFFF


def expected_summary(config, frame):
    data = frame.data
    total_length = int.from_bytes(data[16:18], "big")
    payload_length = total_length - 40
    frame.payload = data[54 : 14 + total_length]
    return dict(
        conn=frame.app_conn,
        seq=int.from_bytes(data[38:42], "big"),
        ack=int.from_bytes(data[42:46], "big"),
        # A frame cut inside a field leaves it unspecified
        window=int.from_bytes(data[48:50], "big") if len(data) >= 50 else None,
        flags=data[47] if len(data) >= 48 else None,
        payload_length=payload_length,
        checksum_ok=int(checksum_ok(data)),
        fcs_ok=int(not frame.bad_fcs),
    )


def short_segment(frame):
    """A segment of three beats ends at its TCP header: it stores nothing and needs no room."""
    return frame.app_conn is not None and len(frame.data) <= 3 * BEAT_BYTES


def expected_host_bytes(data):
    """A host frame is forwarded whole, cut after the largest frame's beat count."""
    return data[: FRAME_WORDS * BEAT_BYTES]


def expected_host_user(frame):
    """tuser of a host frame's last beat. A cut frame carries the cut mark alone, because its FCS mark
    comes after its last host beat."""
    if oversize(frame.data):
        return HOST_USER_CUT
    return HOST_USER_BAD_FCS if frame.bad_fcs else 0


# FRAME BUILDING WITH SCAPY
class FrameMaker:
    def __init__(self, rng, config):
        self.rng = rng
        self.config = config
        self.serial = 0

    def _ether(self, dst=None):
        config = self.config
        return Ether(dst=mac_text(config.local_mac if dst is None else dst), src="02:aa:00:00:00:99")

    def _finish(self, packet, kind, bad_fcs=False, pad=True):
        data = bytes(packet)
        if pad and len(data) < MIN_FRAME_BYTES:
            data += bytes(self.rng.getrandbits(8) for _ in range(MIN_FRAME_BYTES - len(data)))
        self.serial += 1
        return Frame(data=data, bad_fcs=bad_fcs, kind=kind, serial=self.serial)

    def payload_length(self, limit=MAX_PAYLOAD):
        rng = self.rng
        choice = rng.random()
        if choice < 0.12:
            length = 0
        elif choice < 0.35:
            length = rng.randint(1, 16)
        elif choice < 0.7:
            length = rng.randint(17, 256)
        elif choice < 0.9:
            length = rng.randint(257, MAX_PAYLOAD)
        else:
            length = rng.choice([MAX_PAYLOAD, MAX_PAYLOAD - 1, 1, 2, 10, 11, 15, 16, 17, 26, 27, 32, 33])
        return min(length, limit)

    def segment(self, conn, seq, payload, ack=None, flags="A", window=None, kind="app", bad_fcs=False,
                ip_fields=None, tcp_fields=None, dst_ip=None, src_ip=None, sport=None, dport=None,
                extra_pad=0):
        rng = self.rng
        config = self.config
        ip_args = dict(
            src=ip_text(conn.remote_ip if src_ip is None else src_ip),
            dst=ip_text(config.local_ip if dst_ip is None else dst_ip),
            id=rng.getrandbits(16),
            ttl=rng.randint(1, 255),
            tos=rng.getrandbits(8),
            flags=rng.choice(["DF", 0]),
        )
        ip_args.update(ip_fields or {})
        tcp_args = dict(
            sport=conn.remote_port if sport is None else sport,
            dport=conn.local_port if dport is None else dport,
            seq=seq & 0xFFFFFFFF,
            ack=rng.getrandbits(32) if ack is None else ack,
            flags=flags,
            window=rng.getrandbits(16) if window is None else window,
        )
        tcp_args.update(tcp_fields or {})
        packet = self._ether() / IP(**ip_args) / TCP(**tcp_args)
        if payload:
            packet = packet / Raw(load=payload)
        frame = self._finish(packet, kind, bad_fcs)
        if extra_pad:
            frame.data += bytes(rng.getrandbits(8) for _ in range(extra_pad))
        return frame

    def corrupt(self, frame, offset):
        data = bytearray(frame.data)
        data[offset] ^= 1 << self.rng.randrange(8)
        frame.data = bytes(data)
        return frame

    def truncate(self, frame, keep):
        frame.data = frame.data[:keep]
        return frame

    def arp(self):
        packet = Ether(dst="ff:ff:ff:ff:ff:ff", src="02:aa:00:00:00:99") / ARP(
            op=1, psrc="172.16.0.9", pdst=ip_text(self.config.local_ip)
        )
        return self._finish(packet, "arp")

    def ipv6_like(self, length):
        packet = self._ether() / Raw(load=bytes(self.rng.getrandbits(8) for _ in range(length)))
        packet.type = 0x86DD
        return self._finish(packet, "ipv6")

    def icmp(self):
        packet = self._ether() / IP(src="172.16.0.9", dst=ip_text(self.config.local_ip)) / ICMP() / Raw(
            load=bytes(self.rng.randint(0, 255) for _ in range(self.rng.randint(0, 200)))
        )
        return self._finish(packet, "icmp")

    def udp(self, conn):
        packet = (
            self._ether()
            / IP(src=ip_text(conn.remote_ip), dst=ip_text(self.config.local_ip))
            / UDP(sport=conn.remote_port, dport=conn.local_port)
            / Raw(load=bytes(self.rng.getrandbits(8) for _ in range(self.rng.randint(0, 300))))
        )
        return self._finish(packet, "udp")

    def short(self):
        """A runt of one to three beats, which the MAC would normally filter."""
        length = self.rng.randint(1, 3 * BEAT_BYTES)
        data = bytes(self.rng.getrandbits(8) for _ in range(length))
        self.serial += 1
        return Frame(data=data, kind="short", serial=self.serial)

    def oversize(self):
        length = self.rng.randint(FRAME_WORDS * BEAT_BYTES + 1, FRAME_WORDS * BEAT_BYTES + 64)
        data = bytes(self.rng.getrandbits(8) for _ in range(length))
        self.serial += 1
        return Frame(data=data, kind="oversize", serial=self.serial)


# PEER SIDE TRAFFIC
class Peer:
    """Sequence positions of one connection's byte stream as the peer sends them."""

    def __init__(self, conn, start):
        self.conn = conn
        self.next = start

    def payload(self, seq, length):
        return bytes(stream_byte(self.conn.index, seq + offset) for offset in range(length))


def random_frame(rng, maker, peers, config, weights=None):
    """One frame of a random kind, with its expected classification filled in."""
    kinds = {
        "app": 60,
        "overlap": 6,
        "old": 3,
        "future": 3,
        "bad_tcp": 3,
        "bad_ip": 2,
        "bad_fcs": 3,
        "truncated": 2,
        "padded": 3,
        "wrong_port": 2,
        "wrong_ip": 2,
        "closed": 2,
        "other_mac": 1,
        "other_dst_ip": 1,
        "ip_options": 1,
        "fragment": 2,
        "tcp_options": 2,
        "udp": 1,
        "arp": 2,
        "icmp": 1,
        "ipv6": 1,
        "short": 1,
        "oversize": 1,
        "oversize_segment": 1,
    }
    if weights:
        kinds.update(weights)
    names = [name for name, weight in kinds.items() if weight]
    kind = rng.choices(names, weights=[kinds[name] for name in names])[0]
    frame = _frame_of_kind(rng, maker, peers, config, kind)
    # The FCS mark also meets bad checksums and host frames
    if kind not in ("app", "overlap", "padded") and rng.random() < 0.15:
        frame.bad_fcs = True
    return frame


def _frame_of_kind(rng, maker, peers, config, kind):
    open_peers = [peer for peer in peers if peer.conn.open]
    closed_peers = [peer for peer in peers if not peer.conn.open]
    peer = rng.choice(open_peers)
    conn = peer.conn

    def data_segment(seq, length, advance, **args):
        frame = maker.segment(conn, seq, peer.payload(seq, length), **args)
        if advance:
            peer.next = (seq + length) & 0xFFFFFFFF
        return frame

    if kind in ("app", "bad_tcp", "bad_ip", "bad_fcs", "truncated", "padded"):
        length = maker.payload_length(24 if kind == "padded" else MAX_PAYLOAD)
        good = kind in ("app", "padded")
        pad = rng.randint(1, 40) if kind == "padded" else 0
        flags = rng.choice(["A", "PA", "PA", "FA"]) if length else "A"
        frame = data_segment(peer.next, length, good, flags=flags, kind=kind, bad_fcs=kind == "bad_fcs",
                             extra_pad=pad)
        if kind == "bad_tcp":
            maker.corrupt(frame, rng.randrange(34, len(frame.data) if length else 54))
        elif kind == "bad_ip":
            maker.corrupt(frame, rng.choice([24, 25, 18, 19, 22]))
        elif kind == "truncated":
            total = int.from_bytes(frame.data[16:18], "big")
            if 14 + total <= 3 * BEAT_BYTES + 1:
                frame = data_segment(peer.next, rng.randint(20, 300), False, kind=kind)
                total = int.from_bytes(frame.data[16:18], "big")
            maker.truncate(frame, rng.randint(3 * BEAT_BYTES + 1, 14 + total - 1))
        return frame
    if kind == "oversize_segment":
        # A good segment padded past the largest frame: 1,521 bytes at least
        length = maker.payload_length()
        frame = data_segment(peer.next, length, False, flags="PA", kind=kind)
        frame.data += bytes(rng.getrandbits(8) for _ in range(oversize_pad(rng, len(frame.data))))
        return frame
    if kind == "overlap":
        back = rng.randint(1, 200)
        length = rng.randint(back + 1, min(MAX_PAYLOAD, back + 400))
        return data_segment((peer.next - back) & 0xFFFFFFFF, length, True, flags="PA", kind=kind)
    if kind == "old":
        length = rng.randint(1, 100)
        back = length + rng.randint(0, 500)
        return data_segment((peer.next - back) & 0xFFFFFFFF, length, False, flags="PA", kind=kind)
    if kind == "future":
        return data_segment((peer.next + rng.randint(1, 3000)) & 0xFFFFFFFF, rng.randint(1, 500), False,
                            flags="PA", kind=kind)
    if kind == "wrong_port":
        frame = maker.segment(conn, peer.next, b"x" * rng.randint(0, 100), kind=kind,
                              sport=conn.remote_port + 1000 if rng.random() < 0.5 else None,
                              dport=conn.local_port + 1000 if rng.random() < 0.5 else conn.local_port ^ 1)
        return frame
    if kind == "wrong_ip":
        return maker.segment(conn, peer.next, b"y" * rng.randint(0, 100), kind=kind, src_ip=conn.remote_ip ^ 0x100)
    if kind == "closed" and closed_peers:
        closed = rng.choice(closed_peers)
        return maker.segment(closed.conn, closed.next, b"z" * rng.randint(0, 100), kind=kind)
    if kind == "other_mac":
        frame = maker.segment(conn, peer.next, b"m" * rng.randint(0, 50), kind=kind)
        data = bytearray(frame.data)
        data[rng.randrange(6)] ^= 0x10
        frame.data = bytes(data)
        return frame
    if kind == "other_dst_ip":
        return maker.segment(conn, peer.next, b"d" * rng.randint(0, 50), kind=kind,
                             dst_ip=config.local_ip ^ (1 << rng.randrange(32)))
    if kind == "ip_options":
        return maker.segment(conn, peer.next, peer.payload(peer.next, rng.randint(0, 100)), kind=kind,
                             ip_fields=dict(options=[IPOption_NOP()] * rng.choice([4, 8, 40])))
    if kind == "fragment":
        fields = rng.choice([dict(flags="MF"), dict(frag=rng.randint(1, 8191)), dict(flags="MF", frag=3)])
        return maker.segment(conn, peer.next, peer.payload(peer.next, rng.randint(0, 200)), kind=kind,
                             ip_fields=fields)
    if kind == "tcp_options":
        options = rng.choice([[("MSS", 1460)], [("NOP", None)] * 4, [("Timestamp", (1, 2)), ("NOP", None),
                                                                        ("NOP", None)]])
        return maker.segment(conn, peer.next, peer.payload(peer.next, rng.randint(0, 200)), kind=kind,
                             tcp_fields=dict(options=options))
    if kind == "udp":
        return maker.udp(conn)
    if kind == "arp":
        return maker.arp()
    if kind == "icmp":
        return maker.icmp()
    if kind == "ipv6":
        return maker.ipv6_like(rng.randint(40, 600))
    if kind == "short":
        return maker.short()
    if kind == "oversize":
        return maker.oversize()
    return maker.arp()


def oversize_pad(rng, length, beats=None):
    """Padding that takes a frame of length bytes past the largest frame, to a chosen beat count."""
    limit = FRAME_WORDS * BEAT_BYTES
    if beats is None:
        beats = rng.choice([FRAME_WORDS + 1, FRAME_WORDS + 1, FRAME_WORDS + 2, FRAME_WORDS + 5])
    target = rng.randint(max(limit + 1, (beats - 1) * BEAT_BYTES + 1), beats * BEAT_BYTES)
    return max(0, target - length)


def annotate(config, frame):
    """Expected classification and summary of a frame, from the specification."""
    frame.app_conn = classify(config, frame.data)
    if frame.app_conn is not None:
        frame.summary = expected_summary(config, frame)
    return frame


# CONNECTION DECISIONS
class ReceiveModel:
    """The delivery rule of a connection reduced to rcv_nxt, as prg_oe_conn decides it."""

    def __init__(self, starts, rng=None, tail_cut=0.0):
        self.rcv_nxt = dict(starts)
        self.rng = rng
        self.tail_cut = tail_cut

    def decide(self, summary):
        conn = summary["conn"]
        length = summary["payload_length"]
        decision = dict(deliver=0, conn=conn, skip=0, bytes=0)
        if not (summary["checksum_ok"] and summary["fcs_ok"]) or length == 0:
            return decision
        rcv_nxt = self.rcv_nxt[conn]
        offset = (rcv_nxt - summary["seq"]) & 0xFFFFFFFF
        if offset < length:
            decision.update(deliver=1, skip=offset, bytes=length - offset)
            self.rcv_nxt[conn] = (summary["seq"] + length) & 0xFFFFFFFF
            # A shorter range than the segment holds exercises the tail drop of the output
            if self.rng is not None and self.rng.random() < self.tail_cut and decision["bytes"] > 1:
                decision["bytes"] = self.rng.randint(1, decision["bytes"] - 1)
                self.rcv_nxt[conn] = (summary["seq"] + offset + decision["bytes"]) & 0xFFFFFFFF
        return decision


# FIFO ROOM
class RoomModel:
    """Words and segments held in a FIFO whose output is stalled.

    A frame takes its room at its first beat. Where the outcome depends on words that the output side has
    already taken ahead of the stalled stream (at most slack words), or on an earlier frame whose outcome
    was open, the outcome is open and the design's answer is taken.
    """

    def __init__(self, words, segments=None, slack=0):
        self.words = words
        self.segments = segments
        self.slack = slack
        self.entries = []  # [words, certain]

    def clear(self):
        self.entries.clear()

    def outcome(self):
        certain = [entry[0] for entry in self.entries if entry[1]]
        maybe = [entry[0] for entry in self.entries if not entry[1]]
        high = sum(certain) + sum(maybe)
        low = max(0, sum(certain) - self.slack)
        if self.segments is not None:
            if len(certain) >= self.segments:
                return False
            if len(certain) + len(maybe) >= self.segments:
                return None
        if self.words - high >= FRAME_WORDS:
            return True
        if self.words - low < FRAME_WORDS:
            return False
        return None

    def take(self, words, outcome):
        """Entry for a frame predicted to be stored (certain) or open; None when it is dropped."""
        if outcome is False:
            return None
        entry = [words, outcome is True]
        self.entries.append(entry)
        return entry

    def resolve(self, entry, stored):
        if entry is None or entry[1]:
            return
        if stored:
            entry[1] = True
        else:
            self.entries.remove(entry)
