from typing import NamedTuple, Optional

BEAT_BYTES = 16
HEADER_BYTES = 54
MAX_FRAME_BYTES = 1514
MAX_MESSAGE_BYTES = 256
MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF

ETHERTYPE_IPV4 = 0x0800
IP_PROTOCOL_TCP = 6
IP_FLAG_DF = 0x4000
IP_FLAG_MF = 0x2000
IP_FRAGMENT_MASK = 0x1FFF

TCP_FIN = 0x01
TCP_SYN = 0x02
TCP_RST = 0x04
TCP_PSH = 0x08
TCP_ACK = 0x10


def beats(length):
    return -(-length // BEAT_BYTES)


def words(length):
    return beats(length)


def mac_bytes(value):
    return (value & ((1 << 48) - 1)).to_bytes(6, "big")


def ones_sum(data, start=0):
    if len(data) % 2:
        data = bytes(data) + b"\0"
    total = start
    for i in range(0, len(data), 2):
        total += data[i] << 8 | data[i + 1]
    while total >> 16:
        total = (total & MASK16) + (total >> 16)
    return total


def internet_checksum(data, start=0):
    return ~ones_sum(data, start) & MASK16


def pseudo_header(source_ip, destination_ip, tcp_length):
    return source_ip.to_bytes(4, "big") + destination_ip.to_bytes(4, "big") + bytes([0, IP_PROTOCOL_TCP]) + tcp_length.to_bytes(2, "big")


def seq_diff(a, b):
    """a - b as a signed 32-bit difference, for comparisons modulo 2^32."""
    d = (a - b) & MASK32
    return d - (1 << 32) if d & 0x80000000 else d


class Segment(NamedTuple):
    destination_mac: int
    source_mac: int
    ethertype: int
    version: int
    ihl: int
    tos: int
    total_length: int
    identification: int
    flags_fragment: int
    ttl: int
    protocol: int
    ip_checksum: int
    source_ip: int
    destination_ip: int
    source_port: int
    destination_port: int
    seq: int
    ack: int
    data_offset: int
    flags: int
    window: int
    tcp_checksum: int
    urgent: int
    payload: bytes
    ip_checksum_good: bool
    tcp_checksum_good: bool

    @property
    def payload_length(self):
        return len(self.payload)


def parse_segment(frame):
    """Decode an Ethernet II, IPv4 and TCP frame without options; None when it is not one."""
    frame = bytes(frame)
    if len(frame) < HEADER_BYTES:
        return None
    ethertype = int.from_bytes(frame[12:14], "big")
    version, ihl = frame[14] >> 4, frame[14] & 0xF
    total_length = int.from_bytes(frame[16:18], "big")
    protocol = frame[23]
    if ethertype != ETHERTYPE_IPV4 or version != 4 or ihl != 5 or protocol != IP_PROTOCOL_TCP:
        return None
    if total_length < 40 or total_length > len(frame) - 14:
        return None
    ip_header = frame[14:34]
    tcp = frame[34 : 14 + total_length]
    source_ip = int.from_bytes(frame[26:30], "big")
    destination_ip = int.from_bytes(frame[30:34], "big")
    tcp_sum = ones_sum(tcp, ones_sum(pseudo_header(source_ip, destination_ip, len(tcp))))
    return Segment(
        destination_mac=int.from_bytes(frame[0:6], "big"),
        source_mac=int.from_bytes(frame[6:12], "big"),
        ethertype=ethertype,
        version=version,
        ihl=ihl,
        tos=frame[15],
        total_length=total_length,
        identification=int.from_bytes(frame[18:20], "big"),
        flags_fragment=int.from_bytes(frame[20:22], "big"),
        ttl=frame[22],
        protocol=protocol,
        ip_checksum=int.from_bytes(frame[24:26], "big"),
        source_ip=source_ip,
        destination_ip=destination_ip,
        source_port=int.from_bytes(frame[34:36], "big"),
        destination_port=int.from_bytes(frame[36:38], "big"),
        seq=int.from_bytes(frame[38:42], "big"),
        ack=int.from_bytes(frame[42:46], "big"),
        data_offset=frame[46] >> 4,
        flags=frame[47],
        window=int.from_bytes(frame[48:50], "big"),
        tcp_checksum=int.from_bytes(frame[50:52], "big"),
        urgent=int.from_bytes(frame[52:54], "big"),
        payload=frame[HEADER_BYTES : 14 + total_length],
        ip_checksum_good=ones_sum(ip_header) == MASK16,
        tcp_checksum_good=tcp_sum == MASK16,
    )


def build_segment(
    destination_mac,
    source_mac,
    source_ip,
    destination_ip,
    source_port,
    destination_port,
    seq,
    ack,
    window,
    payload=b"",
    flags=None,
    tos=0,
    ttl=64,
    identification=0,
    flags_fragment=IP_FLAG_DF,
    ip_checksum: Optional[int] = None,
    tcp_checksum: Optional[int] = None,
):
    """An Ethernet II, IPv4 and TCP frame as the engine lays it out, without padding or FCS."""
    payload = bytes(payload)
    if flags is None:
        flags = TCP_ACK | TCP_PSH if payload else TCP_ACK
    total_length = 40 + len(payload)
    ip = bytearray(20)
    ip[0] = 0x45
    ip[1] = tos & 0xFF
    ip[2:4] = total_length.to_bytes(2, "big")
    ip[4:6] = identification.to_bytes(2, "big")
    ip[6:8] = flags_fragment.to_bytes(2, "big")
    ip[8] = ttl & 0xFF
    ip[9] = IP_PROTOCOL_TCP
    ip[12:16] = source_ip.to_bytes(4, "big")
    ip[16:20] = destination_ip.to_bytes(4, "big")
    ip[10:12] = (internet_checksum(ip) if ip_checksum is None else ip_checksum).to_bytes(2, "big")
    tcp = bytearray(20)
    tcp[0:2] = source_port.to_bytes(2, "big")
    tcp[2:4] = destination_port.to_bytes(2, "big")
    tcp[4:8] = (seq & MASK32).to_bytes(4, "big")
    tcp[8:12] = (ack & MASK32).to_bytes(4, "big")
    tcp[12] = 0x50
    tcp[13] = flags & 0xFF
    tcp[14:16] = (window & MASK16).to_bytes(2, "big")
    tcp += payload
    if tcp_checksum is None:
        tcp_checksum = internet_checksum(tcp, ones_sum(pseudo_header(source_ip, destination_ip, len(tcp))))
    tcp[16:18] = tcp_checksum.to_bytes(2, "big")
    return mac_bytes(destination_mac) + mac_bytes(source_mac) + ETHERTYPE_IPV4.to_bytes(2, "big") + bytes(ip) + bytes(tcp)


def pad(frame, minimum=60):
    frame = bytes(frame)
    return frame + bytes(max(0, minimum - len(frame)))


def to_beats(data):
    """Split bytes into (tdata, tkeep) beats, byte 0 of the data in byte lane 0 of the first beat."""
    result = []
    for start in range(0, len(data), BEAT_BYTES):
        chunk = data[start : start + BEAT_BYTES]
        result.append((int.from_bytes(chunk, "little"), (1 << len(chunk)) - 1))
    return result


def beat_bytes(tdata, count=BEAT_BYTES):
    return (tdata & ((1 << (8 * BEAT_BYTES)) - 1)).to_bytes(BEAT_BYTES, "little")[:count]


def keep_count(tkeep):
    """Number of bytes a tkeep marks, or None when its ones are not contiguous from byte 0."""
    count = 0
    while tkeep >> count & 1:
        count += 1
    return count if tkeep >> count == 0 else None
