import json
import logging
import math
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge
from cocotb_bus.bus import Bus
from cocotbext.axi import (
    AxiLiteBus,
    AxiLiteMaster,
    AxiLiteReadBus,
    AxiLiteWriteBus,
    AxiStreamFrame,
    AxiStreamSink,
    AxiStreamSource,
)

from model.engine import Check, EngineModel
from model.packets import BEAT_BYTES, beat_bytes, beats, keep_count, seq_diff
from model.registers import (
    IRQ_MASK,
    STATE_ACK_OWED,
    STATE_BACKOFF_SHIFT,
    STATE_DUP_SHIFT,
    STATE_FIELDS,
    STATE_RETRIES_SHIFT,
    TIMER_RUNNING,
    ConnReg,
    Counter,
    Opcode,
    Reg,
    Resp,
    State,
    command,
    conn_address,
    counter_address,
)
from tb.peer import Peer, PeerConnection

CLOCK_NS = 4
ERROR_LOG_LIMIT = 40
MASK32 = 0xFFFFFFFF
LOCAL_MAC = 0x02_A1_B2_C3_D4_E5
LOCAL_IP = 0x0A_01_00_01
HOST_RX_USER_BITS = 2


class PortBus(Bus):
    """A bus whose members are named port by port, since the ports mix i_ and o_ prefixes."""

    _optional_signals = []

    def __init__(self, dut, **members):
        super().__init__(dut, None, members)


class LimitedLog:
    def __init__(self, log, limit):
        self.log = log
        self.limit = limit
        self.count = 0

    def error(self, text):
        self.count += 1
        if self.count <= self.limit:
            self.log.error(text)
        elif self.count == self.limit + 1:
            self.log.error("further model errors are not printed")

    def info(self, text):
        self.log.info(text)


def parameters():
    return int(os.environ.get("PRG_CONNECTIONS", 8)), int(os.environ.get("PRG_SEND_BUFFER", 4096))


def budget_ns(cycles):
    return math.ceil(cycles * CLOCK_NS)


class ConnSetup:
    def __init__(self, index, rng, window=0xFFFF, scale=0, rcv_window=None, rcv_start=None):
        self.index = index
        self.remote_mac = 0x02_50_00_00_00_00 | rng.randrange(1 << 24) << 8 | index
        self.remote_ip = 0x0A_02_00_00 | index << 8 | rng.randrange(1, 255)
        self.local_port = 20000 + 16 * index + rng.randrange(16)
        self.remote_port = 30000 + rng.randrange(1000)
        # Start close to the wrap of the sequence space so modulo arithmetic is exercised.
        self.snd_start = (0xFFFFF000 + rng.randrange(0x2000)) & MASK32
        self.rcv_start = rng.randrange(1 << 32) if rcv_start is None else rcv_start & MASK32
        self.window = window
        self.scale = scale
        self.rcv_window = rng.randrange(0x1000, 0x10000) if rcv_window is None else rcv_window

    def writes(self):
        c = self.index
        return [
            (conn_address(c, ConnReg.REMOTE_MAC_HI), self.remote_mac >> 32),
            (conn_address(c, ConnReg.REMOTE_MAC_LO), self.remote_mac & MASK32),
            (conn_address(c, ConnReg.REMOTE_IP), self.remote_ip),
            (conn_address(c, ConnReg.PORTS), self.local_port << 16 | self.remote_port),
            (conn_address(c, ConnReg.SND_START), self.snd_start),
            (conn_address(c, ConnReg.RCV_START), self.rcv_start),
            (conn_address(c, ConnReg.SND_WINDOW), self.window | self.scale << 16),
            (conn_address(c, ConnReg.RCV_WINDOW), self.rcv_window),
        ]


# PORT MONITOR


class StreamWatch:
    """Checks one output stream per cycle and gathers its packets."""

    def __init__(self, name, model, gapless=False, user_on_last=False):
        self.name = name
        self.model = model
        self.gapless = gapless
        self.user_on_last = user_on_last
        self.clear()

    def clear(self):
        self.held = None  # (tdata, tkeep, tlast, tuser) of a beat offered and not taken
        self.data = None
        self.first = None
        self.last_offer = None
        self.user = None

    def beat(self, cycle, valid, ready, sample):
        """sample() reads (tdata, tkeep, tlast, tuser); returns (first, last_offer, data, tuser) at a packet's end."""
        if not valid:
            if self.held is not None:
                self.model.error(f"{self.name}: tvalid dropped before the beat was taken")
            if self.gapless and self.data is not None:
                self.model.error(f"{self.name}: gap inside a frame")
            self.held = None
            return None
        values = sample()
        tdata, tkeep, tlast, tuser = values
        if self.held is not None and self.held != values:
            self.model.error(f"{self.name}: beat changed while not ready")
        self.held = None if ready else values
        if self.data is None:
            self.data = bytearray()
            self.first = cycle
            self.user = tuser
        count = keep_count(tkeep)
        if tuser != self.user and self.name == "app":
            self.model.error(f"{self.name}: tuser {tuser:#x} differs from the packet's first beat {self.user:#x}")
        if self.user_on_last and not tlast and tuser:
            self.model.error(f"{self.name}: tuser {tuser:#x} on a beat without tlast")
        if not tlast and tkeep != (1 << BEAT_BYTES) - 1:
            self.model.error(f"{self.name}: tkeep {tkeep:#06x} on a beat without tlast")
        elif tlast and not count:
            self.model.error(f"{self.name}: tkeep {tkeep:#06x} on the last beat is not contiguous from byte 0")
        if tlast and self.last_offer is None:
            self.last_offer = cycle
        if not ready:
            return None
        self.data += beat_bytes(tdata, count or 0)
        if not tlast:
            return None
        result = (self.first, self.last_offer, bytes(self.data), tuser, self.user)
        self.clear()
        return result


