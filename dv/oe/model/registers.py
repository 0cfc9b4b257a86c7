from enum import IntEnum

ID_VALUE = 0x50524F01
DESCRIPTORS = 64
VERDICTS = 32
APP_FIFO_WORDS = 256
APP_FIFO_SEGMENTS = 32
HOST_RX_FIFO_WORDS = 128
HOST_TX_BEATS = 128
DEFAULT_TTL = 64
DEFAULT_VERDICT_LATENCY = 12

CONN_BASE = 0x800
CONN_STRIDE = 64


class Resp(IntEnum):
    OKAY = 0
    SLVERR = 2


class Reg(IntEnum):
    ID = 0x000
    CONFIG = 0x004
    LOCAL_MAC_HI = 0x010
    LOCAL_MAC_LO = 0x014
    LOCAL_IP = 0x018
    IP_CONFIG = 0x01C
    VERDICT_LATENCY = 0x020
    TIME = 0x024
    IRQ_STATUS = 0x030
    IRQ_ENABLE = 0x034
    COMMAND = 0x040
    COUNTER = 0x100


class ConnReg(IntEnum):
    STATE = 0x00
    REMOTE_MAC_HI = 0x04
    REMOTE_MAC_LO = 0x08
    REMOTE_IP = 0x0C
    PORTS = 0x10
    SND_START = 0x14
    RCV_START = 0x18
    SND_WINDOW = 0x1C
    RCV_WINDOW = 0x20
    SND_UNA = 0x24
    SND_NXT = 0x28
    SND_GNT = 0x2C
    RCV_NXT = 0x30
    SND_WND = 0x34


SETUP_REGISTERS = (
    ConnReg.REMOTE_MAC_HI,
    ConnReg.REMOTE_MAC_LO,
    ConnReg.REMOTE_IP,
    ConnReg.PORTS,
    ConnReg.SND_START,
    ConnReg.RCV_START,
    ConnReg.SND_WINDOW,
    ConnReg.RCV_WINDOW,
)

SETUP_MASKS = {
    ConnReg.REMOTE_MAC_HI: 0xFFFF,
    ConnReg.REMOTE_MAC_LO: 0xFFFFFFFF,
    ConnReg.REMOTE_IP: 0xFFFFFFFF,
    ConnReg.PORTS: 0xFFFFFFFF,
    ConnReg.SND_START: 0xFFFFFFFF,
    ConnReg.RCV_START: 0xFFFFFFFF,
    ConnReg.SND_WINDOW: 0xFFFFF,
    ConnReg.RCV_WINDOW: 0xFFFF,
}

GLOBAL_MASKS = {
    Reg.LOCAL_MAC_HI: 0xFFFF,
    Reg.LOCAL_MAC_LO: 0xFFFFFFFF,
    Reg.LOCAL_IP: 0xFFFFFFFF,
    Reg.IP_CONFIG: 0xFFFF,
    Reg.VERDICT_LATENCY: 0xFF,
    Reg.IRQ_ENABLE: 0xF,
}

GLOBAL_RESET = {
    Reg.LOCAL_MAC_HI: 0,
    Reg.LOCAL_MAC_LO: 0,
    Reg.LOCAL_IP: 0,
    Reg.IP_CONFIG: DEFAULT_TTL,
    Reg.VERDICT_LATENCY: DEFAULT_VERDICT_LATENCY,
    Reg.IRQ_ENABLE: 0,
}


class Opcode(IntEnum):
    OPEN = 1
    COUNTER_CLEAR = 2


class Counter(IntEnum):
    MSG_ACCEPTED = 0
    MSG_DROP_LENGTH = 1
    MSG_DROP_CONN = 2
    MSG_DROP_ROOM = 3
    MSG_DROP_GAP = 4
    MSG_DROP_SHORT = 5
    MSG_DROP_LONG = 6
    VERDICT_PASS = 7
    VERDICT_CANCEL = 8
    MSG_CANCELLED = 9
    MSG_DROPPED_HEAD = 10
    LATE_VERDICT = 11
    TX_MESSAGE_FRAMES = 12
    TX_ACK_FRAMES = 13
    TX_HOST_FRAMES = 14
    TX_ABORTED_FRAMES = 15
    RX_FRAMES = 16
    RX_APP_SEGMENTS = 17
    RX_HOST_FRAMES = 18
    RX_DROP_APP_ROOM = 19
    RX_DROP_HOST_ROOM = 20
    RX_BAD_CHECKSUM = 21
    RX_BAD_FCS = 22
    RX_DELIVERED = 23
    RX_TRIMMED = 24
    RX_OUT_OF_ORDER = 25
    RX_OLD = 26
    ACKS = 27


class Irq(IntEnum):
    MSG_DROPPED = 0
    LATE_VERDICT = 1
    RX_ROOM = 2
    RX_ERROR = 3


COUNTER_SATURATE = 0xFFFFFFFF


def counter_address(k):
    return Reg.COUNTER + 4 * int(k)


def conn_address(c, offset):
    return CONN_BASE + CONN_STRIDE * c + int(offset)


def command(opcode, connection=0):
    return int(opcode) & 0xF | (connection & 0x1F) << 8


def strobe_mask(strobe):
    mask = 0
    for lane in range(4):
        if strobe >> lane & 1:
            mask |= 0xFF << (8 * lane)
    return mask
