import importlib
import json
import logging
import os
import random
import statistics
import sys
from collections import Counter, defaultdict, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge
from cocotbext.axi import (
    AxiLiteBus,
    AxiLiteMaster,
    AxiLiteReadBus,
    AxiLiteWriteBus,
    AxiStreamFrame,
    AxiStreamSink,
    AxiStreamSource,
)

DV = Path(__file__).resolve().parent.parent
BLOCK_PACKAGES = ("model", "tb")


def _block_module(name):
    return name.split(".")[0] in BLOCK_PACKAGES


def import_testbench(folder, names):
    """Import modules of one block's testbench and move its packages aside.

    Both testbenches name their packages model and tb, so each is imported with its own folder first on the path,
    and its modules keep the names they bound at import.
    """
    saved = {name: sys.modules.pop(name) for name in list(sys.modules) if _block_module(name)}
    sys.path.insert(0, str(folder))
    try:
        loaded = {name: importlib.import_module(name) for name in names}
        for name in list(sys.modules):
            if _block_module(name):
                del sys.modules[name]
        return loaded
    finally:
        sys.path.remove(str(folder))
        sys.modules.update(saved)


_gate = import_testbench(DV, ["tb.env", "tb.stimulus", "model.gate", "model.records"])
_engine = import_testbench(DV / "oe", ["tb.env", "model.engine", "model.packets", "model.registers"])

gate_tb = _gate["tb.env"]
gate_stimulus = _gate["tb.stimulus"]
gate_model = _gate["model.gate"]
gate_records = _gate["model.records"]
engine_tb = _engine["tb.env"]
engine_model = _engine["model.engine"]
engine_packets = _engine["model.packets"]
engine_registers = _engine["model.registers"]

Reason = gate_records.Reason
ReportType = gate_records.ReportType
GateReg = gate_records.Reg
InstLimits = gate_model.InstLimits
AcctLimits = gate_model.AcctLimits
GATE_LATENCY = gate_model.LATENCY
GRANT_LEAD = engine_model.GRANT_LEAD  # a frame is granted at the latest this many cycles before its first beat
EngineReg = engine_registers.Reg
EngineCounter = engine_registers.Counter

CLOCK_NS = 4
ERROR_LOG_LIMIT = 40
ORDER_BYTES = gate_records.ORDER_LENGTH
BEAT_BYTES = gate_records.BEAT_BYTES
SERIAL_OFFSET = BEAT_BYTES  # serial of the order in the first bytes of beat 1, which the gate forwards untouched
FRAME_BEATS = engine_packets.beats(engine_packets.HEADER_BYTES + ORDER_BYTES)

GATE_INSIDE = ("i_order_", "o_order_", "o_fwd_", "i_fwd_", "o_rej_", "i_rej_")
ENGINE_INSIDE = ("i_msg_", "o_msg_", "i_verdict_", "o_verdict_")


def parameters():
    accounts, instruments, open_orders = gate_tb.parameters()
    connections, send_buffer = engine_tb.parameters()
    return dict(ACCOUNTS=accounts, INSTRUMENTS=instruments, OPEN_ORDERS=open_orders, CONNECTIONS=connections,
                SEND_BUFFER=send_buffer)


def budget_ns(cycles):
    return int(cycles * CLOCK_NS)


def serial_of(data):
    return int.from_bytes(bytes(data[SERIAL_OFFSET : SERIAL_OFFSET + 4]), "little")


# PORT VIEWS


class BlockView:
    """One block's port names as its own testbench uses them.

    Ports that the adapter wires inside the top are read at the block's instance. The rest are ports of the top,
    where the register port carries a prefix.
    """

    def __init__(self, top, instance, prefix, inside):
        self._top = top
        self._instance = instance
        self._prefix = prefix
        self._inside = inside

    def __getattr__(self, name):
        if name.startswith("_"):
            raise AttributeError(name)
        if "_csr_" in name:
            return getattr(self._top, name.replace("_csr_", f"_{self._prefix}_csr_", 1))
        if name.startswith(self._inside) or not hasattr(self._top, name):
            return getattr(self._instance, name)
        return getattr(self._top, name)


