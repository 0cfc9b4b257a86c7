from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.packets import MASK32, parse_segment
from model.registers import (
    ConnReg,
    Counter,
    Opcode,
    Reg,
    Resp,
    command,
    conn_address,
    counter_address,
)
from tb.env import LOCAL_IP, LOCAL_MAC
from tb.peer import PeerConnection

END_COUNTERS = (
    Counter.MSG_ACKED,
    Counter.MSG_CANCELLED,
    Counter.MSG_DISCARDED_ABORT,
    Counter.MSG_DISCARDED_RESET,
    Counter.MSG_DISCARDED_FAILED,
)
ALL_IRQ = 0xFF


# REGISTER READS


async def read_counters(env, names):
    """The engine's counters, read one by one through the register port."""
    values = {}
    for k in names:
        value, resp = await env.read(counter_address(k))
        assert resp == Resp.OKAY, f"read of counter {k.name} answered {resp}"
        values[k] = value
    return values


async def read_state(env, c):
    """(state, generation, whole STATE word) of connection c as the engine shows it."""
    word, resp = await env.read(conn_address(c, ConnReg.STATE))
    assert resp == Resp.OKAY
    return word & 7, word >> 4 & 3, word


async def read_fields(env, c):
    fields = {}
    for reg in (ConnReg.SND_UNA, ConnReg.SND_NXT, ConnReg.SND_GNT, ConnReg.RCV_NXT, ConnReg.SND_WND):
        fields[reg], _ = await env.read(conn_address(c, reg))
    return fields


async def irq_status(env):
    value, _ = await env.read(Reg.IRQ_STATUS)
    return value


async def clear_irq(env):
    await env.write_ok(Reg.IRQ_STATUS, ALL_IRQ)


async def conservation(env, held=None, label=""):
    """Every accepted message is acknowledged, cancelled, discarded at a close or still held, by the engine's counters.

    held is the number of messages the test knows to be held; without it the model's count is taken.
    """
    values = await read_counters(env, (Counter.MSG_ACCEPTED,) + END_COUNTERS)
    ends = sum(values[k] for k in END_COUNTERS)
    counts = ", ".join(f"{k.name} {v}" for k, v in values.items())
    if held is not None:
        assert values[Counter.MSG_ACCEPTED] == ends + held, f"{label}: {counts} with {held} held do not add up"
    full = [0] * len(Counter)
    for k, v in values.items():
        full[k] = v
    gap = env.model.conservation(full)
    assert gap == 0, f"{label}: {counts} leave {gap} messages without an end state beside those the model holds"
    return values


# COMMANDS


async def send_command(env, opcode, c):
    return await env.write(Reg.COMMAND, command(opcode, c))


async def write_lead(env):
    """Cycles from issuing a register write to its BVALID on an idle register port."""
    issue = env.cycle + 4
    await env.drive_at(issue)
    await env.write_ok(Reg.IRQ_ENABLE, env.model.regs[Reg.IRQ_ENABLE])
    return env.write_log[-1][0] - issue


async def command_at(env, opcode, c, bvalid, lead):
    """Issue a command so that its BVALID falls in the given cycle; returns (response, actual BVALID cycle)."""
    await env.drive_at(bvalid - lead)
    resp = await send_command(env, opcode, c)
    return resp, env.write_log[-1][0]


async def set_timers(env, timeout, backoff_limit, retry_limit):
    await env.write_ok(Reg.RETRANSMIT_TIMEOUT, timeout)
    await env.write_ok(Reg.RETRANSMIT_LIMITS, backoff_limit | retry_limit << 8)


async def wait_state(env, c, states, max_cycles):
    """Poll STATE of c until it shows one of the states; returns the state."""
    start = env.cycle
    while True:
        state, _, _ = await read_state(env, c)
        if state in states:
            return state
        assert env.cycle - start < max_cycles, f"connection {c} in state {state} after {max_cycles} cycles"
        await ClockCycles(env.dut.i_clk, 16)


# PEER


def fresh_peer(env, c):
    """The peer's end of c as it is right after an OPEN that reuses the setup registers."""
    old = env.peer.conns.get(c)
    if old is not None:
        env.peer.retire(old)
    conf = env.setups[c]
    conn = PeerConnection(
        c, LOCAL_MAC, LOCAL_IP, conf.local_port, conf.remote_mac, conf.remote_ip, conf.remote_port,
        conf.snd_start, conf.rcv_start, conf.window, conf.scale, conf.rcv_window,
    )
    env.peer.add(conn)
    # The app stream of the new generation is compared with the fresh peer's stream from its start.
    env.app_bytes.pop(c, None)
    return conn


async def reopen(env, c):
    """OPEN c again with the setup registers it has, and give the peer a fresh end for it."""
    resp = await send_command(env, Opcode.OPEN, c)
    assert resp == Resp.OKAY, f"OPEN of connection {c} answered {resp}"
    return fresh_peer(env, c)


def retire_peer(env, c):
    conn = env.peer.conns.get(c)
    if conn is not None:
        env.peer.retire(conn)


# CYCLE WATCHES


class IrqWatch:
    """Cycles in which o_irq rises."""

    def __init__(self, env):
        self.env = env
        self.rises = []
        self.level = 0
        env.cycle_hooks.append(self.hook)

    def hook(self, t):
        if self.env.in_reset:
            self.level = 0
            return
        level = int(self.env.dut.o_irq.value)
        if level and not self.level:
            self.rises.append(t)
        self.level = level

    def since(self, cycle):
        return [t for t in self.rises if t > cycle]


class MacStall:
    """MAC ready control for Env(mac_ready=...): ready except in the stretches the test sets."""

    def __init__(self):
        self.stretches = []

    def __call__(self, cycle):
        return not any(low <= cycle < high for low, high in self.stretches)

    def hold(self, low, high):
        self.stretches.append((low, high))

    def clear(self):
        self.stretches.clear()


def frame_on_wire(env):
    """(first cycle, beats taken) of the frame on the MAC transmit stream, or None."""
    watch = env.monitor.mac_tx
    if watch.data is None:
        return None
    return watch.first, len(watch.data) // 16


async def wait_frame_on_wire(env, max_cycles=2000):
    start = env.cycle
    while frame_on_wire(env) is None:
        await RisingEdge(env.dut.i_clk)
        await ReadOnly()
        assert env.cycle - start < max_cycles, "no frame came on the MAC transmit stream"
    return frame_on_wire(env)


class FrameTap:
    """Every frame on the MAC transmit stream with its bytes, beside the environment's own log."""

    def __init__(self, env):
        self.env = env
        self.frames = []  # (first, last offer, end, segment or None, abort)
        original = env.tx_frame

        def tap(first, last_offer, end, data, abort):
            self.frames.append((first, last_offer, end, parse_segment(data), bool(abort)))
            return original(first, last_offer, end, data, abort)

        env.tx_frame = tap

    def of(self, c, since=-1):
        """Frames of connection c whose last beat came after cycle since."""
        conf = self.env.setups[c]
        return [
            f
            for f in self.frames
            if f[2] > since
            and f[3] is not None
            and f[3].source_port == conf.local_port
            and f[3].destination_port == conf.remote_port
            and f[3].destination_ip == conf.remote_ip
        ]


def sequence_after(start, length):
    return (start + length) & MASK32


def describe_frames(frames):
    return [
        (f[0], f[2], f"seq {f[3].seq:#010x} ack {f[3].ack:#010x} {f[3].payload_length} bytes" if f[3] else "other", f[4])
        for f in frames
    ]


def irq_bits(*bits):
    value = 0
    for bit in bits:
        value |= 1 << int(bit)
    return value