class Monitor:
    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.model = env.model
        self.cycle = -1
        self.mac_tx = StreamWatch("MAC transmit", self.model, gapless=True, user_on_last=True)
        self.app = StreamWatch("app", self.model)
        self.host_rx = StreamWatch("host receive", self.model, user_on_last=True)
        self.rx_data = None
        self.rx_first = None
        self.host_tx_data = None
        self.aw = deque()
        self.w = deque()
        self.prev_b = None
        self.prev_r = None
        self.read_issue = None
        self.reads = deque()  # (address, sample cycle, expected) in issue order
        self.last_conn_ready = None
        self.reset_cycles = 0

    def _reset_cycle(self, t):
        d = self.dut
        outputs = {
            "o_msg_tready": d.o_msg_tready,
            "o_verdict_ready": d.o_verdict_ready,
            "o_app_tvalid": d.o_app_tvalid,
            "o_mac_tx_tvalid": d.o_mac_tx_tvalid,
            "o_host_tx_tready": d.o_host_tx_tready,
            "o_host_rx_tvalid": d.o_host_rx_tvalid,
            "o_csr_awready": d.o_csr_awready,
            "o_csr_wready": d.o_csr_wready,
            "o_csr_bvalid": d.o_csr_bvalid,
            "o_csr_arready": d.o_csr_arready,
            "o_csr_rvalid": d.o_csr_rvalid,
            "o_conn_ready": d.o_conn_ready,
        }
        high = [name for name, handle in outputs.items() if int(handle.value)]
        if high:
            self.model.error(f"in reset: {', '.join(high)} not low")
        if self.reset_cycles > 0 and int(d.o_irq.value):
            self.model.error("o_irq high in reset")
        self.reset_cycles += 1
        self.model.reset(t)
        for watch in (self.mac_tx, self.app, self.host_rx):
            watch.clear()
        self.rx_data = self.host_tx_data = None
        self.aw.clear()
        self.w.clear()
        self.prev_b = self.prev_r = None
        self.read_issue = None
        self.reads.clear()

    async def run(self):
        d = self.dut
        model = self.model
        env = self.env
        clock = RisingEdge(d.i_clk)
        while True:
            await clock
            await ReadOnly()
            self.cycle += 1
            t = self.cycle
            if not int(d.i_rst_n.value):
                self._reset_cycle(t)
                env._tick(t)
                continue
            if self.reset_cycles:
                env.first_cycle_after_reset(t)
            self.reset_cycles = 0
            model.begin_cycle(t)

            # Verdict, then message: a first beat counts for the verdict port from the next cycle
            valid, ready = int(d.i_verdict_valid.value), int(d.o_verdict_ready.value)
            model.verdict_cycle(t, valid, ready, int(d.i_verdict_pass.value) if valid else 0)
            valid, ready = int(d.i_msg_tvalid.value), int(d.o_msg_tready.value)
            conn_ready = int(d.o_conn_ready.value)
            env.stats_message_cycle(valid, ready)
            if valid and ready:
                model.message_cycle(
                    t, 1, 1, int(d.i_msg_tdata.value), int(d.i_msg_tuser.value), int(d.i_msg_tlast.value), conn_ready
                )
            else:
                model.message_cycle(t, valid, ready, conn_ready=conn_ready)
            if conn_ready != self.last_conn_ready or t % 16 == 0:
                model.check_conn_ready_vector(t, conn_ready)
                self.last_conn_ready = conn_ready

            self._csr(t)

            # Inputs that carry frames
            if int(d.i_mac_rx_tvalid.value):
                if self.rx_data is None:
                    self.rx_data = bytearray()
                    self.rx_first = t
                keep = keep_count(int(d.i_mac_rx_tkeep.value)) or 0
                self.rx_data += beat_bytes(int(d.i_mac_rx_tdata.value), keep)
                if int(d.i_mac_rx_tlast.value):
                    model.rx_frame(self.rx_first, t, bytes(self.rx_data), bool(int(d.i_mac_rx_tuser.value)))
                    env.rx_log.append((self.rx_first, t, len(self.rx_data)))
                    self.rx_data = None
            if int(d.i_host_tx_tvalid.value) and int(d.o_host_tx_tready.value):
                if self.host_tx_data is None:
                    self.host_tx_data = bytearray()
                keep = keep_count(int(d.i_host_tx_tkeep.value)) or 0
                self.host_tx_data += beat_bytes(int(d.i_host_tx_tdata.value), keep)
                if int(d.i_host_tx_tlast.value):
                    model.host_tx_frame(t, bytes(self.host_tx_data))
                    self.host_tx_data = None

            # Outputs
            valid, ready = int(d.o_mac_tx_tvalid.value), int(d.i_mac_tx_tready.value)
            env.stats_mac_cycle(t, valid, ready)
            if not valid:
                model.mac_tx_idle(t)
            done = self.mac_tx.beat(t, valid, ready, self._mac_tx_sample)
            if done is not None:
                first, last_offer, data, abort, _ = done
                env.tx_frame(first, last_offer, t, data, abort)

            valid, ready = int(d.o_app_tvalid.value), int(d.i_app_tready.value)
            model.output_ready("app", t, ready)
            if valid and ready:
                model.app_beat(t, self.app.data is None)
            done = self.app.beat(t, valid, ready, self._app_sample)
            if done is not None:
                first, _, data, user, first_user = done
                if user != first_user:
                    model.error(f"app tuser changed inside a packet: {first_user:#x} then {user:#x}")
                if user >> 5:
                    model.error(f"app tuser {user:#x} has bits [7:5] set")
                env.app_packet(first, t, user & 0x1F, data)

            valid, ready = int(d.o_host_rx_tvalid.value), int(d.i_host_rx_tready.value)
            model.output_ready("host", t, ready)
            if valid and ready:
                model.host_beat(t, self.host_rx.data is None)
            done = self.host_rx.beat(t, valid, ready, self._host_rx_sample)
            if done is not None:
                model.host_rx_frame(done[0], t, done[2], done[3])

            if t % 8 == 0 and model.settled(t) and model.irq_expected(t) is not None:
                irq = int(d.o_irq.value)
                if irq != model.irq_expected(t):
                    model.error(f"o_irq {irq} with IRQ_STATUS {model.irq_status:#x} and IRQ_ENABLE {model.regs[Reg.IRQ_ENABLE]:#x}")
            env._tick(t)

    def _mac_tx_sample(self):
        d = self.dut
        return (
            int(d.o_mac_tx_tdata.value),
            int(d.o_mac_tx_tkeep.value),
            int(d.o_mac_tx_tlast.value),
            int(d.o_mac_tx_tuser.value),
        )

    def _app_sample(self):
        d = self.dut
        return int(d.o_app_tdata.value), int(d.o_app_tkeep.value), int(d.o_app_tlast.value), int(d.o_app_tuser.value)

    def _host_rx_sample(self):
        d = self.dut
        return (
            int(d.o_host_rx_tdata.value),
            int(d.o_host_rx_tkeep.value),
            int(d.o_host_rx_tlast.value),
            int(d.o_host_rx_tuser.value),
        )

    def _csr(self, t):
        d = self.dut
        model = self.model
        awvalid, awready = int(d.i_csr_awvalid.value), int(d.o_csr_awready.value)
        wvalid, wready = int(d.i_csr_wvalid.value), int(d.o_csr_wready.value)
        bvalid, bready = int(d.o_csr_bvalid.value), int(d.i_csr_bready.value)
        arvalid, arready = int(d.i_csr_arvalid.value), int(d.o_csr_arready.value)
        rvalid, rready = int(d.o_csr_rvalid.value), int(d.i_csr_rready.value)
        if awvalid and awready:
            self.aw.append(int(d.i_csr_awaddr.value))
        if wvalid and wready:
            self.w.append((int(d.i_csr_wdata.value), int(d.i_csr_wstrb.value)))
        bresp = int(d.o_csr_bresp.value) if bvalid else 0
        if self.prev_b is not None and not self.prev_b[1] and (not bvalid or bresp != self.prev_b[2]):
            model.error("BVALID or BRESP changed before BREADY")
        if bvalid and (self.prev_b is None or self.prev_b[1]):
            if self.aw and self.w:
                address = self.aw.popleft()
                data, strobe = self.w.popleft()
                model.csr_write(t, address, data, strobe, bresp)
                self.env.write_log.append((t, address, data, strobe, bresp))
            else:
                model.error("BVALID without a completed write address and data")
        self.prev_b = (bvalid, bready, bresp) if bvalid else None
        if rvalid:
            rdata, rresp = int(d.o_csr_rdata.value), int(d.o_csr_rresp.value)
            if self.prev_r is not None and not self.prev_r[1] and (rdata, rresp) != self.prev_r[2:]:
                model.error("RDATA or RRESP changed before RREADY")
            if rready:
                if not self.reads:
                    model.error("RVALID without a read address")
                else:
                    self._check_read(self.reads.popleft(), rdata, rresp)
            self.prev_r = (rvalid, rready, rdata, rresp)
        else:
            if self.prev_r is not None and not self.prev_r[1]:
                model.error("RVALID dropped before RREADY")
            self.prev_r = None
        # A read samples the register in the cycle after its AR handshake, after that cycle's write took effect.
        if self.read_issue is not None and self.read_issue[1] == t:
            address, sample = self.read_issue
            self.reads.append((address, sample, model.read_value(address, sample)))
            self.read_issue = None
        if arvalid and arready:
            self.read_issue = (int(d.i_csr_araddr.value), t + 1)

    def _check_read(self, issued, rdata, rresp):
        address, sample, (value, resp, check) = issued
        model = self.model
        self.env.read_log.append((address, sample, rdata, rresp, value, check))
        if rresp != resp:
            model.error(f"read {address:#05x} answered {rresp}, expected {int(resp)}")
            return
        kind, key = model.decode(address)
        if check is True:
            if rdata != value:
                model.error(f"read {address:#05x} in cycle {sample} returned {rdata:#010x}, model {value:#010x}")
            return
        if isinstance(check, Check):
            if check.values is not None and rdata not in check.values:
                model.error(f"read {address:#05x} in cycle {sample} returned {rdata:#010x}, model allows {describe_values(check.values)}")
            if check.mask is not None and (rdata ^ value) & check.mask:
                model.error(f"read {address:#05x} in cycle {sample} returned {rdata:#010x}, model {value:#010x} under mask {check.mask:#x}")
        mask = MASK32
        if kind == "w1c":
            mask = IRQ_MASK
        elif kind == "conn_ro" and key[1] == ConnReg.STATE:
            mask = STATE_FIELDS
            # The generation changes only at OPEN, at a cycle the model knows.
            if check is False and (rdata ^ value) & 0x30:
                model.error(f"read {address:#05x}: STATE {rdata:#x}, model {value:#x}")
        elif kind == "conn_ro" and key[1] == ConnReg.TIMER:
            mask = TIMER_RUNNING | 0xFFFF
        if rdata & ~mask:
            model.error(f"read {address:#05x} returned {rdata:#010x} with bits outside its fields")


