"""Top-level cocotb environment: bus wiring, drivers, the cycle monitor and the scoreboard."""

import json
import logging
import math
import os
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ClockCycles, Event, ReadOnly, RisingEdge, Timer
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

from model.gate import AcctLimits, Cycle, GateModel, InstLimits
from model.records import (
    ACCT_DATA_WORDS,
    BEAT_BYTES,
    COUNTER_ADDRESSES,
    DEBUG_LEDGER_DONE,
    DEBUG_OOT_DONE,
    DEBUG_READ_CYCLES,
    LEDGER_DATA_WORDS,
    MASK16,
    MASK32,
    OOT_WAYS,
    OOT_WORDS_PER_WAY,
    STATUS_COMMIT_BUSY,
    Reg,
    Resp,
    beats_to_bytes,
    reject_beat,
)
from tb.commits import CommitMonitor, gate_level
from tb.interactions import RESULTS_FILE as INTERACTIONS_FILE
from tb.interactions import Interactions

# A gate-level run with routed delays sets its own clock and the time in the cycle at which the
# monitor samples, because the outputs then settle well after the edge.
CLOCK_NS = float(os.environ.get("PRG_CLOCK_NS", 4))
SAMPLE_NS = float(os.environ.get("PRG_SAMPLE_NS", 0))
ERROR_LOG_LIMIT = 40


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
    return (
        int(os.environ.get("PRG_ACCOUNTS", 16)),
        int(os.environ.get("PRG_INSTRUMENTS", 1024)),
        int(os.environ.get("PRG_OPEN_ORDERS", 4096)),
    )