def csr_master(top, prefix):
    def port(name):
        return f"{name[:2]}{prefix}_{name[2:]}"

    def bus(**members):
        return gate_tb.PortBus(top, **{key: port(value) for key, value in members.items()})

    write_bus = AxiLiteWriteBus(
        bus(awaddr="i_csr_awaddr", awvalid="i_csr_awvalid", awready="o_csr_awready"),
        bus(wdata="i_csr_wdata", wvalid="i_csr_wvalid", wready="o_csr_wready", wstrb="i_csr_wstrb"),
        bus(bvalid="o_csr_bvalid", bready="i_csr_bready", bresp="o_csr_bresp"),
    )
    read_bus = AxiLiteReadBus(
        bus(araddr="i_csr_araddr", arvalid="i_csr_arvalid", arready="o_csr_arready"),
        bus(rdata="o_csr_rdata", rvalid="o_csr_rvalid", rready="i_csr_rready", rresp="o_csr_rresp"),
    )
    return AxiLiteMaster(AxiLiteBus(write_bus, read_bus), top.i_clk)


# GATE SIDE


class GateSide(gate_tb.Env):
    """The gate's environment on the adapter top: its monitor, model, commit monitor and register port."""

    def __init__(self, top, log):
        self.dut = BlockView(top, top.gate, "gate", GATE_INSIDE)
        self.log = log
        self.accounts, self.instruments, self.open_orders = gate_tb.parameters()
        self.sets = self.open_orders // gate_records.OOT_WAYS
        self.model = gate_model.GateModel(
            self.accounts, self.instruments, self.open_orders, log=gate_tb.LimitedLog(log, ERROR_LOG_LIMIT)
        )
        self.model.listeners.append(self._on_model_event)
        self.csr_outstanding = 0
        self.waiters = []
        self.forwarded = []
        self.rejected = []
        self.verdicts = {}
        self.subscribers = []
        self.results = {}
        self.write_log = []
        self.read_log = []
        self.ready_log = deque(maxlen=8192)
        self.cycle_hooks = []
        self.sample_hooks = []

        for name in ("i_kill", "i_refp_valid", "i_refp_instrument", "i_refp_price", "i_refp_price_valid",
                     "i_refp_halt"):
            getattr(top, name).value = 0
        self.report_src = AxiStreamSource(
            gate_tb.PortBus(top, tdata="i_report_tdata", tvalid="i_report_tvalid", tready="o_report_tready",
                            tlast="i_report_tlast"),
            top.i_clk,
            reset=top.i_rst_n,
            reset_active_level=False,
        )
        self.csr = csr_master(top, "gate")
        self.strobes = {}
        self._drive_strobes()

        self.commits = gate_tb.CommitMonitor(self.dut, self)
        self.sample_hooks.append(lambda s: self.commits.sample(s.rst_n))
        self.monitor = gate_tb.Monitor(self.dut, self.model, self)
        cocotb.start_soon(self.monitor.run())

    def _on_model_event(self, kind, item, cycle):
        if kind == "reset":
            self.forwarded.clear()
            self.rejected.clear()
        elif kind == "output":
            (self.forwarded if item.code == 0 else self.rejected).append(item)
            self.verdicts[item.fields.token] = item.code
        for subscriber in self.subscribers:
            subscriber(kind, item, cycle)

    def sources_idle(self):
        return self.report_src.idle()


# ENGINE SIDE