def describe_values(values):
    values = sorted(values)
    if len(values) > 4 and values[-1] - values[0] == len(values) - 1:
        return f"{values[0]:#x} to {values[-1]:#x}"
    return "{" + ", ".join(f"{v:#x}" for v in values) + "}"


# MESSAGE PACING


class MessagePacer:
    """Starts each queued message only in a cycle after o_conn_ready showed room for it, as a careful source does.

    The decision for cycle t + 1 is taken in cycle t. The bit in cycle t reflects every message whose first beat
    was before t, so a message to the same connection whose first beat is in cycle t waits one more cycle.
    """

    def __init__(self, env):
        self.env = env
        self.queue = deque()
        self.last_first = {}
        self.active = False

    def send(self, c, frame):
        """Queue a frame; c None starts it without looking at o_conn_ready."""
        source = self.env.msg_src
        if not self.active:
            self.active = True
            source.pause = True
            self.env.cycle_hooks.append(self.hook)
        self.queue.append(c)
        source.send_nowait(frame)

    def pending(self):
        return len(self.queue)

    def hook(self, t):
        env = self.env
        source = env.msg_src
        if env.in_reset:
            self.queue.clear()
            self.last_first.clear()
            source.pause = True
            return
        dut = env.dut
        presenting = int(dut.i_msg_tvalid.value)
        finishing = presenting and int(dut.o_msg_tready.value) and int(dut.i_msg_tlast.value)
        if presenting and not finishing:
            source.pause = False
            return
        if not self.queue:
            source.pause = True
            return
        c = self.queue[0]
        ready = c is None or int(env.dut.o_conn_ready.value) >> c & 1
        if env.trace:
            env.log.info("cycle %d: pacer for connection %s sees o_conn_ready %#x", t, c, int(env.dut.o_conn_ready.value))
        if ready and self.last_first.get(c, -10) < t:
            self.queue.popleft()
            self.last_first[c] = t + 1
            source.pause = False
        else:
            source.pause = True


# ACKNOWLEDGEMENT DELAYS


