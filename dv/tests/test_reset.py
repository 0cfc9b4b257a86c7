"""Reset in mid-traffic and during initialisation, with accesses in the first cycle after reset."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.records import SIDE_BUY, SIDE_SELL, Reg, ReportType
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
        assert ident == 0x50524701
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
