import struct
from dataclasses import dataclass, field

# FRAME KINDS AND VERDICT STATES
FRAME_MESSAGE = 0
FRAME_ACK = 1
FRAME_HOST = 2
FRAME_RETRANSMIT = 3
FRAME_PROBE = 4
KIND_NAMES = {0: "message", 1: "ack", 2: "host", 3: "retransmit", 4: "probe"}

VERDICT_FREE = 0
VERDICT_WAITING = 1
VERDICT_PASS = 2
VERDICT_CANCEL = 3

# SIZES
BEAT_BYTES = 16
HEADER_BYTES = 54
VERDICTS = 32
HOST_FRAME_BEATS = 95  # longest host frame that is sent
TXBUF_READ_LATENCY = 2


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


GRANT = Layout(
    ("kind", 3),
    ("conn", 5),
    ("length", 9),
    ("spec", 1),
    ("vidx", 5),
    ("desc", 6),
    ("word_offset", 10),
    ("complete", 1),
    ("dropped", 1),
    ("sum", 16),
    ("seq", 32),
    ("ack", 32),
    ("generation", 2),
    ("killed", 1),
)
MSG_END = Layout(("conn", 5), ("ok", 1), ("sum", 16))
FRAME_DONE = Layout(
    ("kind", 3),
    ("conn", 5),
    ("length", 9),
    ("good", 1),
    ("late", 1),
    ("spec", 1),
    ("dropped", 1),
    ("vidx", 5),
    ("desc", 6),
    ("ack", 32),
    ("generation", 2),
    ("stale", 1),
)
CONN_SETUP = Layout(
    ("remote_mac", 48),
    ("remote_ip", 32),
    ("local_port", 16),
    ("remote_port", 16),
    ("rcv_window", 16),
)
EVENTS = Layout(("message_frame", 1), ("ack_frame", 1), ("host_frame", 1), ("aborted_frame", 1),
                ("retransmit_frame", 1), ("probe_frame", 1), ("host_discard", 1))
EVENT_OF_KIND = {0: "message_frame", 1: "ack_frame", 2: "host_frame", 3: "retransmit_frame", 4: "probe_frame"}


# CHECKSUMS (RFC 1071)
def ones_sum(data):
    """Ones' complement sum of 16-bit big-endian words, an odd byte padded with zero."""
    if len(data) % 2:
        data = data + b"\x00"
    total = 0
    for index in range(0, len(data), 2):
        total += (data[index] << 8) | data[index + 1]
    while total >> 16:
        total = (total & 0xFFFF) + (total >> 16)
    return total


def checksum(data):
    return ~ones_sum(data) & 0xFFFF


def payload_sum(payload):
    """The sum that the message input hands on with a message."""
    return ones_sum(payload)


@dataclass
class Config:
    local_mac: int
    local_ip: int
    ttl: int
    tos: int


@dataclass
class Setup:
    remote_mac: int
    remote_ip: int
    local_port: int
    remote_port: int
    rcv_window: int

    def word(self):
        return CONN_SETUP.pack(self.__dict__)


def mac_bytes(value):
    return value.to_bytes(6, "big")


def tcp_ip_frame(config, setup, seq, ack, payload):
    """Ethernet II, IPv4 and TCP headers as the interface specification lists them, then the payload."""
    flags = 0x18 if payload else 0x10
    ip_header = struct.pack(
        ">BBHHHBBH4s4s",
        0x45,
        config.tos,
        40 + len(payload),
        0,
        0x4000,
        config.ttl,
        6,
        0,
        config.local_ip.to_bytes(4, "big"),
        setup.remote_ip.to_bytes(4, "big"),
    )
    ip_header = ip_header[:10] + checksum(ip_header).to_bytes(2, "big") + ip_header[12:]
    tcp_header = struct.pack(
        ">HHIIBBHHH", setup.local_port, setup.remote_port, seq, ack, 0x50, flags, setup.rcv_window, 0, 0
    )
    pseudo = struct.pack(">4s4sBBH", config.local_ip.to_bytes(4, "big"), setup.remote_ip.to_bytes(4, "big"), 0, 6,
                         20 + len(payload))
    tcp_checksum = checksum(pseudo + tcp_header + payload)
    tcp_header = tcp_header[:16] + tcp_checksum.to_bytes(2, "big") + tcp_header[18:]
    ethernet = mac_bytes(setup.remote_mac) + mac_bytes(config.local_mac) + b"\x08\x00"
    return ethernet + ip_header + tcp_header + payload