class AckTracker:
    """Time from each segment that must be answered to the end of a good frame that carries rcv_nxt or later."""

    def __init__(self, env):
        self.env = env
        self.bound = None
        self.delays = []
        self.clear()

    def clear(self):
        self.waiting = {}

    def segment(self, c, cycle):
        conn = self.env.model.conns[c]
        self.waiting.setdefault(c, deque()).append((conn.rcv_nxt, cycle))

    def frame(self, c, ack, end):
        queue = self.waiting.get(c)
        while queue and seq_diff(ack, queue[0][0]) >= 0:
            _, cycle = queue.popleft()
            delay = end - cycle
            self.delays.append(delay)
            if self.bound is not None and delay > self.bound:
                self.env.model.error(f"connection {c}: segment of cycle {cycle} acknowledged after {delay} cycles, bound {self.bound}")

    def check_all_answered(self):
        for c, queue in self.waiting.items():
            if queue:
                self.env.model.error(f"connection {c}: {len(queue)} segments never answered, first from cycle {queue[0][1]}")


# VERDICT DRIVER


class VerdictDriver:
    """Offers the n-th verdict policy(n) = (pass, delay) cycles after the n-th speculative first beat."""

    def __init__(self, env):
        self.env = env
        self.policy = self.default_policy
        self.rng = random.Random(5)
        self.decided = {}
        self.hold = False  # while set, a test drives the verdict port itself

    def default_policy(self, index):
        latency = self.env.model.verdict_latency
        return self.rng.random() < 0.6, max(1, latency + self.rng.randint(-6, 3))

    def forget(self):
        """Drop the decisions taken for verdicts not yet given, so the policy is asked again."""
        self.decided.clear()

    async def run(self):
        d = self.env.dut
        d.i_verdict_valid.value = 0
        d.i_verdict_pass.value = 0
        model = self.env.model
        while True:
            await RisingEdge(d.i_clk)
            t = self.env.cycle + 1
            if model.in_reset:
                self.decided.clear()
                d.i_verdict_valid.value = 0
                continue
            if self.hold:
                continue
            index = model.verdicts_in
            valid = 0
            if index < len(model.spec_first_cycles):
                if index not in self.decided:
                    self.decided[index] = self.policy(index)
                passed, delay = self.decided[index]
                if t >= model.spec_first_cycles[index] + delay:
                    valid = 1
                    d.i_verdict_pass.value = int(passed)
            d.i_verdict_valid.value = valid


# ENVIRONMENT


class ReadyDriver:
    """Drives a tready input from ready(cycle), for tests that place stalls in exact cycles."""

    def __init__(self, env, handle, ready):
        self.env = env
        self.handle = handle
        self.ready = ready

    async def run(self):
        self.handle.value = 0
        while True:
            await RisingEdge(self.env.dut.i_clk)
            self.handle.value = int(bool(self.ready(self.env.cycle + 1)))


