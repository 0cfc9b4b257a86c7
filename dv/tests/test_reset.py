"""Reset in mid-traffic and during initialisation, with accesses in the first cycle after reset."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.records import ID_VALUE, SIDE_BUY, SIDE_SELL, Reg, ReportType, Resp, order_beat0, report_beat0
from tb.env import Env, budget_ns, random_pauses
from tb.stimulus import Session, Tokens, order_bytes, report_bytes

BUDGET_CYCLES = 60000


async def traffic(env, rng, session, tokens, orders):
    for _ in range(orders):
        fields = dict(
            account=rng.randrange(min(env.accounts, 4)),
            instrument=rng.randrange(4),
            side=rng.choice([SIDE_BUY, SIDE_SELL]),
            token=tokens.fresh(),
            quantity=rng.randint(1, 100),
            price=1000,
            beats=4 if rng.random() < 0.9 else rng.choice([1, 5]),
        )
        env.order_src.send_nowait(order_bytes(rng, **fields))
        record = session.next_report()
        if record is not None:
            env.report_src.send_nowait(record)


async def reset_release_access(env):
    """Release reset with stream, side-port and register requests already waiting; returns the AR handshake delay."""
    dut = env.dut
    dut.i_rst_n.value = 0
    dut.i_refp_valid.value = 1
    dut.i_refp_instrument.value = 1
    dut.i_refp_price.value = 5
    await ClockCycles(dut.i_clk, 3)
    dut.i_rst_n.value = 1
    first = env.cycle + 1
    marks = []
    env.subscribers.append(lambda kind, item, cycle: marks.append(cycle) if kind == "csr_write" else None)
    read = cocotb.start_soon(env.read(Reg.ID))
    write = cocotb.start_soon(env.write(Reg.WINDOW_LENGTH, 1))
    ident, _ = await read
    await write
    await ClockCycles(dut.i_clk, 8)
    dut.i_refp_valid.value = 0
    env.subscribers.pop()
    return ident, marks[0] - first


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_in_mid_traffic(dut):
    env = Env(dut)
    rng = random.Random(41)
    await env.start()
    session = Session(env, rng)
    tokens = Tokens(rng, session)
    delays = []
    for round_index in range(3):
        await env.configure_standard(max_quantity=80)
        env.backpressure(fwd=random_pauses(rng, 0.3), rej=random_pauses(rng, 0.3))
        await traffic(env, rng, session, tokens, 60)
        await ClockCycles(dut.i_clk, rng.randint(40, 160))
        env.order_src.clear()
        env.report_src.clear()
        await env.write_ok(Reg.CONTROL, 1)
        env.order_src.send_nowait(order_bytes(rng, 0, 0, token=1))
        env.report_src.send_nowait(report_bytes(rng, ReportType.ACK, 1))
        ident, delay = await reset_release_access(env)
        delays.append(delay)
        assert ident == ID_VALUE
        await env.wait_init()
        await env.quiesce()
        control, _ = await env.read(Reg.CONTROL)
        await env.check_counters()
        await env.check_ledger(0, 0)
        env.outputs_ready()
        assert control == 0, "CONTROL survived a reset"
    env.log.info("first register write answered %s cycles after the first cycle after reset", delays)
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_during_initialisation(dut):
    env = Env(dut)
    rng = random.Random(42)
    await env.reset()
    await ClockCycles(dut.i_clk, env.instruments // 2)
    await env.reset(cycles=2)
    await ClockCycles(dut.i_clk, 5)
    await env.reset(cycles=1)
    env.order_src.send_nowait(order_bytes(rng, 0, 0, token=2))
    await env.wait_init()
    await env.quiesce()
    await env.configure_standard()
    env.order_src.send_nowait(order_bytes(rng, 0, 0, token=3))
    await env.quiesce()
    await env.check_counters()
    env.finish()
    assert env.model.stats.init_cycles is not None
    assert env.verdicts.get(3) == 0


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_with_outputs_stalled(dut):
    env = Env(dut)
    rng = random.Random(43)
    await env.start()
    await env.configure_standard()
    env.backpressure(fwd=itertools.repeat(True), rej=itertools.repeat(True))
    for k in range(6):
        env.order_src.send_nowait(order_bytes(rng, 0, 0, token=0x100 + k, quantity=k))
    await ClockCycles(dut.i_clk, 40)
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 0
    await ReadOnly()
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    env.outputs_ready()
    await env.wait_init()
    await env.quiesce()
    env.finish()


class ManualCsr:
    """Drives the register port by hand, for accesses that must start in a given cycle or be cut by a reset.

    The register master must be idle while this is used; its response sinks are emptied afterwards.
    """

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.open = set()
        self.done = set()
        self.handshakes = {}
        self.responses = []
        self.writes = 0
        self.reads = 0
        env.cycle_hooks.append(self._sample)
        cocotb.start_soon(self._drop_valids())

    def offer_write(self, address, data):
        d = self.dut
        d.i_csr_awaddr.value = int(address)
        d.i_csr_wdata.value = data
        d.i_csr_wstrb.value = 0xF
        d.i_csr_awvalid.value = 1
        d.i_csr_wvalid.value = 1
        self.open |= {"aw", "w"}
        self.writes += 1
        self.env.csr_outstanding += 1

    def offer_read(self, address):
        self.dut.i_csr_araddr.value = int(address)
        self.dut.i_csr_arvalid.value = 1
        self.open.add("ar")
        self.reads += 1
        self.env.csr_outstanding += 1

    @property
    def outstanding(self):
        return self.writes + self.reads

    def _sample(self, cycle):
        d = self.dut
        if not int(d.i_rst_n.value):
            return
        for channel in list(self.open - self.done):
            if int(getattr(d, f"i_csr_{channel}valid").value) and int(getattr(d, f"o_csr_{channel}ready").value):
                self.handshakes[channel] = cycle
                self.done.add(channel)
        if self.writes and int(d.o_csr_bvalid.value) and int(d.i_csr_bready.value):
            self.responses.append(("b", cycle, None, int(d.o_csr_bresp.value)))
            self.writes -= 1
            self.env.csr_outstanding -= 1
        if self.reads and int(d.o_csr_rvalid.value) and int(d.i_csr_rready.value):
            self.responses.append(("r", cycle, int(d.o_csr_rdata.value), int(d.o_csr_rresp.value)))
            self.reads -= 1
            self.env.csr_outstanding -= 1

    async def _drop_valids(self):
        while True:
            await RisingEdge(self.dut.i_clk)
            for channel in self.done:
                getattr(self.dut, f"i_csr_{channel}valid").value = 0
                self.open.discard(channel)
            self.done.clear()

    def abandon(self):
        """Forget accesses that a reset cut off and drop every valid."""
        for channel in ("aw", "w", "ar"):
            getattr(self.dut, f"i_csr_{channel}valid").value = 0
        self.open.clear()
        self.done.clear()
        self.env.csr_outstanding -= self.writes + self.reads
        self.writes = self.reads = 0

    async def settle(self):
        await self.env.wait_for(lambda: self.outstanding == 0)
        await ClockCycles(self.dut.i_clk, 2)
        self.env.csr.write_if.b_channel.clear()
        self.env.csr.read_if.r_channel.clear()


class SidePortWatch:
    """Records the cycles of side-port transfers."""

    def __init__(self, env):
        self.dut = env.dut
        self.cycles = []
        env.cycle_hooks.append(self._sample)

    def _sample(self, cycle):
        if int(self.dut.i_refp_valid.value) and int(self.dut.o_refp_ready.value):
            self.cycles.append(cycle)


async def keep_busy(env, rng, session, tokens, running):
    while running[0]:
        if env.order_src.count() < 2:
            env.order_src.send_nowait(order_bytes(rng, rng.randrange(min(env.accounts, 4)), rng.randrange(4),
                                                  rng.choice([SIDE_BUY, SIDE_SELL]), tokens.fresh(),
                                                  rng.randint(1, 100), 1000))
        if env.report_src.count() < 2:
            record = session.next_report() or report_bytes(rng, ReportType.ACK, tokens.fresh())
            env.report_src.send_nowait(record)
        await ClockCycles(env.dut.i_clk, 1)


async def side_port_stream(env, rng, running):
    d = env.dut
    while running[0]:
        await RisingEdge(d.i_clk)
        d.i_refp_valid.value = 1
        d.i_refp_instrument.value = rng.randrange(8)
        d.i_refp_price.value = 1000 + rng.randint(-5, 5)
        d.i_refp_price_valid.value = 1
        d.i_refp_halt.value = 0


def offer_streams(env, rng, token):
    """Drive a first order beat, a first report beat and a side-port transfer by hand."""
    d = env.dut
    d.i_order_tdata.value = order_beat0(0, 1, SIDE_BUY, token, 5, 1000)
    d.i_order_tlast.value = 0
    d.i_order_tvalid.value = 1
    d.i_report_tdata.value = report_beat0(ReportType.ACK, token, reserved=rng.getrandbits(24))
    d.i_report_tlast.value = 0
    d.i_report_tvalid.value = 1
    d.i_refp_instrument.value = 2
    d.i_refp_price.value = 1000
    d.i_refp_price_valid.value = 1
    d.i_refp_halt.value = 0
    d.i_refp_valid.value = 1


def withdraw_streams(env):
    d = env.dut
    d.i_order_tvalid.value = 0
    d.i_report_tvalid.value = 0
    d.i_refp_valid.value = 0


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_each_port_then_first_cycle(dut):
    env = Env(dut)
    rng = random.Random(44)
    manual = ManualCsr(env)
    side = SidePortWatch(env)
    await env.start()
    init_cycles = env.model.stats.init_cycles
    model = env.model

    # Handshake delays of the idle register port, as a yardstick for the first cycle after reset.
    await RisingEdge(dut.i_clk)
    offered = env.cycle + 1
    manual.offer_write(Reg.WINDOW_LENGTH, 36000)
    manual.offer_read(Reg.ID)
    await manual.settle()
    quiet = {channel: cycle - offered for channel, cycle in manual.handshakes.items()}

    session = Session(env, rng)
    tokens = Tokens(rng, session)
    middle = {
        "orders": lambda: model.cur is not None and not model.cur.bad and 1 <= len(model.cur.beats) <= 3,
        "reports": lambda: len(model.report_beats) == 1,
        "side port": lambda: bool(side.cycles) and side.cycles[-1] == model.cycle,
        "register port": lambda: {"aw", "w", "ar"} <= set(manual.handshakes),
    }
    accepted = []
    env.subscribers.append(lambda kind, item, cycle: accepted.append(item) if kind == "report" else None)
    rounds = []
    for index, port in enumerate(middle):
        await env.configure_standard(max_quantity=80)
        env.backpressure(fwd=random_pauses(rng, 0.3), rej=random_pauses(rng, 0.3))
        running = [True]
        tasks = [cocotb.start_soon(keep_busy(env, rng, session, tokens, running))]
        if port == "side port":
            tasks.append(cocotb.start_soon(side_port_stream(env, rng, running)))
        await ClockCycles(dut.i_clk, 40 + 7 * index)
        if port == "register port":
            manual.handshakes.clear()
            await RisingEdge(dut.i_clk)
            manual.offer_write(Reg.CONTROL, 1)
            manual.offer_read(Reg.TIME_LO)
        await env.wait_for(middle[port])
        cut = dict(cur=repr(model.cur), report_beats=len(model.report_beats), csr=manual.outstanding)

        # Reset from the next cycle, with the port in the middle of a transfer.
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 0
        running[0] = False
        for task in tasks:
            task.cancel()
        env.order_src.clear()
        env.report_src.clear()
        manual.abandon()
        env.outputs_ready()
        dut.i_refp_valid.value = 0
        await ClockCycles(dut.i_clk, index % 3)

        # Offer a transfer on every port for the first cycle after reset.
        token = 0x8000 + 16 * index
        offer_streams(env, rng, token)
        manual.handshakes.clear()
        manual.offer_write(Reg.INST_WRITE, 0)
        manual.offer_read(Reg.ID)
        await RisingEdge(dut.i_clk)
        dut.i_rst_n.value = 1
        first = env.cycle + 1
        await ClockCycles(dut.i_clk, 3)
        withdraw_streams(env)
        await manual.settle()
        after_reset = {channel: cycle - first for channel, cycle in manual.handshakes.items()}
        answers = [(kind, data, resp) for kind, _, data, resp in manual.responses[-2:]]

        # Offer a transfer on every port for the first cycle after initialisation.
        predicted = first + init_cycles
        await env.drive_at(predicted - 2)
        env.order_src.send_nowait(order_bytes(rng, 0, 1, SIDE_BUY, token + 1, 5, 1000))
        env.report_src.send_nowait(report_bytes(rng, ReportType.ACK, token + 1))
        await env.drive_at(predicted - quiet["aw"])
        manual.handshakes.clear()
        manual.offer_write(Reg.INST_WRITE, 1)
        dut.i_refp_instrument.value = 2
        dut.i_refp_price.value = 1000
        dut.i_refp_price_valid.value = 1
        dut.i_refp_valid.value = 1
        await env.wait_for(lambda: bool(side.cycles) and side.cycles[-1] >= predicted)
        await RisingEdge(dut.i_clk)
        dut.i_refp_valid.value = 0
        await manual.settle()
        await env.quiesce()
        init = model.init_done_cycle
        first_order = [o for o in env.forwarded + env.rejected if o.fields.token == token + 1]
        first_report = [r for r in accepted if r.fields.token == token + 1]
        command = manual.responses[-1]
        rounds.append(dict(
            port=port,
            cut=cut,
            reset_cycles=index % 3 + 1,
            handshake_delay=after_reset,
            answers=answers,
            init_as_predicted=init == predicted,
            order_at_init=bool(first_order) and first_order[0].cycle0 == init,
            side_port_at_init=side.cycles[-1] == init,
            command_at_init=(manual.handshakes.get("aw"), manual.handshakes.get("w")) == (init, init),
            command_resp=command[3],
            report_at_init=bool(first_report) and first_report[0].accept_cycle == init + 1,
        ))
        await env.check_counters()

    env.log.info("idle register port handshake delays %s", quiet)
    for row in rounds:
        env.log.info("reset round: %s", row)
    env.finish()
    for row in rounds:
        assert row["handshake_delay"] == quiet, f"register port slower after reset: {row}"
        assert row["init_as_predicted"] and row["order_at_init"] and row["side_port_at_init"], row
        assert row["report_at_init"], row
        assert set(row["answers"]) == {("r", ID_VALUE, Resp.OKAY), ("b", None, Resp.SLVERR)}, row
        assert row["command_at_init"] and row["command_resp"] == Resp.OKAY, row