class EngineSide(engine_tb.Env):
    """The engine's environment on the adapter top: its monitor, model, peer and register port."""

    def __init__(self, top, log, seed):
        self.dut = BlockView(top, top.engine, "oe", ENGINE_INSIDE)
        self.log = log
        self.rng = random.Random(seed)
        self.connections, self.send_buffer = engine_tb.parameters()
        self.model = engine_tb.EngineModel(
            self.connections, self.send_buffer, log=engine_tb.LimitedLog(log, ERROR_LOG_LIMIT)
        )
        self.model.listeners.append(self._on_model_event)
        self.setups = {}
        self.waiters = []
        self.cycle_hooks = []
        self.subscribers = []
        self.write_log = []
        self.read_log = []
        self.rx_log = []
        self.frame_log = []
        self.app_log = []
        self.app_bytes = {}
        self.host_waits = []
        self.stats = dict(msg_valid_not_ready=0, mac_idle_between=0)
        self.results = {}
        self.first_cycles_after_reset = []
        self.trace = bool(os.environ.get("PRG_TRACE"))

        def bus(**members):
            return engine_tb.PortBus(top, **members)

        reset = dict(reset=top.i_rst_n, reset_active_level=False)
        self.msg_src = None
        self.mac_rx_src = AxiStreamSource(
            bus(tdata="i_mac_rx_tdata", tvalid="i_mac_rx_tvalid", tlast="i_mac_rx_tlast", tkeep="i_mac_rx_tkeep",
                tuser="i_mac_rx_tuser"),
            top.i_clk,
        )
        self.host_tx_src = AxiStreamSource(
            bus(tdata="i_host_tx_tdata", tvalid="i_host_tx_tvalid", tready="o_host_tx_tready",
                tlast="i_host_tx_tlast", tkeep="i_host_tx_tkeep"),
            top.i_clk,
        )
        self.mac_tx_sink = AxiStreamSink(
            bus(tdata="o_mac_tx_tdata", tvalid="o_mac_tx_tvalid", tready="i_mac_tx_tready", tlast="o_mac_tx_tlast",
                tkeep="o_mac_tx_tkeep", tuser="o_mac_tx_tuser"),
            top.i_clk,
            **reset,
        )
        self.app_sink = AxiStreamSink(
            bus(tdata="o_app_tdata", tvalid="o_app_tvalid", tready="i_app_tready", tlast="o_app_tlast",
                tkeep="o_app_tkeep", tuser="o_app_tuser"),
            top.i_clk,
            **reset,
        )
        self.host_rx_sink = AxiStreamSink(
            bus(tdata="o_host_rx_tdata", tvalid="o_host_rx_tvalid", tready="i_host_rx_tready",
                tlast="o_host_rx_tlast", tkeep="o_host_rx_tkeep"),
            top.i_clk,
            **reset,
        )
        self.csr = csr_master(top, "oe")
        self.strobes = {}
        self._drive_strobes()

        self.acks = engine_tb.AckTracker(self)
        self.pacer = engine_tb.MessagePacer(self)
        self.peer = engine_tb.Peer(self, random.Random(seed * 7 + 1))
        self.verdicts = None
        self.monitor = engine_tb.Monitor(self.dut, self)
        cocotb.start_soon(self.monitor.run())
        self.peer_task = None

    def idle(self):
        return (
            self.mac_rx_src.idle()
            and self.host_tx_src.idle()
            and self.peer.idle()
            and not self.model.outstanding()
        )

    async def configure(self):
        self.outputs_ready()
        await self.write_ok(EngineReg.LOCAL_MAC_HI, engine_tb.LOCAL_MAC >> 32)
        await self.write_ok(EngineReg.LOCAL_MAC_LO, engine_tb.LOCAL_MAC & 0xFFFFFFFF)
        await self.write_ok(EngineReg.LOCAL_IP, engine_tb.LOCAL_IP)
        await self.write_ok(EngineReg.IP_CONFIG, self.rng.randint(1, 255) | self.rng.randrange(256) << 8)
        await self.write_ok(EngineReg.VERDICT_LATENCY, GATE_LATENCY)
        await self.write_ok(EngineReg.IRQ_ENABLE, 0xF)
        for c in range(self.connections):
            await self.open(c)


# LIMITS

TRADED = 6  # instruments 0 to 5 trade normally
HALTED = 6
UNREFERENCED = 7
REFERENCE_PRICE = 10_000
COLLAR = 40
MAX_QUANTITY = 400
POSITION_LIMIT = 900
NOTIONAL_ACCOUNT = 1  # tight maximum notional
NOTIONAL_LIMIT = 150 * (REFERENCE_PRICE + COLLAR)
RATE_ACCOUNT = 2  # small bucket
RATE_DEPTH = 3
RATE_REFILL = 1
WINDOW_LENGTH = 200


