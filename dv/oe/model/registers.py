from enum import IntEnum

ID_VALUE = 0x50524F01
DESCRIPTORS = 64
VERDICTS = 32
APP_FIFO_WORDS = 256
APP_FIFO_SEGMENTS = 32
HOST_RX_FIFO_WORDS = 128
HOST_TX_BEATS = 95  # longest host transmit frame that is sent
DEFAULT_TTL = 64
DEFAULT_VERDICT_LATENCY = 12
DEFAULT_RETRANSMIT_TIMEOUT = 1406
DEFAULT_BACKOFF_LIMIT = 6
DEFAULT_RETRY_LIMIT = 8
TICK_CYCLES = 256
MAX_TIMEOUT_TICKS = 0xFFFF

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
    RETRANSMIT_TIMEOUT = 0x028
    RETRANSMIT_LIMITS = 0x02C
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
    TIMER = 0x38
    RECOVER = 0x3C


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
    Reg.RETRANSMIT_TIMEOUT: 0xFFFF,
    Reg.RETRANSMIT_LIMITS: 0xF0F,
    Reg.IRQ_ENABLE: 0xFF,
}

GLOBAL_RESET = {
    Reg.LOCAL_MAC_HI: 0,
    Reg.LOCAL_MAC_LO: 0,
    Reg.LOCAL_IP: 0,
    Reg.IP_CONFIG: DEFAULT_TTL,
    Reg.VERDICT_LATENCY: DEFAULT_VERDICT_LATENCY,
    Reg.RETRANSMIT_TIMEOUT: DEFAULT_RETRANSMIT_TIMEOUT,
    Reg.RETRANSMIT_LIMITS: DEFAULT_BACKOFF_LIMIT | DEFAULT_RETRY_LIMIT << 8,
    Reg.IRQ_ENABLE: 0,
}

IRQ_MASK = 0xFF

# Host receive tuser on the last beat
HOST_RX_BAD_FCS = 1 << 0
HOST_RX_CUT = 1 << 1


class Opcode(IntEnum):
    OPEN = 1
    COUNTER_CLEAR = 2
    DRAIN = 3
    ABORT = 4


class State(IntEnum):
    CLOSED = 0
    ESTABLISHED = 1
    DRAINING = 2
    RESET = 3
    FAILED = 4


LIVE_STATES = (State.ESTABLISHED, State.DRAINING)

# STATE register fields
STATE_PENDING_ACK = 1 << 8
STATE_FIN_RECEIVED = 1 << 9
STATE_GO_BACK = 1 << 10
STATE_PROBE_WANTED = 1 << 11
STATE_DUP_SHIFT = 12
STATE_ACK_OWED = 1 << 14
STATE_RETRIES_SHIFT = 16
STATE_BACKOFF_SHIFT = 20
STATE_FIELDS = 0xFF7F37
TIMER_RUNNING = 1 << 16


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
    MSG_ACKED = 28
    MSG_DISCARDED_ABORT = 29
    MSG_DISCARDED_RESET = 30
    MSG_DISCARDED_FAILED = 31
    LATE_PASS = 32
    LATE_CANCEL = 33
    TX_RETRANSMIT_FRAMES = 34
    TX_PROBE_FRAMES = 35
    DUP_ACKS = 36
    FAST_RETRANSMITS = 37
    TIMEOUTS = 38
    RX_RESETS = 39
    RX_CHALLENGES = 40
    RX_FINS = 41
    RX_TRUNCATED = 42
    RX_OVERSIZE = 43
    TX_HOST_DISCARDS = 44


class Irq(IntEnum):
    MSG_DROPPED = 0
    LATE_VERDICT = 1
    RX_ROOM = 2
    RX_ERROR = 3
    DRAIN_ENDED = 4
    PEER_RESET = 5
    FAILED = 6
    PEER_FIN = 7


DISCARD_COUNTERS = {
    State.CLOSED: Counter.MSG_DISCARDED_ABORT,
    State.RESET: Counter.MSG_DISCARDED_RESET,
    State.FAILED: Counter.MSG_DISCARDED_FAILED,
}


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


# COMMAND AND SETUP RULES


def command_response(opcode, c, connections, state):
    """(BRESP, state after) of a command written with every strobe, judged on the connection's state.

    The state is the one in the cycle before the command's BVALID, which already holds the effect of every
    command answered earlier.
    """
    opcode = int(opcode)
    if opcode == Opcode.COUNTER_CLEAR:
        return Resp.OKAY, state
    if c >= connections or opcode not in (Opcode.OPEN, Opcode.DRAIN, Opcode.ABORT):
        return Resp.SLVERR, state
    live = state in LIVE_STATES
    if opcode == Opcode.OPEN and not live:
        return Resp.OKAY, State.ESTABLISHED
    if opcode == Opcode.DRAIN and state == State.ESTABLISHED:
        return Resp.OKAY, State.DRAINING
    if opcode == Opcode.ABORT and live:
        return Resp.OKAY, State.CLOSED
    return Resp.SLVERR, state


def setup_response(state):
    """BRESP of a write to a setup register; a live connection refuses it also when no strobe is set."""
    return Resp.SLVERR if state in LIVE_STATES else Resp.OKAY
