"""Throughput: back-to-back 64-byte orders with a report every four cycles and the outputs always ready."""

import itertools
import random

import cocotb
from cocotb.triggers import RisingEdge

from model.records import SIDE_BUY, SIDE_SELL, ReportType
from tb.env import AcctLimits, Env, InstLimits, budget_ns
from tb.stimulus import Session, Tokens, order_bytes, report_bytes

ORDERS = 1500
BUDGET_CYCLES = 60000
ORDER_PERIOD = 4
REPORT_PERIOD = 4


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def back_to_back(dut):
    env = Env(dut)
    rng = random.Random(404)
    await env.start()
    instruments = {i: InstLimits(1 << 20, 1 << 20, 1 << 47, 1 << 47) for i in range(8)}
    accounts = {a: AcctLimits(1 << 63, 0xFFFF, 0xFFFF) for a in range(min(env.accounts, 4))}
    refs = {i: (1000 + i, True, False) for i in instruments}
    await env.configure(instruments, accounts, refs, window_length=1, global_rate=(0xFFFF, 0xFFFF))
    env.outputs_ready()

    session = Session(env, rng)
    tokens = Tokens(rng, session)
    for _ in range(ORDERS):
        fields = dict(
            account=rng.choice(list(accounts)),
            instrument=rng.choice(list(instruments)),
            side=rng.choice([SIDE_BUY, SIDE_SELL]),
            token=tokens.fresh(),
            quantity=rng.randint(1, 100),
            price=1000,
        )
        env.order_src.send_nowait(order_bytes(rng, **fields))

    # Two beats, then two idle cycles, so one report every four cycles.
    env.report_src.set_pause_generator(itertools.cycle([False, False, True, True]))
    first_cycle = env.cycle
    first_orders = env.model.stats.orders
    first_reports = env.model.report_seq
    stalls_before = env.model.stats.order_stall_cycles

    while not env.order_src.idle():
        if env.report_src.count() < 2:
            record = session.next_report(overfill=0, mismatch=0)
            if record is None:
                record = report_bytes(rng, ReportType.ACK, tokens.fresh())
            await env.send_report(record)
        await RisingEdge(dut.i_clk)
    cycles = env.cycle - first_cycle
    orders = env.model.stats.orders - first_orders
    stalls = env.model.stats.order_stall_cycles - stalls_before
    reports = env.model.report_seq - first_reports
    env.results["throughput"] = dict(orders=orders, cycles=cycles, reports=reports, stalls=stalls)
    await env.quiesce()
    await env.check_counters()

    stats = env.model.stats
    env.log.info(
        "sustained: %d orders in %d cycles (%.3f orders per cycle, target %.3f), order tready low with tvalid "
        "high in %d cycles, %d reports accepted, report stall cycles %d",
        orders,
        cycles,
        orders / cycles,
        1 / ORDER_PERIOD,
        stalls,
        reports,
        stats.report_stall_cycles,
    )
    env.finish()
    assert stalls == 0, f"order tready dropped in {stalls} cycles with both outputs ready"
    assert set(stats.latency_cycles) == {12}, f"latency spread in clock cycles: {stats.latency_cycles}"
    assert orders >= ORDERS - 1 and cycles <= ORDERS * ORDER_PERIOD + 8, "orders not sustained at one per four cycles"
