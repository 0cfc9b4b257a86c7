"""Smoke test: configure through the register port, then a few passing and failing orders."""

import random

import cocotb

from model.records import SIDE_BUY, SIDE_SELL, Reason, ReportType
from tb.env import AcctLimits, Env, InstLimits, budget_ns
from tb.stimulus import order_bytes, report_bytes

BUDGET_CYCLES = 80000


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def smoke(dut):
    env = Env(dut)
    rng = random.Random(11)
    await env.start()

    instruments = {
        1: InstLimits(max_quantity=500, collar=20, long_limit=1000, short_limit=800),
        2: InstLimits(max_quantity=100, collar=5, long_limit=300, short_limit=300),
    }
    accounts = {
        0: AcctLimits(max_notional=1_000_000, depth=50, refill=50),
        1: AcctLimits(max_notional=50_000, depth=50, refill=50),
    }
    refs = {1: (1000, True, False), 2: (-200, True, False)}
    await env.configure(instruments, accounts, refs)

    orders = [
        dict(account=0, instrument=1, side=SIDE_BUY, token=0x10, quantity=100, price=1005),
        dict(account=0, instrument=1, side=SIDE_SELL, token=0x11, quantity=50, price=990),
        dict(account=0, instrument=1, side=SIDE_BUY, token=0x12, quantity=100, price=1030),
        dict(account=0, instrument=1, side=SIDE_BUY, token=0x13, quantity=600, price=1000),
        dict(account=1, instrument=2, side=SIDE_SELL, token=0x14, quantity=90, price=-200),
        dict(account=1, instrument=2, side=SIDE_SELL, token=0x15, quantity=100, price=-600),
        dict(account=0, instrument=3, side=SIDE_BUY, token=0x16, quantity=1, price=0),
        dict(account=0, instrument=1, side=SIDE_BUY, token=0x10, quantity=1, price=1000),
        dict(account=0, instrument=1, side=SIDE_BUY, token=0x17, quantity=950, price=1000),
    ]
    for fields in orders:
        await env.send_order(order_bytes(rng, **fields))
    await env.send_order(order_bytes(rng, 0, 1, token=0x18, quantity=5, price=1000, beats=2))
    await env.send_order(order_bytes(rng, 0, 1, token=0x19, quantity=5, price=1000, beats=5))
    await env.send_order(order_bytes(rng, 0, 1, token=0x1A, quantity=5, price=1000, version=2))
    await env.quiesce()

    await env.send_report(report_bytes(rng, ReportType.ACK, 0x10))
    await env.send_report(report_bytes(rng, ReportType.PARTIAL_FILL, 0x10, 40, 1004))
    await env.send_report(report_bytes(rng, ReportType.CANCEL, 0x11))
    await env.quiesce()
    await env.send_order(order_bytes(rng, 0, 1, token=0x1B, quantity=450, price=1000))
    await env.send_order(order_bytes(rng, 0, 1, token=0x1C, quantity=480, price=1000))
    await env.quiesce()

    await env.check_ledger(0, 1)
    await env.check_ledger(1, 2)
    await env.check_oot_set(0x10 % env.sets)
    await env.check_counters()

    codes = {order.code for order in env.rejected}
    env.log.info("reject codes seen: %s", sorted(Reason(c).name for c in codes))
    assert env.forwarded, "no order was forwarded"
    assert {Reason.COLLAR, Reason.MAX_QUANTITY, Reason.FRAMING, Reason.LONG_LIMIT} <= codes, "smoke stimulus missed its checks"
    env.finish()
