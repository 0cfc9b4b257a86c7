"""Record layouts, reason codes and register offsets of the gate."""

from enum import IntEnum
from typing import NamedTuple

BEAT_BYTES = 16
BEAT_MASK = (1 << 128) - 1
ORDER_BEATS = 4
REPORT_BEATS = 2
VERSION = 0x01
ORDER_LENGTH = 64
REPORT_LENGTH = 32

SIDE_BUY = 0
SIDE_SELL = 1

MASK16 = 0xFFFF
MASK32 = 0xFFFFFFFF
MASK48 = (1 << 48) - 1
MASK64 = (1 << 64) - 1


class Reason(IntEnum):
    FRAMING = 1
    VERSION = 2
    LENGTH = 3
    ACCOUNT = 4
    INSTRUMENT = 5
    SIDE = 6
    ZERO_QUANTITY = 7
    KILL = 8
    ACCOUNT_KILL = 9
    HALT = 10
    NO_REFERENCE = 11
    COLLAR = 12
    MAX_QUANTITY = 13
    MAX_NOTIONAL = 14
    DUPLICATE_TOKEN = 15
    OOT_FULL = 16
    LEDGER_SATURATED = 17
    LONG_LIMIT = 18
    SHORT_LIMIT = 19
    ACCOUNT_RATE = 20
    GLOBAL_RATE = 21


class ReportType(IntEnum):
    ACK = 1
    PARTIAL_FILL = 2
    FILL = 3
    CANCEL = 4
    REJECT = 5


class Resp(IntEnum):
    OKAY = 0
    SLVERR = 2


class Reg(IntEnum):
    ID = 0x000
    CONFIG = 0x004
    STATUS = 0x008
    CONTROL = 0x00C
    ACCOUNT_KILL_LO = 0x010
    ACCOUNT_KILL_HI = 0x014
    WINDOW_LENGTH = 0x018
    GLOBAL_RATE = 0x01C
    COMMIT = 0x020
    COUNTER_CLEAR = 0x024
    TIME_LO = 0x030
    TIME_HI = 0x034
    WINDOW_LO = 0x038
    WINDOW_HI = 0x03C
    INST_DATA0 = 0x040
    INST_WRITE = 0x058
    ACCT_DATA0 = 0x060
    ACCT_WRITE = 0x06C
    REF_PRICE = 0x070
    REF_FLAGS = 0x074
    REF_WRITE = 0x078
    LEDGER_KEY = 0x080
    LEDGER_READ = 0x084
    LEDGER_WRITE = 0x088
    DEBUG_STATUS = 0x08C
    LEDGER_DATA0 = 0x090
    OOT_SET = 0x0B0
    OOT_READ = 0x0B4
    OOT_DATA = 0x100
    FORWARDED = 0x200
    REPORTS0 = 0x280
    UNKNOWN_TOKEN = 0x2A0
    OVERFILL = 0x2A4
    FILL_MISMATCH = 0x2A8
    MALFORMED_REPORT = 0x2AC


ID_VALUE = 0x50524711
FULL_STROBE = 0xF
INST_DATA_WORDS = 6
ACCT_DATA_WORDS = 3
LEDGER_DATA_WORDS = 6
LEDGER_DATA_FIELDS = (MASK32, 1 << 31 | MASK16, MASK32, MASK16, MASK32, MASK16)
OOT_WAYS = 4
OOT_WORDS_PER_WAY = 4
DEBUG_READ_CYCLES = 16
DEFAULT_WINDOW_LENGTH = 36000

STATUS_INIT_DONE = 1 << 0
STATUS_COMMIT_BUSY = 1 << 1
STATUS_ACTIVE_BANK = 1 << 2
STATUS_KILL_ACTIVE = 1 << 3
STATUS_SATURATION_SEEN = 1 << 4

DEBUG_LEDGER_DONE = 1 << 0
DEBUG_OOT_DONE = 1 << 1


def rejected_counter(code):
    return Reg.FORWARDED + 4 * int(code)


def reports_counter(kind):
    return Reg.REPORTS0 + 4 * int(kind)


COUNTER_ADDRESSES = (
    [int(Reg.FORWARDED)]
    + [rejected_counter(code) for code in Reason]
    + [reports_counter(kind) for kind in ReportType]
    + [int(Reg.UNKNOWN_TOKEN), int(Reg.OVERFILL), int(Reg.FILL_MISMATCH), int(Reg.MALFORMED_REPORT)]
)


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class OrderFields(NamedTuple):
    version: int
    length: int
    side: int
    account: int
    instrument: int
    token: int
    quantity: int
    price: int


class ReportFields(NamedTuple):
    version: int
    length: int
    kind: int
    token: int
    quantity: int
    price: int


def order_beat0(
    account=0,
    instrument=0,
    side=SIDE_BUY,
    token=0,
    quantity=1,
    price=0,
    version=VERSION,
    length=ORDER_LENGTH,
):
    return (
        (version & 0xFF)
        | (length & 0xFF) << 8
        | (side & 0xFF) << 16
        | (account & 0xFF) << 24
        | (instrument & MASK16) << 32
        | (token & MASK16) << 48
        | (quantity & MASK32) << 64
        | (price & MASK32) << 96
    )


def decode_order(beat0):
    return OrderFields(
        version=beat0 & 0xFF,
        length=(beat0 >> 8) & 0xFF,
        side=(beat0 >> 16) & 0xFF,
        account=(beat0 >> 24) & 0xFF,
        instrument=(beat0 >> 32) & MASK16,
        token=(beat0 >> 48) & MASK16,
        quantity=(beat0 >> 64) & MASK32,
        price=to_signed(beat0 >> 96, 32),
    )


def report_beat0(kind, token, quantity=0, price=0, version=VERSION, length=REPORT_LENGTH, reserved=0):
    return (
        (version & 0xFF)
        | (length & 0xFF) << 8
        | (int(kind) & 0xFF) << 16
        | (reserved & 0xFFFFFF) << 24
        | (token & MASK16) << 48
        | (quantity & MASK32) << 64
        | (price & MASK32) << 96
    )


def decode_report(beat0):
    return ReportFields(
        version=beat0 & 0xFF,
        length=(beat0 >> 8) & 0xFF,
        kind=(beat0 >> 16) & 0xFF,
        token=(beat0 >> 48) & MASK16,
        quantity=(beat0 >> 64) & MASK32,
        price=to_signed(beat0 >> 96, 32),
    )


def reject_beat(beat0, code):
    return (beat0 & ~(0xFF << 8) & BEAT_MASK) | (int(code) & 0xFF) << 8


def word_address(address):
    """Register offset that a byte address selects, because the port ignores address bits [1:0]."""
    return address & 0xFFC


def strobe_mask(strobe):
    """Bit mask of the byte lanes whose WSTRB bit is set."""
    return sum(0xFF << 8 * lane for lane in range(4) if strobe >> lane & 1)


def beats_to_bytes(beats):
    return b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in beats)


def bytes_to_beats(data):
    return [int.from_bytes(data[i : i + BEAT_BYTES], "little") for i in range(0, len(data), BEAT_BYTES)]