def budget_ns(cycles):
    """Watchdog for a test: its own cycle budget plus four initialisations, for tests that reset."""
    accounts, instruments, open_orders = parameters()
    init = max(instruments, accounts * instruments, open_orders // OOT_WAYS)
    return math.ceil((cycles + 4 * init) * CLOCK_NS)


class Monitor:
    """Samples every port once per cycle after the edge has settled and steps the model."""

    def __init__(self, dut, model, env):
        self.dut = dut
        self.model = model
        self.env = env
        self.aw = deque()
        self.w = deque()
        self.prev_b = None
        self.prev_r = None
        self.b_stalls = 0  # cycles with BVALID high and BREADY low
        self.r_stalls = 0

    async def run(self):
        d = self.dut
        model = self.model
        clock = RisingEdge(d.i_clk)
        while True:
            await clock
            await (Timer(SAMPLE_NS, unit="ns") if SAMPLE_NS else ReadOnly())
            s = Cycle()
            s.rst_n = int(d.i_rst_n.value)
            s.order_valid = int(d.i_order_tvalid.value)
            s.order_ready = int(d.o_order_tready.value)
            if s.order_valid and s.order_ready:
                s.order_data = int(d.i_order_tdata.value)
                s.order_last = int(d.i_order_tlast.value)
            s.report_valid = int(d.i_report_tvalid.value)
            s.report_ready = int(d.o_report_tready.value)
            if s.report_valid and s.report_ready:
                s.report_data = int(d.i_report_tdata.value)
                s.report_last = int(d.i_report_tlast.value)
            s.fwd_valid = int(d.o_fwd_tvalid.value)
            s.fwd_ready = int(d.i_fwd_tready.value)
            if s.fwd_valid:
                s.fwd_data = int(d.o_fwd_tdata.value)
                s.fwd_last = int(d.o_fwd_tlast.value)
            s.rej_valid = int(d.o_rej_tvalid.value)
            s.rej_ready = int(d.i_rej_tready.value)
            if s.rej_valid:
                s.rej_data = int(d.o_rej_tdata.value)
                s.rej_last = int(d.o_rej_tlast.value)
            s.refp_valid = int(d.i_refp_valid.value)
            s.refp_ready = int(d.o_refp_ready.value)
            if s.refp_valid and s.refp_ready:
                s.refp_instrument = int(d.i_refp_instrument.value)
                s.refp_price = int(d.i_refp_price.value)
                s.refp_price_valid = int(d.i_refp_price_valid.value)
                s.refp_halt = int(d.i_refp_halt.value)
            s.kill = int(d.i_kill.value)
            if not s.rst_n or self.env.csr_outstanding or self.aw or self.w or self.prev_b or self.prev_r:
                self._sample_csr(s)
            model.step(s)
            self.env.ready_log.append((model.cycle, model.ready_index))
            for hook in self.env.sample_hooks:
                hook(s)
            for hook in self.env.cycle_hooks:
                hook(model.cycle)
            self.env._tick()

    def _sample_csr(self, s):
        d = self.dut
        awvalid, awready = int(d.i_csr_awvalid.value), int(d.o_csr_awready.value)
        wvalid, wready = int(d.i_csr_wvalid.value), int(d.o_csr_wready.value)
        bvalid, bready = int(d.o_csr_bvalid.value), int(d.i_csr_bready.value)
        arvalid, arready = int(d.i_csr_arvalid.value), int(d.o_csr_arready.value)
        rvalid, rready = int(d.o_csr_rvalid.value), int(d.i_csr_rready.value)
        if not s.rst_n:
            s.csr_handshake_outputs = awready | wready | bvalid | arready | rvalid
            self.aw.clear()
            self.w.clear()
            self.prev_b = self.prev_r = None
            return
        bresp = int(d.o_csr_bresp.value) if bvalid else 0
        if self.prev_b is not None and not self.prev_b[1]:
            if not bvalid or bresp != self.prev_b[2]:
                self.model.error("BVALID or BRESP changed before BREADY")
        if bvalid and (self.prev_b is None or self.prev_b[1]):
            if self.aw and self.w:
                (address, address_cycle), (data, strobe, data_cycle) = self.aw.popleft(), self.w.popleft()
                s.csr_write = (address, data, bresp)
                s.csr_write_strobe = strobe
                cycle = self.model.cycle + 1
                self.env.write_log.append((cycle, address, bresp, max(address_cycle, data_cycle)))
                del self.env.write_log[:-256]
            else:
                self.model.error("BVALID without a completed write address and data")
        self.prev_b = (bvalid, bready, bresp) if bvalid else None
        self.b_stalls += bvalid and not bready
        self.r_stalls += rvalid and not rready
        s.csr_read_valid = rvalid
        if rvalid:
            rdata, rresp = int(d.o_csr_rdata.value), int(d.o_csr_rresp.value)
            if self.prev_r is not None and not self.prev_r[1] and (rdata, rresp) != self.prev_r[2:]:
                self.model.error("RDATA or RRESP changed before RREADY")
            if rready:
                s.csr_read_done = (rdata, rresp)
                self.env.read_log.append((rdata, rresp))
                del self.env.read_log[:-256]
            self.prev_r = (rvalid, rready, rdata, rresp)
        else:
            if self.prev_r is not None and not self.prev_r[1]:
                self.model.error("RVALID dropped before RREADY")
            self.prev_r = None
        cycle = self.model.cycle + 1
        if awvalid and awready:
            self.aw.append((int(d.i_csr_awaddr.value), cycle))
        if wvalid and wready:
            self.w.append((int(d.i_csr_wdata.value), int(d.i_csr_wstrb.value), cycle))
        if arvalid and arready:
            s.csr_read_issue = int(d.i_csr_araddr.value)


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)
        self.accounts, self.instruments, self.open_orders = parameters()
        self.sets = self.open_orders // OOT_WAYS
        self.model = GateModel(
            self.accounts, self.instruments, self.open_orders, log=LimitedLog(self.log, ERROR_LOG_LIMIT)
        )
        self.model.listeners.append(self._on_model_event)
        self.csr_outstanding = 0
        self.waiters = []
        self.forwarded = []
        self.rejected = []
        self.verdicts = {}
        self.subscribers = []
        self.results = {}
        self.write_log = []  # (BVALID cycle, address, response, cycle both handshakes were done)
        self.read_log = []  # (RDATA, RRESP) of every completed read, whole words as driven
        self.ready_log = deque(maxlen=8192)  # (cycle, ready cycles counted after it)
        self.cycle_hooks = []  # called with the cycle number in the settled phase of every cycle
        self.sample_hooks = []  # called with the port sample of every cycle, after the model has stepped
        self.interactions = Interactions(self)

        # Hold reset before the first edge, because the assertions sample the random initial state otherwise.
        dut.i_rst_n.value = Immediate(0)
        Clock(dut.i_clk, CLOCK_NS, unit="ns").start(start_high=False)
        dut.i_kill.value = 0
        dut.i_refp_valid.value = 0
        dut.i_refp_instrument.value = 0
        dut.i_refp_price.value = 0
        dut.i_refp_price_valid.value = 0
        dut.i_refp_halt.value = 0

        reset = dict(reset=dut.i_rst_n, reset_active_level=False)
        self.order_src = AxiStreamSource(
            PortBus(
                dut,
                tdata="i_order_tdata",
                tvalid="i_order_tvalid",
                tready="o_order_tready",
                tlast="i_order_tlast",
            ),
            dut.i_clk,
            **reset,
        )
        self.report_src = AxiStreamSource(
            PortBus(
                dut,
                tdata="i_report_tdata",
                tvalid="i_report_tvalid",
                tready="o_report_tready",
                tlast="i_report_tlast",
            ),
            dut.i_clk,
            **reset,
        )
        self.fwd_sink = AxiStreamSink(
            PortBus(dut, tdata="o_fwd_tdata", tvalid="o_fwd_tvalid", tready="i_fwd_tready", tlast="o_fwd_tlast"),
            dut.i_clk,
            **reset,
        )
        self.rej_sink = AxiStreamSink(
            PortBus(dut, tdata="o_rej_tdata", tvalid="o_rej_tvalid", tready="i_rej_tready", tlast="o_rej_tlast"),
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
        self.strobes = {}  # id of the data of a write in flight: (data, WSTRB to drive, applied)
        self._drive_strobes()

        self.commits = None
        if gate_level():
            self.log.info("per-event compare of the ledger and open-order writes is off in a gate-level run")
        else:
            self.commits = CommitMonitor(dut, self)
            self.sample_hooks.append(lambda s: self.commits.sample(s.rst_n))
        self.monitor = Monitor(dut, self.model, self)
        cocotb.start_soon(self.monitor.run())

    # CYCLE TRACKING

    @property
    def cycle(self):
        return self.model.cycle

    def _tick(self):
        if not self.waiters:
            return
        keep = []
        for predicate, event in self.waiters:
            if predicate():
                event.set()
            else:
                keep.append((predicate, event))
        self.waiters = keep

    async def wait_for(self, predicate):
        """Wait, in the settled phase of a cycle, until predicate holds. Resume with a clock edge to drive."""
        if predicate():
            return
        event = Event()
        self.waiters.append((predicate, event))
        await event.wait()

    async def edge(self, count=1):
        """Advance count edges; returns the index of the cycle now being driven."""
        await ClockCycles(self.dut.i_clk, count)
        return self.model.cycle + 1

    async def drive_at(self, cycle):
        """Return right after the edge that starts the given cycle, so writes land in that cycle."""
        while self.model.cycle + 1 < cycle:
            await RisingEdge(self.dut.i_clk)
        if self.model.cycle + 1 != cycle:
            raise AssertionError(f"cycle {cycle} already passed (now {self.model.cycle + 1})")

    def _on_model_event(self, kind, item, cycle):
        if kind == "reset":
            self.forwarded.clear()
            self.rejected.clear()
            self.fwd_sink.clear()
            self.rej_sink.clear()
        elif kind == "output":
            (self.forwarded if item.code == 0 else self.rejected).append(item)
            self.verdicts[item.fields.token] = item.code
        for subscriber in self.subscribers:
            subscriber(kind, item, cycle)

    # RESET AND INITIALISATION

    async def reset(self, cycles=4):
        self.dut.i_rst_n.value = 0
        await ClockCycles(self.dut.i_clk, cycles)
        self.dut.i_rst_n.value = 1
        await RisingEdge(self.dut.i_clk)

    async def wait_init(self):
        if not self.model.init_done:
            await RisingEdge(self.dut.o_report_tready)
        await RisingEdge(self.dut.i_clk)

    async def start(self):
        await self.reset()
        await self.wait_init()

    # REGISTER ACCESS

    async def write(self, address, value):
        self.csr_outstanding += 1
        try:
            result = await self.csr.write(int(address), (value & MASK32).to_bytes(4, "little"))
        finally:
            self.csr_outstanding -= 1
        return int(result.resp)

    async def read(self, address):
        self.csr_outstanding += 1
        try:
            result = await self.csr.read(int(address), 4)
        finally:
            self.csr_outstanding -= 1
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_ok(self, address, value):
        resp = await self.write(address, value)
        if resp != Resp.OKAY:
            raise AssertionError(f"write {int(address):#05x} <= {value:#x} answered {resp}")

    async def write_burst(self, pairs):
        """Queue writes back to back and return their responses in order."""
        tasks = [cocotb.start_soon(self.write(address, value)) for address, value in pairs]
        return [await task for task in tasks]

    async def read_burst(self, addresses):
        tasks = [cocotb.start_soon(self.read(address)) for address in addresses]
        return [await task for task in tasks]

    async def byte_write(self, address, value):
        """One-byte write, so the address need not be a multiple of four; returns the response."""
        return await self.sub_word_write(address, bytes([value & 0xFF]))

    async def sub_word_write(self, address, data):
        """Write of one or two bytes at a byte address, with the AWADDR and WSTRB that cocotbext-axi derives."""
        self.csr_outstanding += 1
        try:
            result = await self.csr.write(int(address), data)
        finally:
            self.csr_outstanding -= 1
        return int(result.resp)

    async def byte_read(self, address):
        self.csr_outstanding += 1
        try:
            result = await self.csr.read(int(address), 1)
        finally:
            self.csr_outstanding -= 1
        return int.from_bytes(result.data, "little"), int(result.resp)

    async def write_strobe(self, address, value, strobe):
        """Write with any WSTRB, zero and scattered lanes included; returns the response."""
        data = (value & MASK32).to_bytes(4, "little")
        self.strobes[id(data)] = [data, strobe & 0xF, False]
        self.csr_outstanding += 1
        try:
            result = await self.csr.write(int(address), data)
        finally:
            self.csr_outstanding -= 1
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
            command = master.current_write_command
            entry = self.strobes.get(id(command.data)) if command is not None else None
            if entry is not None and entry[0] is command.data:
                beat.wstrb = entry[1]
                entry[2] = True
            await send(beat)

        master.w_channel.send = send_with_strobe

    def csr_backpressure(self, b=None, r=None):
        """Pause BREADY and RREADY from the given generators."""
        if b is not None:
            self.csr.write_if.b_channel.set_pause_generator(b)
        if r is not None:
            self.csr.read_if.r_channel.set_pause_generator(r)

    async def wait_commit_done(self, max_cycles):
        start = self.cycle
        while True:
            status, _ = await self.read(Reg.STATUS)
            if not status & STATUS_COMMIT_BUSY:
                return self.cycle - start
            if self.cycle - start > max_cycles:
                raise AssertionError(f"COMMIT_BUSY still set {max_cycles} cycles after the commit")
            await ClockCycles(self.dut.i_clk, 16)

    async def load_instrument(self, instrument, limits):
        words = [
            limits.max_quantity,
            limits.collar,
            limits.long_limit & MASK32,
            limits.long_limit >> 32,
            limits.short_limit & MASK32,
            limits.short_limit >> 32,
        ]
        for i, word in enumerate(words):
            await self.write_ok(Reg.INST_DATA0 + 4 * i, word)
        await self.write_ok(Reg.INST_WRITE, instrument)

    async def load_account(self, account, limits):
        words = [limits.max_notional & MASK32, limits.max_notional >> 32, limits.depth | limits.refill << 16]
        for i, word in enumerate(words[:ACCT_DATA_WORDS]):
            await self.write_ok(Reg.ACCT_DATA0 + 4 * i, word)
        await self.write_ok(Reg.ACCT_WRITE, account)

    async def ref_write(self, instrument, price, valid=True, halt=False):
        await self.write_ok(Reg.REF_PRICE, price & MASK32)
        await self.write_ok(Reg.REF_FLAGS, int(valid) | int(halt) << 1)
        await self.write_ok(Reg.REF_WRITE, instrument)

    async def refp_write(self, instrument, price, valid=True, halt=False):
        """One transfer on the side port; returns the cycle in which it was accepted."""
        d = self.dut
        await RisingEdge(d.i_clk)
        d.i_refp_valid.value = 1
        d.i_refp_instrument.value = instrument
        d.i_refp_price.value = price & MASK32
        d.i_refp_price_valid.value = int(valid)
        d.i_refp_halt.value = int(halt)
        while True:
            await ReadOnly()
            accepted = int(d.o_refp_ready.value)
            cycle = self.model.cycle + 1
            await RisingEdge(d.i_clk)
            if accepted:
                break
        d.i_refp_valid.value = 0
        return cycle

    async def configure(self, instruments, accounts, refs, window_length=16, global_rate=(0xFFFF, 0xFFFF)):
        """Load limits into the shadow bank, commit, wait for the copy and write the reference prices."""
        await self.write_ok(Reg.WINDOW_LENGTH, window_length)
        await self.write_ok(Reg.GLOBAL_RATE, global_rate[0] | global_rate[1] << 16)
        for instrument, limits in instruments.items():
            await self.load_instrument(instrument, limits)
        for account, limits in accounts.items():
            await self.load_account(account, limits)
        await self.write_ok(Reg.COMMIT, 0)
        for instrument, (price, valid, halt) in refs.items():
            await self.ref_write(instrument, price, valid, halt)
        return await self.wait_commit_done(8 * self.instruments)

    async def configure_standard(self, instruments=8, window_length=1, **overrides):
        """Loose limits on the first instruments and accounts, so only the checks a test aims at bite."""
        limits = dict(max_quantity=1 << 20, collar=1 << 20, long_limit=1 << 40, short_limit=1 << 40)
        limits.update(overrides)
        table = {i: InstLimits(**limits) for i in range(instruments)}
        accounts = {a: AcctLimits(1 << 63, MASK16, MASK16) for a in range(min(self.accounts, 4))}
        refs = {i: (1000, True, False) for i in table}
        await self.configure(table, accounts, refs, window_length=window_length, global_rate=(MASK16, MASK16))
        return table

    # TRAFFIC

    async def send_order(self, data):
        await self.order_src.send(AxiStreamFrame(data))

    async def send_report(self, data):
        await self.report_src.send(AxiStreamFrame(data))

    async def send_at(self, source, data, start, gaps=None):
        """Offer the first beat of a frame in cycle start; gaps maps a beat index to idle cycles before it.

        Beats are accepted as offered only when the stream is ready in every cycle, as it is for the
        order stream while both outputs are ready.
        """
        gaps = gaps or {}
        await source.wait()
        source.pause = True
        source.send_nowait(AxiStreamFrame(data))
        await self.wait_for(lambda: self.model.cycle >= start - 1)
        if self.model.cycle != start - 1:
            raise AssertionError(f"send_at: cycle {start} already passed")
        plan = []
        for beat in range(-(-len(data) // BEAT_BYTES)):
            plan.extend([False] * gaps.get(beat, 0) + [True])
        for drive in plan:
            source.pause = not drive
            await RisingEdge(self.dut.i_clk)
            await ReadOnly()
        source.pause = False

    async def refp_at(self, cycle, instrument, price, valid=True, halt=False):
        """Hold a side-port transfer for exactly one cycle."""
        d = self.dut
        await self.drive_at(cycle)
        d.i_refp_valid.value = 1
        d.i_refp_instrument.value = instrument
        d.i_refp_price.value = price & MASK32
        d.i_refp_price_valid.value = int(valid)
        d.i_refp_halt.value = int(halt)
        await RisingEdge(d.i_clk)
        d.i_refp_valid.value = 0

    def outputs_ready(self):
        self.fwd_sink.clear_pause_generator()
        self.rej_sink.clear_pause_generator()
        self.fwd_sink.pause = False
        self.rej_sink.pause = False

    def backpressure(self, fwd=None, rej=None):
        if fwd is not None:
            self.fwd_sink.set_pause_generator(fwd)
        if rej is not None:
            self.rej_sink.set_pause_generator(rej)

    def sources_idle(self):
        return self.order_src.idle() and self.report_src.idle()

    async def quiesce(self, max_cycles=20000, settle=8):
        """Wait until both sources are empty and the model has nothing in flight for settle cycles."""
        start = self.cycle
        calm = 0
        while calm < settle:
            await RisingEdge(self.dut.i_clk)
            if self.sources_idle() and self.model.quiet():
                calm += 1
            else:
                calm = 0
            if self.cycle - start > max_cycles:
                raise AssertionError(f"gate not quiet after {max_cycles} cycles")

    # DEBUG READS AND COMPARISONS (call at quiet points)

    async def check_ledger(self, account, instrument):
        await self.write_ok(Reg.LEDGER_KEY, account << 16 | instrument)
        await self.write_ok(Reg.LEDGER_READ, 0)
        await ClockCycles(self.dut.i_clk, DEBUG_READ_CYCLES + 2)
        status, _ = await self.read(Reg.DEBUG_STATUS)
        ok = True
        if not status & DEBUG_LEDGER_DONE:
            self.model.error(f"ledger debug read of ({account}, {instrument}) not done after {DEBUG_READ_CYCLES} cycles")
            ok = False
        words = [(await self.read(Reg.LEDGER_DATA0 + 4 * i))[0] for i in range(LEDGER_DATA_WORDS)]
        entry = self.model.ledger_entry(account, instrument)
        expected = self.model.encode_ledger(entry)
        masks = [MASK32, 1 << 31 | MASK16, MASK32, MASK16, MASK32, MASK16]
        if any((w ^ e) & m for w, e, m in zip(words, expected, masks)):
            self.model.error(
                f"ledger ({account}, {instrument}) reads {[hex(w) for w in words]}, model {[hex(e) for e in expected]}"
            )
            ok = False
        return ok

    async def check_oot_set(self, index):
        await self.write_ok(Reg.OOT_SET, index)
        await self.write_ok(Reg.OOT_READ, 0)
        await ClockCycles(self.dut.i_clk, DEBUG_READ_CYCLES + 2)
        status, _ = await self.read(Reg.DEBUG_STATUS)
        ok = True
        if not status & DEBUG_OOT_DONE:
            self.model.error(f"open-order debug read of set {index} not done after {DEBUG_READ_CYCLES} cycles")
            ok = False
        ways = self.model.oot_ways(index)
        for way, entry in enumerate(ways):
            base = Reg.OOT_DATA + 4 * OOT_WORDS_PER_WAY * way
            words = [(await self.read(base + 4 * i))[0] for i in range(OOT_WORDS_PER_WAY)]
            if entry is None:
                if any(words):
                    self.model.error(f"open-order set {index} way {way} is free but reads {[hex(w) for w in words]}")
                    ok = False
                continue
            expected = entry.words()
            masks = [0xE0FFFFFF, MASK16, MASK32, MASK32]
            if any((w ^ e) & m for w, e, m in zip(words, expected, masks)):
                self.model.error(
                    f"open-order set {index} way {way} reads {[hex(w) for w in words]}, "
                    f"model {[hex(e) for e in expected]}"
                )
                ok = False
            elif words[2] + words[3] != entry.quantity:
                self.model.error(f"token {entry.token:#06x}: leaves + filled read back != quantity {entry.quantity}")
                ok = False
        return ok

    async def check_counters(self):
        ok = True
        for address in COUNTER_ADDRESSES:
            value, resp = await self.read(address)
            expected = self.model.counter(address)
            if value != expected or resp != Resp.OKAY:
                self.model.error(f"counter {address:#05x} reads {value} (resp {resp}), model {expected}")
                ok = False
        return ok

    # END OF TEST

    def finish(self, strict=True):
        """Run the end-of-test checks and return the statistics text."""
        model = self.model
        model.finish()
        frames = []
        while not self.fwd_sink.empty():
            frames.append(bytes(self.fwd_sink.recv_nowait().tdata))
        expected = [beats_to_bytes([data for data, _ in order.beats]) for order in self.forwarded]
        if frames != expected:
            model.error(f"forward sink holds {len(frames)} frames against {len(expected)} forwarded, or bytes differ")
        records = []
        while not self.rej_sink.empty():
            records.append(bytes(self.rej_sink.recv_nowait().tdata))
        expected = [beats_to_bytes([reject_beat(order.beat0, order.code)]) for order in self.rejected]
        if records != expected:
            model.error(f"reject sink holds {len(records)} records against {len(expected)} rejected, or bytes differ")
        if self.commits is not None:
            self.results["commit_compares"] = self.commits.finish()
        summary = model.stats.summary()
        self.log.info("statistics:\n%s", summary)
        self._write_stats()
        if strict and model.errors:
            raise AssertionError(f"{len(model.errors)} scoreboard errors, first: {model.errors[0]}")
        return summary

    def _write_stats(self):
        path = os.environ.get("PRG_STATS")
        if not path:
            return
        stats = self.model.stats
        record = dict(
            module=os.environ.get("PRG_MODULE", ""),
            latency_pass=stats.latency_pass,
            latency_reject=stats.latency_reject,
            latency_cycles=stats.latency_cycles,
            backpressure=stats.output_stall_cycles > 0,
            tready_drops=stats.tready_drops,
            cycles_outputs_ready=stats.cycles_outputs_ready,
        )
        record.update(self.results)
        with open(path, "a") as stream:
            stream.write(json.dumps(record) + "\n")
        self.interactions.write(os.path.join(os.path.dirname(path), INTERACTIONS_FILE), record["module"])


def random_pauses(rng, probability):
    while True:
        yield rng.random() < probability


def phased_pauses(rng, phases):
    """Alternates stretches: each phase is (length range, pause probability)."""
    while True:
        (low, high), probability = rng.choice(phases)
        for _ in range(rng.randint(low, high)):
            yield rng.random() < probability