def gate_limits(accounts):
    inst = InstLimits(max_quantity=MAX_QUANTITY, collar=COLLAR, long_limit=POSITION_LIMIT,
                      short_limit=POSITION_LIMIT)
    instruments = {i: inst for i in range(UNREFERENCED + 1)}
    loose = AcctLimits(max_notional=1 << 40, depth=0xFFFF, refill=0xFFFF)
    table = {a: loose for a in range(accounts)}
    table[NOTIONAL_ACCOUNT] = loose._replace(max_notional=NOTIONAL_LIMIT)
    table[RATE_ACCOUNT] = loose._replace(depth=RATE_DEPTH, refill=RATE_REFILL)
    refs = {i: (REFERENCE_PRICE, True, i == HALTED) for i in range(HALTED + 1)}
    return instruments, table, refs


# TRAFFIC


class PlannedOrder:
    def __init__(self, serial, offset, phase, data, last_beat):
        self.serial = serial
        self.offset = offset  # cycles after the start of the traffic
        self.phase = phase
        self.data = data
        self.beats = len(data) // BEAT_BYTES
        self.last_beat = last_beat  # beat index with tlast
        self.account = data[3]


def plan_orders(rng, accounts, instruments, phases):
    """Orders for each phase, given as (name, count, spacing) where spacing(rng) is the gap to the next order.

    Most orders are well formed and aimed at the limits the test loads; a few are malformed or reuse a
    recent token.
    """
    plan = []
    offset = 0
    token = rng.randrange(1 << 16)
    recent = deque(maxlen=6)
    killed = accounts - 1
    for phase, count, spacing in phases:
        for _ in range(count):
            serial = len(plan) + 1
            roll = rng.random
            if roll() < 0.03:
                account = rng.randint(accounts, 255)
            elif roll() < 0.05:
                account = killed
            else:
                account = rng.randrange(killed)
            pick = roll()
            if pick < 0.04:
                instrument = HALTED
            elif pick < 0.08:
                instrument = UNREFERENCED
            elif pick < 0.09:
                instrument = rng.randint(instruments, 0xFFFF)
            else:
                instrument = rng.randrange(TRADED)
            side = rng.randrange(2) if roll() > 0.01 else 2
            quantity = rng.randint(1, MAX_QUANTITY + MAX_QUANTITY // 6) if roll() > 0.01 else 0
            price = REFERENCE_PRICE + rng.randint(-COLLAR - COLLAR // 4, COLLAR + COLLAR // 4)
            version = gate_records.VERSION if roll() > 0.01 else 2
            length = ORDER_BYTES if roll() > 0.01 else 48
            if recent and roll() < 0.03:
                chosen = rng.choice(list(recent))
            else:
                token = (token + rng.randint(1, 5)) & 0xFFFF
                chosen = token
            recent.append(chosen)
            shape = roll()
            beats = 2 if shape < 0.01 else 5 if shape < 0.02 else gate_records.ORDER_BEATS
            data = bytearray(gate_stimulus.order_bytes(rng, account, instrument, side, chosen, quantity, price,
                                                       version, length, beats))
            data[SERIAL_OFFSET : SERIAL_OFFSET + 4] = serial.to_bytes(4, "little")
            plan.append(PlannedOrder(serial, offset, phase, bytes(data), beats - 1))
            offset += spacing(rng)
    return plan


class Strategy:
    """Drives the strategy's order stream from a plan, each order no earlier than its planned cycle.

    An order also waits until its connection showed room on o_conn_ready in the cycle before, as a careful
    strategy does, and a second order of a connection never starts in the cycle after the first one's first beat.
    """

    def __init__(self, env):
        self.env = env
        self.top = env.dut
        self.queue = deque()
        self.start = None
        self.current = None
        self.beat = 0
        self.conn_ready = 0
        self.last_first = {}
        self.waits = Counter()  # cycles an order was due but held, by cause
        self.top.i_order_tvalid.value = 0
        self.top.i_order_tdata.value = 0
        self.top.i_order_tlast.value = 0

    def load(self, plan, start):
        self.queue = deque(plan)
        self.start = start
        self.waits = Counter()
        self.last_first = {}

    def idle(self):
        return not self.queue and self.current is None

    async def run(self):
        top = self.top
        connections = self.env.engine.connections
        while True:
            await RisingEdge(top.i_clk)
            now = self.env.cycle + 1
            if self.env.in_reset:
                self.current = None
                top.i_order_tvalid.value = 0
                await ReadOnly()
                continue
            if self.current is None and self.queue and now >= self.start + self.queue[0].offset:
                order = self.queue[0]
                c = order.account % connections
                if not self.conn_ready >> c & 1:
                    self.waits["connection room"] += 1
                elif self.last_first.get(c, -10) >= now - 1:
                    self.waits["same connection"] += 1
                else:
                    self.current = self.queue.popleft()
                    self.beat = 0
            if self.current is not None:
                order = self.current
                top.i_order_tvalid.value = 1
                top.i_order_tdata.value = int.from_bytes(
                    order.data[BEAT_BYTES * self.beat : BEAT_BYTES * (self.beat + 1)], "little"
                )
                top.i_order_tlast.value = int(self.beat == order.last_beat)
            else:
                top.i_order_tvalid.value = 0
            await ReadOnly()
            self.conn_ready = int(top.o_conn_ready.value)
            if self.current is None:
                continue
            if not int(top.o_order_tready.value):
                self.waits["order stream not ready"] += 1
                continue
            order = self.current
            if self.beat == 0:
                self.last_first[order.account % connections] = now
            self.beat += 1
            if self.beat == order.beats:
                self.current = None


class Session:
    """Answers some passed orders with an execution report after a while, so open quantity keeps moving.

    The report of an order is drawn from the order's serial alone, so a second run of the same traffic gets the
    same reports at the same distance from the verdict.
    """

    def __init__(self, env, seed):
        self.env = env
        self.seed = seed
        self.due = []
        self.sent = Counter()
        env.gate.subscribers.append(self._on_gate_event)

    def clear(self):
        self.due = []
        self.sent = Counter()

    def idle(self):
        return not self.due and self.env.gate.report_src.idle()

    def _on_gate_event(self, kind, order, cycle):
        if kind == "reset":
            self.due = []
        if kind != "output" or order.code != 0 or len(order.beats) < 2:
            return
        serial = order.beats[1][0] & 0xFFFFFFFF
        rng = random.Random(self.seed * 1_000_003 + serial)
        roll = rng.random()
        fields = order.fields
        if roll < 0.35:
            report, quantity = ReportType.FILL, fields.quantity
        elif roll < 0.7:
            report, quantity = ReportType.CANCEL, 0
        elif roll < 0.8:
            report, quantity = ReportType.PARTIAL_FILL, max(1, fields.quantity // 2)
        else:
            return
        data = gate_stimulus.report_bytes(rng, report, fields.token, quantity, fields.price)
        self.due.append((cycle + rng.randint(20, 300), data, report))
        self.due.sort(key=lambda item: item[0])

    async def run(self):
        top = self.env.dut
        while True:
            await RisingEdge(top.i_clk)
            now = self.env.cycle + 1
            while self.due and self.due[0][0] <= now:
                _, data, report = self.due.pop(0)
                self.env.gate.report_src.send_nowait(AxiStreamFrame(data))
                self.sent[report.name] += 1


# ONE RUN OF THE TRAFFIC


class RunRecord:
    """What one run saw: the gate model's verdicts, the engine's messages and frames, and cross-checks."""

    def __init__(self, committed):
        self.committed = committed
        self.orders = {}  # serial: gate model order, once it has its output
        self.by_first_cycle = {}  # gate first-beat cycle: gate model order
        self.arrivals = []  # engine model messages in first-beat order
        self.messages = {}  # serial: engine model message whose serial arrived
        self.good = defaultdict(list)  # serial: (first beat, last beat) of frames that ended good
        self.aborted = defaultdict(list)  # serial: first beats of frames that ended with the abort mark
        self.verdicts = []  # (cycle, index, passed, message or None)
        self.problems = []
        self.accepted = {}  # connection: bytes the peer accepted
        self.expected_first = {}  # serial: engine model's earliest frame start after the message's first beat
        self.stats = {}

    def problem(self, text):
        if len(self.problems) < 40:
            logging.getLogger("cocotb.tb").error(text)
        self.problems.append(text)

    def gate_event(self, kind, order, cycle):
        if kind == "first_beat":
            self.by_first_cycle[cycle] = order
        elif kind == "output" and len(order.beats) > 1:
            self.orders[order.beats[1][0] & 0xFFFFFFFF] = order

    def engine_event(self, kind, item, cycle):
        if kind == "first_beat":
            self.arrivals.append(item)
        elif kind == "verdict":
            index, message, passed = item
            self.verdicts.append((cycle, index, passed, message))
        elif kind == "tx_message":
            message, _, abort, first, _ = item
            serial = serial_of(message.payload)
            if abort:
                self.aborted[serial].append(first)
            else:
                self.good[serial].append((first, cycle))


class AdapterEnv:
    def __init__(self, dut, seed):
        self.dut = dut
        self.seed = seed
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        dut.i_rst_n.value = Immediate(0)
        dut.i_committed.value = Immediate(0)
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)
        self.gate = GateSide(dut, self.log)
        self.engine = EngineSide(dut, self.log, seed)
        self.strategy = Strategy(self)
        self.session = Session(self, seed)
        cocotb.start_soon(self.strategy.run())
        cocotb.start_soon(self.session.run())
        self.engine.start_peer()

    @property
    def cycle(self):
        return self.engine.cycle

    @property
    def in_reset(self):
        return self.engine.in_reset

    async def reset(self, committed):
        self.dut.i_rst_n.value = 0
        self.dut.i_committed.value = int(committed)
        await ClockCycles(self.dut.i_clk, 4)
        self.dut.i_rst_n.value = 1
        release = self.cycle + 1
        await RisingEdge(self.dut.i_clk)
        return release

    async def configure_gate(self):
        await self.gate.wait_init()
        instruments, accounts, refs = gate_limits(self.gate.accounts)
        await self.gate.configure(instruments, accounts, refs, window_length=WINDOW_LENGTH,
                                  global_rate=(0xFFFF, 0xFFFF))
        await self.gate.write_ok(GateReg.ACCOUNT_KILL_LO, 1 << (self.gate.accounts - 1))

    def start_offset(self):
        """Cycles from reset release to the first order, the same in both runs so the rate windows line up."""
        gate = self.gate
        init = max(gate.instruments, gate.accounts * gate.instruments, gate.sets)
        return init + 2 * gate.instruments + 1000

    async def quiesce(self, max_cycles=60000):
        start = self.cycle
        calm = 0
        while calm < 16:
            await RisingEdge(self.dut.i_clk)
            quiet = (
                self.strategy.idle()
                and self.session.idle()
                and self.gate.model.quiet()
                and self.engine.idle()
                and self.engine.model.settled(self.cycle)
            )
            calm = calm + 1 if quiet else 0
            if self.cycle - start > max_cycles:
                raise AssertionError(
                    f"adapter not quiet after {max_cycles} cycles; engine waits for "
                    f"{self.engine.model.outstanding()[:4]}, peer {self.engine.peer.describe_waits()}"
                )
        self.engine.model.settle()

    async def run(self, plan, committed, mac_pauses=None):
        """Reset both blocks, configure them, drive the plan and check the run; returns its record.

        mac_pauses, when given, stalls the MAC transmit stream while the plan is driven.
        """
        mode = "after the gate" if committed else "speculative"
        record = RunRecord(committed)
        self.gate.subscribers.append(record.gate_event)
        self.engine.subscribers.append(record.engine_event)
        self.session.clear()
        release = await self.reset(committed)
        engine_setup = cocotb.start_soon(self.engine.configure())
        await self.configure_gate()
        await engine_setup
        start = release + self.start_offset()
        if self.cycle + 1 >= start:
            raise AssertionError(f"configuration ended in cycle {self.cycle}, after the planned start {start}")
        self.log.info("%s run: configured %d cycles after reset, orders from cycle %d", mode, self.cycle - release,
                      start - release)
        self.strategy.load(plan, start)
        if mac_pauses is not None:
            self.engine.backpressure(mac=mac_pauses)
            while not self.strategy.idle():
                await RisingEdge(self.dut.i_clk)
            self.engine.outputs_ready()
        await self.quiesce(max_cycles=start - self.cycle + 40 * len(plan) + 60000)

        await self.gate.check_counters()
        await self.engine.check_registers()
        await self.quiesce()
        self.gate.model.finish()
        self.engine.model.finish()
        self.engine.acks.check_all_answered()
        self.engine.peer.check_streams(self.engine.model, self.engine.app_bytes)
        record.accepted = {c: bytes(conn.accepted) for c, conn in self.engine.peer.conns.items()}
        for message in record.arrivals:
            if len(message.payload) >= SERIAL_OFFSET + 4:
                record.messages[serial_of(message.payload)] = message
        for serial, message in record.messages.items():
            record.expected_first[serial] = self.engine.model.earliest_start(message) - message.first_cycle
        record.stats = dict(
            strategy_waits=dict(self.strategy.waits),
            reports=dict(self.session.sent),
            engine_counters={k.name: self.engine.model.counters[k] for k in EngineCounter},
        )
        self.check_run(plan, record)
        self.gate.subscribers.remove(record.gate_event)
        self.engine.subscribers.remove(record.engine_event)
        passed = sum(order.code == 0 for order in record.orders.values())
        self.log.info("%s run: %d orders, %d passed, %d rejected, strategy waits %s, reports %s", mode,
                      len(record.orders), passed, len(record.orders) - passed, dict(self.strategy.waits),
                      dict(self.session.sent))
        return record

    # CHECKS OF ONE RUN

    def check_run(self, plan, record):
        connections = self.engine.connections
        missing = [order.serial for order in plan if order.serial not in record.orders]
        if missing:
            record.problem(f"{len(missing)} planned orders have no output from the gate model, first {missing[0]}")

        # Every passed order once and in order on its connection, and no rejected one in a good frame
        expected = defaultdict(bytearray)
        for order in plan:
            gate_order = record.orders.get(order.serial)
            if gate_order is not None and gate_order.code == 0:
                expected[order.account % connections] += order.data
        names = {order.serial: order for order in plan}
        for c in range(connections):
            seen = record.accepted.get(c, b"")
            want = bytes(expected[c])
            if seen == want:
                continue
            seen_serials = [serial_of(seen[i : i + ORDER_BYTES]) for i in range(0, len(seen), ORDER_BYTES)]
            want_serials = [serial_of(want[i : i + ORDER_BYTES]) for i in range(0, len(want), ORDER_BYTES)]
            at = next((i for i, (a, b) in enumerate(zip(seen_serials, want_serials)) if a != b),
                      min(len(seen_serials), len(want_serials)))
            record.problem(
                f"connection {c}: the peer accepted orders {seen_serials[at:at + 4]} from position {at}, the gate "
                f"model's passed orders are {want_serials[at:at + 4]} ({len(seen_serials)} against "
                f"{len(want_serials)})"
            )
        for serial, frames in record.good.items():
            gate_order = record.orders.get(serial)
            if gate_order is None or gate_order.code != 0:
                reason = "no verdict" if gate_order is None else Reason(gate_order.code).name
                record.problem(f"order {serial} ({reason} in the gate model) is in a frame with a good end")
            elif len(frames) != 1:
                record.problem(f"order {serial} is in {len(frames)} frames with a good end")
        for serial, gate_order in record.orders.items():
            if gate_order.code == 0 and serial not in record.good:
                record.problem(f"passed order {serial} ({names[serial].phase}) never ended good on the MAC stream")

        # The engine's messages match the gate's beats, and the verdicts match the model
        for serial, message in record.messages.items():
            gate_order = record.orders.get(serial)
            if gate_order is None:
                record.problem(f"engine message of order {serial} has no order at the gate")
                continue
            first = gate_order.out_cycle if record.committed else gate_order.cycle0
            if message.first_cycle != first or message.spec == record.committed:
                record.problem(
                    f"order {serial}: engine first beat in cycle {message.first_cycle} (speculative {message.spec}), "
                    f"expected cycle {first}"
                )
        for cycle, index, passed, message in record.verdicts:
            first = self.engine.model.spec_first_cycles[index] if index < len(self.engine.model.spec_first_cycles) \
                else None
            gate_order = record.by_first_cycle.get(first)
            if gate_order is None:
                record.problem(f"verdict {index} in cycle {cycle} matches no order first beat at the gate")
                continue
            if cycle != gate_order.cycle0 + GATE_LATENCY:
                record.problem(f"verdict {index} in cycle {cycle}, {cycle - gate_order.cycle0} cycles after its "
                               f"order's first beat, not {GATE_LATENCY}")
            if passed != (gate_order.code == 0):
                record.problem(f"verdict {index} is {'pass' if passed else 'cancel'}, the gate model says "
                               f"{'pass' if gate_order.code == 0 else Reason(gate_order.code).name}")
        if record.committed and record.verdicts:
            record.problem(f"{len(record.verdicts)} verdicts reached the engine in the run after the gate")
        if not record.committed:
            spec_orders = sum(1 for order in record.orders.values())
            if len(record.verdicts) != spec_orders:
                record.problem(f"{len(record.verdicts)} verdicts for {spec_orders} speculative orders")
        counters = self.engine.model.counters
        if counters[EngineCounter.LATE_VERDICT]:
            record.problem(f"{counters[EngineCounter.LATE_VERDICT]} verdicts came late")

    # COMPARISON OF THE TWO RUNS

    def compare(self, plan, speculative, committed, exact_phases=()):
        """Latency of every order passed in both runs, per phase; exact_phases ran on an idle engine."""
        problems = []
        figures = []
        phases = []
        for order in plan:
            if order.phase not in phases:
                phases.append(order.phase)
        differ = [
            order.serial for order in plan
            if (speculative.orders.get(order.serial) and speculative.orders[order.serial].code)
            != (committed.orders.get(order.serial) and committed.orders[order.serial].code)
        ]
        if differ:
            figures.append(f"adapter verdicts: {len(differ)} orders judged differently in the two runs, "
                           f"first serial {differ[0]}")
        for phase in phases:
            rows = []
            for order in plan:
                if order.phase != phase:
                    continue
                a = speculative.orders.get(order.serial)
                b = committed.orders.get(order.serial)
                if not (a and b and a.code == 0 and b.code == 0):
                    continue
                if len(speculative.good.get(order.serial, [])) != 1 or len(committed.good.get(order.serial, [])) != 1:
                    continue
                (spec_first, spec_last), = speculative.good[order.serial]
                (com_first, com_last), = committed.good[order.serial]
                rows.append((order.serial, spec_first - a.cycle0, spec_last - a.cycle0, com_first - b.cycle0,
                             com_last - b.cycle0))
            orders = [speculative.orders.get(o.serial) for o in plan if o.phase == phase]
            passed = sum(1 for o in orders if o is not None and o.code == 0)
            reasons = Counter(Reason(o.code).name for o in orders if o is not None and o.code)
            figures.append(f"adapter orders ({phase}): {passed} passed, {sum(reasons.values())} rejected "
                           f"({', '.join(f'{name} {count}' for name, count in reasons.most_common())})")
            if not rows:
                problems.append(f"{phase}: no order passed in both runs")
                continue
            for name, spec_column, com_column in (("first_beat", 1, 3), ("last_beat", 2, 4)):
                spec = [row[spec_column] for row in rows]
                com = [row[com_column] for row in rows]
                gain = [row[com_column] - row[spec_column] for row in rows]
                plan_note = " (plan: about ten)" if name == "first_beat" else ""
                figures.append(
                    f"adapter {name} ({phase}): speculative {spread(spec)} cycles, after the gate {spread(com)} "
                    f"cycles, earlier by {spread(gain)}{plan_note}"
                )
            if phase in exact_phases:
                for serial, spec_first, spec_last, com_first, com_last in rows:
                    want_spec = speculative.expected_first[serial]
                    want_com = GATE_LATENCY + committed.expected_first[serial]
                    seen = (spec_first, spec_last, com_first, com_last)
                    want = (want_spec, want_spec + FRAME_BEATS - 1, want_com, want_com + FRAME_BEATS - 1)
                    if seen != want:
                        problems.append(
                            f"order {serial} on an idle engine: frame first and last beat after {seen[0]} and "
                            f"{seen[1]} cycles speculatively and {seen[2]} and {seen[3]} after the gate; the models "
                            f"give {want}"
                        )
        return figures, problems

    def write_stats(self, record):
        path = os.environ.get("PRG_STATS")
        if not path:
            return
        with open(path, "a") as stream:
            stream.write(json.dumps(record) + "\n")


def spread(values):
    """One value when all agree, else the median with the range."""
    low, high = min(values), max(values)
    if low == high:
        return f"{low}"
    return f"median {statistics.median_low(values)} ({low} to {high})"