class Env:
    def __init__(self, dut, seed=1, mac_ready=None):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        self.rng = random.Random(seed)
        self.connections, self.send_buffer = parameters()
        self.model = EngineModel(self.connections, self.send_buffer, log=LimitedLog(self.log, ERROR_LOG_LIMIT))
        self.model.listeners.append(self._on_model_event)
        self.setups = {}
        self.waiters = []
        self.cycle_hooks = []
        self.subscribers = []
        self.write_log = []
        self.read_log = []
        self.rx_log = []
        # (first, last offer, end, kind, connection, message serial, abort); kind is message, retransmit, ack,
        # probe, host, old (granted before its connection closed) or unknown
        self.frame_log = []
        self.app_log = []  # (first cycle, end cycle, connection, bytes, expected packet)
        self.app_bytes = {}
        self.host_waits = []  # cycles from a host frame's last input beat to its first beat on the MAC stream
        self.stats = dict(msg_valid_not_ready=0, mac_idle_between=0)
        self.results = {}
        self.first_cycles_after_reset = []
        self.trace = bool(os.environ.get("PRG_TRACE"))
        check_ports(dut)

        dut.i_rst_n.value = Immediate(0)
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)
        reset = dict(reset=dut.i_rst_n, reset_active_level=False)
        # The sources are not tied to reset, so a beat can wait at reset release and a frame cut by reset goes on.
        self.msg_src = AxiStreamSource(
            PortBus(dut, tdata="i_msg_tdata", tvalid="i_msg_tvalid", tready="o_msg_tready", tlast="i_msg_tlast",
                    tkeep="i_msg_tkeep", tuser="i_msg_tuser"),
            dut.i_clk,
        )
        self.mac_rx_src = AxiStreamSource(
            PortBus(dut, tdata="i_mac_rx_tdata", tvalid="i_mac_rx_tvalid", tlast="i_mac_rx_tlast",
                    tkeep="i_mac_rx_tkeep", tuser="i_mac_rx_tuser"),
            dut.i_clk,
        )
        self.host_tx_src = AxiStreamSource(
            PortBus(dut, tdata="i_host_tx_tdata", tvalid="i_host_tx_tvalid", tready="o_host_tx_tready",
                    tlast="i_host_tx_tlast", tkeep="i_host_tx_tkeep"),
            dut.i_clk,
        )
        self.mac_tx_sink = None
        if mac_ready is None:
            self.mac_tx_sink = AxiStreamSink(
                PortBus(dut, tdata="o_mac_tx_tdata", tvalid="o_mac_tx_tvalid", tready="i_mac_tx_tready",
                        tlast="o_mac_tx_tlast", tkeep="o_mac_tx_tkeep", tuser="o_mac_tx_tuser"),
                dut.i_clk,
                **reset,
            )
        else:
            cocotb.start_soon(ReadyDriver(self, dut.i_mac_tx_tready, mac_ready).run())
        self.app_sink = AxiStreamSink(
            PortBus(dut, tdata="o_app_tdata", tvalid="o_app_tvalid", tready="i_app_tready", tlast="o_app_tlast",
                    tkeep="o_app_tkeep", tuser="o_app_tuser"),
            dut.i_clk,
            **reset,
        )
        self.host_rx_sink = AxiStreamSink(
            PortBus(dut, tdata="o_host_rx_tdata", tvalid="o_host_rx_tvalid", tready="i_host_rx_tready",
                    tlast="o_host_rx_tlast", tkeep="o_host_rx_tkeep"),
            dut.i_clk,
            **reset,
        )
        write_bus = AxiLiteWriteBus(
            PortBus(dut, awaddr="i_csr_awaddr", awvalid="i_csr_awvalid", awready="o_csr_awready"),
            PortBus(dut, wdata="i_csr_wdata", wvalid="i_csr_wvalid", wready="o_csr_wready", wstrb="i_csr_wstrb"),
            PortBus(dut, bvalid="o_csr_bvalid", bready="i_csr_bready", bresp="o_csr_bresp"),
        )
        read_bus = AxiLiteReadBus(
            PortBus(dut, araddr="i_csr_araddr", arvalid="i_csr_arvalid", arready="o_csr_arready"),
            PortBus(dut, rdata="o_csr_rdata", rvalid="o_csr_rvalid", rready="i_csr_rready", rresp="o_csr_rresp"),
        )
        # The register master is not tied to reset, so a test can start an access in the first cycle after it.
        self.csr = AxiLiteMaster(AxiLiteBus(write_bus, read_bus), dut.i_clk)
        self.strobes = {}
        self._drive_strobes()

        self.acks = AckTracker(self)
        self.pacer = MessagePacer(self)
        self.peer = Peer(self, random.Random(seed * 7 + 1))
        self.verdicts = VerdictDriver(self)
        self.monitor = Monitor(dut, self)
        cocotb.start_soon(self.monitor.run())
        cocotb.start_soon(self.verdicts.run())
        self.peer_task = None

    # CYCLES

    @property
    def cycle(self):
        return self.monitor.cycle

    @property
    def in_reset(self):
        return self.model.in_reset

    def _tick(self, t):
        for hook in self.cycle_hooks:
            hook(t)
        if self.waiters:
            keep = []
            for predicate, event in self.waiters:
                if predicate():
                    event.set()
                else:
                    keep.append((predicate, event))
            self.waiters = keep

    async def wait_for(self, predicate):
        if predicate():
            return
        event = Event()
        self.waiters.append((predicate, event))
        await event.wait()

    async def edge(self, count=1):
        await ClockCycles(self.dut.i_clk, count)

    async def drive_at(self, cycle):
        """Return right after the edge that starts the given cycle, so writes land in that cycle."""
        while self.cycle + 1 < cycle:
            await RisingEdge(self.dut.i_clk)
        if self.cycle + 1 != cycle:
            raise AssertionError(f"cycle {cycle} already passed (now {self.cycle + 1})")

    def first_cycle_after_reset(self, t):
        self.first_cycles_after_reset.append(t)

    # MODEL EVENTS

    def _on_model_event(self, kind, item, cycle):
        if kind == "pending_set":
            self.acks.segment(item, cycle)
        if kind in ("close", "open"):
            # A closed connection owes no ACK, and a reopened one starts afresh.
            self.acks.waiting.pop(item[0] if kind == "close" else item, None)
        if kind == "reset":
            self.acks.clear()
            self.peer.clear()
            self.app_bytes.clear()
            for sink in self.sinks():
                sink.clear()
        for subscriber in self.subscribers:
            subscriber(kind, item, cycle)
        if self.trace:
            self.log.info("cycle %d: %s %s", cycle, kind, describe(item))

    def tx_frame(self, first, last_offer, end, data, abort):
        before = len(self.frame_log)
        events = []
        self.subscribers.append(lambda kind, item, cycle: events.append((kind, item)))
        try:
            self.model.tx_frame(first, last_offer, end, data, abort)
        finally:
            self.subscribers.pop()
        kind, serial, conn, ack = "unknown", None, None, None
        for name, item in events:
            if name == "tx_host":
                kind = "host"
                self.host_waits.append(item[2] - item[1])
            elif name == "tx_ack":
                kind, conn, ack = "ack", item[0], item[1].ack
            elif name == "tx_message":
                kind, serial, conn, ack = "message", item[0].serial, item[0].conn, item[1].ack
            elif name == "tx_retransmit":
                kind, serial, conn, ack = "retransmit", item[0].serial, item[0].conn, item[1].ack
            elif name == "tx_probe":
                kind, conn, ack = "probe", item[0], item[1].ack
            elif name == "tx_old":
                kind, conn = "old", item[0]
        self.frame_log.append((first, last_offer, end, kind, conn, serial, bool(abort)))
        if conn is not None and ack is not None and not abort:
            self.acks.frame(conn, ack, end)
        if kind != "host":
            self.peer.on_frame(data, bool(abort), end)
        if self.mac_tx_sink is not None:
            self.mac_tx_sink.clear()
        return len(self.frame_log) > before

    def app_packet(self, first, end, conn, data):
        packet = self.model.app_packet(first, end, conn, data)
        self.app_bytes.setdefault(conn, bytearray()).extend(data)
        self.app_log.append((first, end, conn, data, packet))
        self.app_sink.clear()
        self.host_rx_sink.clear()

    def stats_message_cycle(self, valid, ready):
        if valid and not ready:
            self.stats["msg_valid_not_ready"] += 1

    def stats_mac_cycle(self, t, valid, ready):
        pass

    # RESET AND SETUP

    async def reset(self, cycles=4):
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, cycles)
        self.dut.i_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    async def start(self, connections=None, verdict_latency=None, ttl=None, tos=None, irq_enable=0xF, **setup):
        """Reset, write the local addresses and open connections with random setups."""
        await self.reset()
        self.outputs_ready()
        await self.write_ok(Reg.LOCAL_MAC_HI, LOCAL_MAC >> 32)
        await self.write_ok(Reg.LOCAL_MAC_LO, LOCAL_MAC & MASK32)
        await self.write_ok(Reg.LOCAL_IP, LOCAL_IP)
        ttl = self.rng.randint(1, 255) if ttl is None else ttl
        tos = self.rng.randrange(256) if tos is None else tos
        await self.write_ok(Reg.IP_CONFIG, ttl | tos << 8)
        if verdict_latency is not None:
            await self.write_ok(Reg.VERDICT_LATENCY, verdict_latency)
        await self.write_ok(Reg.IRQ_ENABLE, irq_enable)
        count = self.connections if connections is None else connections
        for c in range(count):
            await self.open(c, **setup)

    async def open(self, c, **setup):
        conf = await self.setup(c, **setup)
        await self.write_ok(Reg.COMMAND, command(Opcode.OPEN, c))
        return conf

    async def setup(self, c, **setup):
        """Write the setup registers of c; the peer takes the connection on, to be opened by the caller."""
        conf = ConnSetup(c, self.rng, **setup)
        for address, value in conf.writes():
            await self.write_ok(address, value)
        self.setups[c] = conf
        self.peer.add(
            PeerConnection(
                c, LOCAL_MAC, LOCAL_IP, conf.local_port, conf.remote_mac, conf.remote_ip, conf.remote_port,
                conf.snd_start, conf.rcv_start, conf.window, conf.scale, conf.rcv_window,
            )
        )
        return conf

    # REGISTER ACCESS

    async def write(self, address, value):
        result = await self.csr.write(int(address), (value & MASK32).to_bytes(4, "little"))
        return int(result.resp)

    async def read(self, address):
        result = await self.csr.read(int(address), 4)
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        if resp != Resp.OKAY:
            raise AssertionError(f"write {int(address):#05x} <= {value:#x} answered {resp}")

    async def write_strobe(self, address, value, strobe):
        data = (value & MASK32).to_bytes(4, "little")
        self.strobes[id(data)] = [data, strobe & 0xF, False]
        try:
            result = await self.csr.write(int(address), data)
        finally:
            _, _, applied = self.strobes.pop(id(data))
        if not applied:
            raise AssertionError(f"write {int(address):#05x} went out without its WSTRB {strobe:#x}")
        return int(result.resp)

    def _drive_strobes(self):
        # cocotbext-axi derives WSTRB from the address and length, so the W beat of a write_strobe command is
        # changed on its way to the channel. The command is known by its data object, which the master keeps.
        master = self.csr.write_if
        send = master.w_channel.send

        async def send_with_strobe(beat):
            command_ = master.current_write_command
            entry = self.strobes.get(id(command_.data)) if command_ is not None else None
            if entry is not None and entry[0] is command_.data:
                beat.wstrb = entry[1]
                entry[2] = True
            await send(beat)

        master.w_channel.send = send_with_strobe

    # TRAFFIC

    def message_frame(self, c, payload, spec=False, length=None, beats_sent=None):
        """The message as beats on the input, with random bytes and tkeep where the engine must ignore them."""
        length = len(payload) if length is None else length
        count = beats(max(1, len(payload))) if beats_sent is None else beats_sent
        data = bytes(payload) + bytes(self.rng.randrange(256) for _ in range(count * BEAT_BYTES - len(payload)))
        data = data[: count * BEAT_BYTES]
        user = (length & 0x1FF) | (c & 0x1F) << 9 | int(spec) << 14 | self.rng.randrange(2) << 15
        # cocotbext-axi drives a beat's tuser from its last byte, so each beat's bytes share one value.
        users = [user] * BEAT_BYTES
        for _ in range(count - 1):
            users += [self.rng.randrange(1 << 16)] * BEAT_BYTES
        keep = [self.rng.randrange(2) for _ in range(count * BEAT_BYTES)]
        return AxiStreamFrame(data, tkeep=keep, tuser=users)

    def send_message(self, c, payload, spec=False):
        frame = self.message_frame(c, payload, spec)
        if self.pacer.active:
            self.pacer.send(None, frame)
        else:
            self.msg_src.send_nowait(frame)

    def send_paced(self, c, payload, spec=False):
        """Queue a message that starts only when o_conn_ready has shown room for it."""
        self.pacer.send(c, self.message_frame(c, payload, spec))

    def random_payload(self, length):
        return bytes(self.rng.randrange(256) for _ in range(length))

    async def send_at(self, frame, start, gaps=None):
        """Offer the first beat of a message in cycle start; gaps maps a beat index to idle cycles before it."""
        gaps = gaps or {}
        await self.msg_src.wait()
        self.msg_src.pause = True
        self.msg_src.send_nowait(frame)
        # The source reads pause at the clock edge, so it is set in the settled phase of the cycle before.
        await self.wait_for(lambda: self.cycle >= start - 1)
        if self.cycle != start - 1:
            raise AssertionError(f"send_at: cycle {start} already passed (now {self.cycle + 1})")
        plan = []
        for beat in range(len(frame.tdata) // BEAT_BYTES):
            plan.extend([False] * gaps.get(beat, 0) + [True])
        for drive in plan:
            self.msg_src.pause = not drive
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
        self.msg_src.pause = False

    def host_frame(self, data):
        self.host_tx_src.send_nowait(AxiStreamFrame(bytes(data)))

    def receive(self, data, fcs_bad=False):
        """Queue a frame on the MAC receive input; beats go back to back with those queued before.

        tuser is random on every beat but the last, where only the FCS mark is defined.
        """
        data = bytes(data)
        users = []
        for _ in range(beats(len(data)) - 1):
            users += [self.rng.randrange(2)] * BEAT_BYTES
        users += [int(fcs_bad)] * (len(data) - len(users))
        self.mac_rx_src.send_nowait(AxiStreamFrame(data, tuser=users))

    def sinks(self):
        return [sink for sink in (self.mac_tx_sink, self.app_sink, self.host_rx_sink) if sink is not None]

    def outputs_ready(self):
        for sink in self.sinks():
            sink.clear_pause_generator()
            sink.pause = False

    def backpressure(self, mac=None, app=None, host=None):
        for sink, generator in ((self.mac_tx_sink, mac), (self.app_sink, app), (self.host_rx_sink, host)):
            if generator is not None and sink is not None:
                sink.set_pause_generator(generator)

    def start_peer(self):
        if self.peer_task is None:
            self.peer_task = cocotb.start_soon(self.peer.run())

    # QUIET POINTS

    def idle(self):
        return (
            self.msg_src.idle()
            and self.mac_rx_src.idle()
            and self.host_tx_src.idle()
            and self.peer.idle()
            and not self.model.outstanding()
        )

    async def quiesce(self, max_cycles=40000):
        """Wait until every source is empty, the peer has nothing to send and the model has settled."""
        start = self.cycle
        while not (self.idle() and self.model.settled(self.cycle)):
            await RisingEdge(self.dut.i_clk)
            if self.cycle - start > max_cycles:
                raise AssertionError(
                    f"engine not quiet after {max_cycles} cycles; model waits for {self.model.outstanding()[:4]}, "
                    f"peer {self.peer.describe_waits()}"
                )
        self.model.settle()

    async def check_registers(self):
        """Counters, interrupt status and every opened connection's registers against the model."""
        ok = True
        model = self.model
        read = {}
        for k in Counter:
            value, resp = await self.read(counter_address(k))
            read[k] = value
            low, high = model.counter_range(k)
            if not low <= value <= high or resp != Resp.OKAY:
                expected = f"{low}" if low == high else f"{low} to {high}"
                model.error(f"counter {k.name} reads {value} (resp {resp}), model {expected}")
                ok = False
        if model.conserved and model.conservation(read):
            model.error(f"MSG_ACCEPTED {read[Counter.MSG_ACCEPTED]} differs by {model.conservation(read)} from the end-state counters and the messages held")
            ok = False
        await self.read(Reg.TIME)
        value, _ = await self.read(Reg.IRQ_STATUS)
        if (value ^ model.irq_status) & ~model.irq_loose:
            model.error(f"IRQ_STATUS reads {value:#x}, model {model.irq_status:#x}")
            ok = False
        for c, conn in enumerate(model.conns):
            if conn.open_cycle is None:
                continue
            fields = {}
            regs = (ConnReg.STATE, ConnReg.SND_UNA, ConnReg.SND_NXT, ConnReg.SND_GNT, ConnReg.RCV_NXT, ConnReg.SND_WND,
                    ConnReg.TIMER, ConnReg.RECOVER)
            errors = len(model.errors)
            for reg in regs:
                fields[reg], _ = await self.read(conn_address(c, reg))
            expected = {
                ConnReg.SND_UNA: conn.snd_una,
                ConnReg.SND_NXT: conn.snd_nxt,
                ConnReg.SND_GNT: conn.snd_gnt,
                ConnReg.RCV_NXT: conn.rcv_nxt,
                ConnReg.SND_WND: conn.snd_wnd,
            }
            for reg, value in expected.items():
                if reg not in conn.loose and fields[reg] != value:
                    model.error(f"connection {c} {reg.name} reads {fields[reg]:#010x}, model {value:#010x}")
            if ConnReg.STATE not in conn.loose and (fields[ConnReg.STATE] ^ conn.state_word()) & 0x37:
                model.error(f"connection {c} STATE reads {fields[ConnReg.STATE]:#x}, model {conn.state_word():#x}")
            ok = ok and len(model.errors) == errors
            # The window bound holds only at a grant, which the model checks frame by frame, because reordered
            # window-only ACKs can leave a smaller window behind bytes already sent.
            una, nxt, gnt = (fields[r] for r in (ConnReg.SND_UNA, ConnReg.SND_NXT, ConnReg.SND_GNT))
            if not ((nxt - una) & MASK32) <= ((gnt - una) & MASK32):
                model.error(f"connection {c}: snd_una {una:#x}, snd_nxt {nxt:#x}, snd_gnt {gnt:#x} out of order")
                ok = False
        return ok

    # COMMANDS AND CONNECTION REGISTERS

    async def command(self, opcode, c=0):
        """Write a command; returns the response, which the model checks."""
        return await self.write(Reg.COMMAND, command(opcode, c))

    async def drain(self, c, wait=True, max_cycles=400000):
        """DRAIN c; with wait, return once the model has seen the drain end (or the connection fail)."""
        resp = await self.command(Opcode.DRAIN, c)
        if wait and resp == Resp.OKAY:
            await self.wait_closed(c, max_cycles)
        return resp

    async def abort(self, c):
        return await self.command(Opcode.ABORT, c)

    async def reopen(self, c, **setup):
        """Write a new setup for a connection that is not live and OPEN it; returns the setup."""
        conf = await self.setup(c, **setup)
        await self.write_ok(Reg.COMMAND, command(Opcode.OPEN, c))
        return conf

    async def wait_closed(self, c, max_cycles=400000):
        start = self.cycle
        conn = self.model.conns[c]
        while conn.live:
            await RisingEdge(self.dut.i_clk)
            if self.cycle - start > max_cycles:
                raise AssertionError(f"connection {c} still {conn.state.name.lower()} after {max_cycles} cycles")

    async def set_timer(self, timeout=None, backoff_limit=None, retry_limit=None):
        """Write RETRANSMIT_TIMEOUT (ticks of 256 cycles) and the fields of RETRANSMIT_LIMITS that are given."""
        if timeout is not None:
            await self.write_ok(Reg.RETRANSMIT_TIMEOUT, timeout)
        if backoff_limit is not None or retry_limit is not None:
            limits = self.model.regs[Reg.RETRANSMIT_LIMITS]
            if backoff_limit is not None:
                limits = limits & ~0xF | backoff_limit & 0xF
            if retry_limit is not None:
                limits = limits & ~0xF00 | (retry_limit & 0xF) << 8
            await self.write_ok(Reg.RETRANSMIT_LIMITS, limits)

    async def read_state(self, c):
        """STATE of c as a dict of its fields; the model checks the read."""
        value, _ = await self.read(conn_address(c, ConnReg.STATE))
        return decode_state(value)

    async def read_timer(self, c):
        """(ticks left, running) of c's retransmission timer."""
        value, _ = await self.read(conn_address(c, ConnReg.TIMER))
        return value & 0xFFFF, bool(value & TIMER_RUNNING)

    async def read_recover(self, c):
        value, _ = await self.read(conn_address(c, ConnReg.RECOVER))
        return value

    async def read_counter(self, k):
        value, _ = await self.read(counter_address(k))
        return value

    # END OF TEST

    def finish(self, streams=True):
        model = self.model
        model.finish()
        self.acks.check_all_answered()
        if streams:
            self.peer.check_streams(model, self.app_bytes)
        self._write_stats()
        errors = model.errors + self.peer.errors
        if errors:
            raise AssertionError(f"{len(errors)} errors, first: {errors[0]}")

    def _write_stats(self):
        path = os.environ.get("PRG_STATS")
        if not path:
            return
        record = dict(module=os.environ.get("PRG_MODULE", ""), test=os.environ.get("PRG_TEST", ""))
        record.update(self.results)
        with open(path, "a") as stream:
            stream.write(json.dumps(record) + "\n")


def check_ports(dut):
    """Fail at once on a missing or narrow port that the monitor reads only on some beats."""
    for name, width in (("o_host_rx_tuser", HOST_RX_USER_BITS),):
        try:
            handle = getattr(dut, name)
        except AttributeError:
            raise AssertionError(f"the design has no port {name}") from None
        if len(handle) != width:
            raise AssertionError(f"port {name} has {len(handle)} bits, expected {width}")


def decode_state(value):
    return dict(
        state=State(value & 7) if value & 7 in State._value2member_map_ else value & 7,
        generation=value >> 4 & 3,
        pending_ack=bool(value >> 8 & 1),
        fin_received=bool(value >> 9 & 1),
        go_back=bool(value >> 10 & 1),
        probe_wanted=bool(value >> 11 & 1),
        dup_acks=value >> STATE_DUP_SHIFT & 3,
        ack_owed=bool(value & STATE_ACK_OWED),
        retries=value >> STATE_RETRIES_SHIFT & 0xF,
        backoff=value >> STATE_BACKOFF_SHIFT & 0xF,
    )


def describe(item):
    if hasattr(item, "payload_length"):
        return f"seq {item.seq:#x} ack {item.ack:#x} flags {item.flags:#x} {item.payload_length} bytes"
    if isinstance(item, tuple):
        return "(" + ", ".join(describe(x) for x in item) + ")"
    if hasattr(item, "describe"):
        return item.describe()
    if isinstance(item, (bytes, bytearray)):
        return f"{len(item)} bytes"
    return str(item)


class StallWindow:
    """MAC ready for Env: low for `cycles` cycles from cycle `start`, high otherwise and while `start` is None."""

    def __init__(self):
        self.start = None
        self.cycles = 0

    def __call__(self, cycle):
        return self.start is None or not self.start <= cycle < self.start + self.cycles


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


def phased_pauses(rng, phases):
    """Alternates stretches: each phase is (length range, pause probability)."""
    while True:
        (low, high), probability = rng.choice(phases)
        for _ in range(rng.randint(low, high)):
            yield rng.random() < probability


# PLACED REGISTER WRITES


class PlacedWrite:
    """A write for PlacedWriter; its handshake cycles and response are filled in as it goes."""

    def __init__(self, address, data, strobe=0xF, start=None):
        self.address = int(address)
        self.data = data & MASK32
        self.strobe = strobe & 0xF
        self.start = start  # first cycle in which AW and W are presented
        self.aw_cycle = self.w_cycle = self.b_cycle = None
        self.resp = None

    def describe(self):
        return (f"write {self.address:#05x} <= {self.data:#010x} presented from cycle {self.start}, "
                f"AW in {self.aw_cycle}, W in {self.w_cycle}, BVALID in {self.b_cycle}, BRESP {self.resp}")


class PlacedWriter:
    """Drives the register write channels pin by pin, so AW, W and B handshakes fall in chosen cycles.

    cocotbext-axi places handshakes where its queues allow, so a test that needs a write presented in an exact
    cycle takes the write channels from the master, runs its writes and hands the channels back. BREADY is held
    high meanwhile. Reads go on through the master as usual.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.master = env.csr.write_if
        self.held = False

    def _channels(self):
        return (self.master.aw_channel, self.master.w_channel, self.master.b_channel)

    def _check_master_idle(self):
        if not (self.master.idle() and self.master.aw_channel.idle() and self.master.w_channel.idle()):
            raise AssertionError("a register write went to the master while placed writes held the write channels")

    async def take(self):
        """Stop the master's write channels; returns right after a clock edge, with nothing presented."""
        if self.held:
            raise AssertionError("the write channels are already taken")
        self._check_master_idle()
        d = self.dut

        # Each channel is held in its own reset, which stops its driver and lets go of the pins for the writer.
        await RisingEdge(d.i_clk)
        for channel in self._channels():
            channel.assert_reset(True)
        self.held = True
        await RisingEdge(d.i_clk)
        d.i_csr_awvalid.value = 0
        d.i_csr_wvalid.value = 0
        d.i_csr_bready.value = 1

    def release(self):
        """Hand the channels back after run(), which leaves BVALID low."""
        self._check_master_idle()
        for channel in self._channels():
            channel.assert_reset(False)
        self.held = False

    async def run(self, writes, max_cycles=200):
        """Present each write from its start cycle, in list order on each channel, until every response is in."""
        if not self.held:
            raise AssertionError("take() the write channels before placed writes")
        d = self.dut
        env = self.env
        aw_queue = deque(writes)
        w_queue = deque(writes)
        b_queue = deque(writes)
        first = None
        while b_queue:
            await RisingEdge(d.i_clk)
            t = env.cycle + 1
            if first is None:
                first = t
                late = [w for w in writes if w.start < t]
                if late:
                    raise AssertionError(f"placed write start {late[0].start} already passed (now {t})")
            if t - first > max_cycles:
                raise AssertionError(f"placed writes not answered after {max_cycles} cycles: {b_queue[0].describe()}")
            if env.in_reset:
                raise AssertionError("reset during placed writes")
            self._check_master_idle()

            # Drive this cycle
            aw = aw_queue[0] if aw_queue and aw_queue[0].start <= t else None
            w = w_queue[0] if w_queue and w_queue[0].start <= t else None
            d.i_csr_awvalid.value = int(aw is not None)
            if aw is not None:
                d.i_csr_awaddr.value = aw.address
            d.i_csr_wvalid.value = int(w is not None)
            if w is not None:
                d.i_csr_wdata.value = w.data
                d.i_csr_wstrb.value = w.strobe

            # Handshakes of this cycle
            await ReadOnly()
            if aw is not None and int(d.o_csr_awready.value):
                aw.aw_cycle = t
                aw_queue.popleft()
            if w is not None and int(d.o_csr_wready.value):
                w.w_cycle = t
                w_queue.popleft()
            if int(d.o_csr_bvalid.value):
                write = b_queue[0]
                if write.aw_cycle is None or write.w_cycle is None:
                    raise AssertionError(f"BVALID in cycle {t} before the handshakes of {write.describe()}")
                write.b_cycle = t
                write.resp = int(d.o_csr_bresp.value)
                b_queue.popleft()

        await RisingEdge(d.i_clk)
        d.i_csr_awvalid.value = 0
        d.i_csr_wvalid.value = 0
        await ReadOnly()
        if int(d.o_csr_bvalid.value):
            raise AssertionError(f"BVALID in cycle {env.cycle} after every placed write was answered")
        return writes