def checksums_valid(frame):
    """Checks the IP header and TCP checksums of a received frame independently of its expected bytes."""
    ip_header = frame[14:34]
    total_length = int.from_bytes(frame[16:18], "big")
    segment = frame[34:14 + total_length]
    pseudo = frame[26:34] + bytes([0, 6]) + (total_length - 20).to_bytes(2, "big")
    return ones_sum(ip_header) == 0xFFFF and ones_sum(pseudo + segment) == 0xFFFF


def frame_beats(length):
    return (HEADER_BYTES + length + BEAT_BYTES - 1) // BEAT_BYTES


def message_words(length):
    return (length + BEAT_BYTES - 1) // BEAT_BYTES


@dataclass
class Frame:
    """One granted frame and what the builder must make of it."""

    kind: int
    conn: int = 0
    length: int = 0
    spec: int = 0
    vidx: int = 0
    desc: int = 0
    word_offset: int = 0
    complete: int = 1
    dropped: int = 0
    seq: int = 0
    ack: int = 0
    generation: int = 0
    payload: bytes = b""
    end_ok: int = 1
    end_offset: int = 0          # cycle of the end event after the grant is first presented
    end_choice: int = -1         # that cycle when the test fixes it
    noise_sum: int = 0           # sum field of a grant that carries no payload, to be ignored
    verdict_plan: str = "none"
    host_beats: list = field(default_factory=list)   # (data, keep) of a host frame
    retx_noise: tuple = (0, 1)   # speculative and complete bits of a retransmission grant, to be ignored
    kill_plan: str = "none"      # when the bench closes the frame's connection
    kill_triggered: int = 0
    grant_killed: int = 0        # killed bit of the grant as presented now
    kill_pending: int = 0        # close seen while the grant was held, killed from the next cycle
    killed_at_accept: int = 0
    killed: int = 0
    stale: int = 0
    transferred: int = -1        # cycle its last beat was transferred
    serial: int = 0
    presented: int = -1
    accepted: int = -1
    first_beat: int = -1
    first_offer: int = -1
    mark: int = -1

    @property
    def message(self):
        return self.kind in (FRAME_MESSAGE, FRAME_RETRANSMIT)

    @property
    def frame_length(self):
        return self.length if self.message else 0

    def sum(self):
        return payload_sum(self.payload) if self.message else 0

    def grant_word(self):
        values = dict(self.__dict__)
        values["length"] = self.length
        values["sum"] = (self.sum() if self.complete else 0) if self.message else self.noise_sum
        values["dropped"] = self.dropped if self.complete else 0
        if self.kind == FRAME_RETRANSMIT:
            values["spec"], values["complete"] = self.retx_noise
        values["killed"] = self.grant_killed
        return GRANT.pack(values)

    @property
    def connection_frame(self):
        return self.kind != FRAME_HOST

    def kill_window_closed(self, close_log, last_cycle):
        """Whether the grant's killed bit was set at its acceptance, or its connection closed in any cycle from
        its acceptance to last_cycle. Up to the first offer of the last beat this kills a connection frame,
        and up to the transfer of the last beat it makes the frame's end stale."""
        if not self.connection_frame:
            return 0
        if self.killed_at_accept:
            return 1
        return int(any((close_log.get(cycle, 0) >> self.conn) & 1 for cycle in range(self.accepted, last_cycle + 1)))

    def any_drop(self):
        return self.message and (self.dropped or not self.end_ok)

    def expected_bytes(self, config, setup):
        if self.kind == FRAME_HOST:
            return b"".join(data[:bin(keep).count("1")] for data, keep in self.host_beats)
        return tcp_ip_frame(config, setup, self.seq, self.ack, self.payload if self.message else b"")

    def beats(self):
        if self.kind == FRAME_HOST:
            return len(self.host_beats)
        return frame_beats(self.frame_length)

    def __str__(self):
        text = f"#{self.serial} {KIND_NAMES[self.kind]} conn {self.conn}"
        if self.kill_plan != "none" or self.killed:
            text += f" kill {self.kill_plan} killed {self.killed}"
        if self.message:
            text += f" len {self.length} spec {self.spec} vidx {self.vidx} plan {self.verdict_plan}"
            text += f" complete {self.complete} dropped {self.dropped} end_ok {self.end_ok}"
        if self.kind == FRAME_HOST:
            text += f" beats {len(self.host_beats)}"
        return text
