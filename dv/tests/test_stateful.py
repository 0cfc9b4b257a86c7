"""Stateful cases: reports and orders meeting on one ledger entry or open-order set, saturation, rate windows."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.records import (
    MASK32,
    MASK48,
    SIDE_BUY,
    SIDE_SELL,
    STATUS_SATURATION_SEEN,
    Reason,
    Reg,
    ReportType,
)
from tb.env import Env, InstLimits, budget_ns
from tb.stimulus import Session, Tokens, order_bytes, report_bytes

BUDGET_CYCLES = 80000
ACCOUNT = 1


async def prepared(dut, seed, **limits):
    env = Env(dut)
    rng = random.Random(seed)
    await env.start()
    await env.configure_standard(**limits)
    env.outputs_ready()
    return env, rng


def order(rng, token, instrument=0, side=SIDE_BUY, quantity=10, account=ACCOUNT, **fields):
    return order_bytes(rng, account, instrument, side, token, quantity, 1000, **fields)


async def place(env, rng, token, **fields):
    """Send one order and wait until it has left the gate."""
    await env.send_order(order(rng, token, **fields))
    await env.quiesce()
    return env.verdicts.get(token)


async def hold_outputs(env, rng, token):
    """Stall the gate: pause both outputs, then let one rejected order fill the output register."""
    env.backpressure(fwd=itertools.repeat(True), rej=itertools.repeat(True))
    await env.send_order(order(rng, token, quantity=0))
    await ClockCycles(env.dut.i_clk, 20)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def fill_meets_order_every_offset(dut):
    env, rng = await prepared(dut, 21, short_limit=50)
    outcomes = {}
    for offset in range(-3, 4):
        instrument = offset + 3
        token = 0x1000 + 16 * instrument
        assert await place(env, rng, token, instrument=instrument, quantity=100) == 0
        start = env.cycle + 6
        fill = report_bytes(rng, ReportType.FILL, token, 100)
        tasks = [
            cocotb.start_soon(env.send_at(env.order_src, order(rng, token + 1, instrument, SIDE_SELL, 120), start)),
            cocotb.start_soon(env.send_at(env.report_src, fill, start + offset - 1)),
        ]
        for task in tasks:
            await task
        await env.quiesce()
        outcomes[offset] = env.verdicts.get(token + 1)
        await env.check_ledger(ACCOUNT, instrument)
    env.log.info("fill accepted at offset from the order's first beat -> sell verdict: %s", outcomes)
    env.finish()
    assert {0, Reason.SHORT_LIMIT} <= set(outcomes.values()), f"offsets did not reach both orders: {outcomes}"
    assert all(outcomes[k] == 0 for k in (-3, -2, -1)), "a fill accepted before the order's first beat was missed"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def back_to_back_orders_one_key(dut):
    env, rng = await prepared(dut, 22, long_limit=500, short_limit=250)
    for k in range(8):
        env.order_src.send_nowait(order(rng, 0x2000 + k, quantity=100))
    for k in range(4):
        env.order_src.send_nowait(order(rng, 0x2100 + k, side=SIDE_SELL, quantity=100))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, 0)
    env.finish()
    buys = [env.verdicts[0x2000 + k] for k in range(8)]
    sells = [env.verdicts[0x2100 + k] for k in range(4)]
    assert buys == [0] * 5 + [Reason.LONG_LIMIT] * 3, f"buy burst verdicts {buys}"
    assert sells == [0, 0, Reason.SHORT_LIMIT, Reason.SHORT_LIMIT], f"sell burst verdicts {sells}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def one_set_in_consecutive_slots(dut):
    env, rng = await prepared(dut, 23)
    sets = env.sets
    base = 5
    tokens = [base + k * sets for k in range(6)]
    for token in tokens[:3]:
        assert await place(env, rng, token, quantity=50) == 0
    await env.check_oot_set(base)

    # Reports wait during a stall, then take consecutive slots, and an order on the same set follows.
    await hold_outputs(env, rng, 0x7001)
    await env.send_report(report_bytes(rng, ReportType.PARTIAL_FILL, tokens[0], 5))
    await env.send_report(report_bytes(rng, ReportType.CANCEL, tokens[1]))
    await env.send_report(report_bytes(rng, ReportType.FILL, tokens[2], 50))
    await ClockCycles(dut.i_clk, 12)
    await env.send_order(order(rng, tokens[3], quantity=20))
    await ClockCycles(dut.i_clk, 4)
    env.outputs_ready()
    await env.quiesce()
    await env.check_oot_set(base)
    await env.check_ledger(ACCOUNT, 0)

    # An order and then a report on the same set in the next slot, and report after report.
    for gap in (0, 1, 2, 3):
        start = env.cycle + 6
        token = tokens[4] if gap % 2 == 0 else tokens[5]
        other = tokens[3]
        tasks = [
            cocotb.start_soon(env.send_at(env.order_src, order(rng, token, quantity=7), start)),
            cocotb.start_soon(env.send_at(env.report_src, report_bytes(rng, ReportType.PARTIAL_FILL, other, 1),
                                          start + gap)),
        ]
        for task in tasks:
            await task
        await env.quiesce()
        await env.send_report(report_bytes(rng, ReportType.CANCEL, token))
        await env.send_report(report_bytes(rng, ReportType.ACK, other))
        await env.quiesce()
        await env.check_oot_set(base)
    await env.check_ledger(ACCOUNT, 0)
    await env.check_counters()
    env.finish()
    assert env.verdicts[tokens[3]] == 0


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def report_distance_after_install(dut):
    env, rng = await prepared(dut, 24)
    distances = {}

    def watch(kind, item, cycle):
        if kind == "commit" and hasattr(item, "distance") and item.distance is not None:
            distances[item.distance] = item.unknown

    env.subscribers.append(watch)
    for delay in range(0, 7):
        token = 0x3000 + delay
        start = env.cycle + 6
        tasks = [
            cocotb.start_soon(env.send_at(env.order_src, order(rng, token), start)),
            cocotb.start_soon(env.send_at(env.report_src, report_bytes(rng, ReportType.ACK, token), start + 1 + delay)),
        ]
        for task in tasks:
            await task
        await env.quiesce()
        await env.check_oot_set(token % env.sets)
    await env.check_counters()
    env.log.info("report slot distance from the install -> dropped as unknown: %s", dict(sorted(distances.items())))
    env.finish()
    assert all(distances.get(d) is True for d in range(1, 5)), f"distances 1 to 4: {distances}"
    assert all(distances.get(d) is False for d in (5, 6)), f"distances 5 and 6: {distances}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def one_beat_orders_with_report_stream(dut):
    env, rng = await prepared(dut, 25)
    session = Session(env, rng)
    tokens = Tokens(rng, session)
    for k in range(24):
        await place(env, rng, tokens.fresh(), instrument=k % 4, quantity=1000)
    for _ in range(1500):
        env.order_src.send_nowait(order(rng, tokens.fresh(), beats=1))
    while not env.order_src.idle():
        if env.report_src.count() < 2:
            record = session.next_report() or report_bytes(rng, ReportType.ACK, tokens.fresh())
            await env.send_report(record)
        await ClockCycles(dut.i_clk, 1)
    await env.quiesce()
    for instrument in range(4):
        await env.check_ledger(ACCOUNT, instrument)
    stats = env.model.stats
    env.log.info("reports: wait for a slot at most %d ready cycles, commit at most %d after eligible",
                 stats.report_wait_max, stats.report_commit_max)
    env.finish()
    assert stats.report_commit_max <= 8


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def ledger_saturation(dut):
    env, rng = await prepared(dut, 26)
    wide = InstLimits(1 << 20, 1 << 20, (1 << 48) - 1, (1 << 48) - 1)
    await env.load_instrument(5, wide)
    await env.load_instrument(6, wide)
    await env.write_ok(Reg.COMMIT, 0)
    await env.wait_commit_done(8 * env.instruments)

    # Position near the top, then two overfills push it over.
    await env.write_ok(Reg.CONTROL, 1)
    top = (1 << 47) - 1000
    await restore(env, ACCOUNT, 5, position=top)
    await env.write_ok(Reg.CONTROL, 0)
    for token in (0x4001, 0x4002):
        assert await place(env, rng, token, instrument=5, quantity=10) == 0
        await env.send_report(report_bytes(rng, ReportType.PARTIAL_FILL, token, 700))
        await env.quiesce()
    await env.check_ledger(ACCOUNT, 5)
    saturated = await place(env, rng, 0x4003, instrument=5, quantity=1)
    status, _ = await env.read(Reg.STATUS)

    # Open quantity below zero after a restore that forgot a live order.
    assert await place(env, rng, 0x4010, instrument=6, side=SIDE_SELL, quantity=30) == 0
    await env.write_ok(Reg.CONTROL, 1)
    await restore(env, ACCOUNT, 6, open_sell=10)
    await env.write_ok(Reg.CONTROL, 0)
    await env.send_report(report_bytes(rng, ReportType.CANCEL, 0x4010))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, 6)
    underflow = await place(env, rng, 0x4011, instrument=6, side=SIDE_SELL, quantity=1)

    # A restore clears the flag.
    await env.write_ok(Reg.CONTROL, 1)
    await restore(env, ACCOUNT, 5, position=0)
    await env.write_ok(Reg.CONTROL, 0)
    cleared = await place(env, rng, 0x4020, instrument=5, quantity=1)
    await env.check_ledger(ACCOUNT, 5)
    await env.check_counters()
    sticky, _ = await env.read(Reg.STATUS)
    env.finish()
    assert saturated == Reason.LEDGER_SATURATED and underflow == Reason.LEDGER_SATURATED and cleared == 0
    assert status & (1 << 4), "STATUS.SATURATION_SEEN not set after a saturation"
    assert sticky & (1 << 4), "STATUS.SATURATION_SEEN cleared by a restore"


async def restore(env, account, instrument, position=0, open_buy=0, open_sell=0, saturated=False):
    position &= (1 << 48) - 1
    words = [
        position & MASK32,
        int(saturated) << 31 | position >> 32,
        open_buy & MASK32,
        open_buy >> 32,
        open_sell & MASK32,
        open_sell >> 32,
    ]
    await env.write_ok(Reg.LEDGER_KEY, account << 16 | instrument)
    for i, word in enumerate(words):
        await env.write_ok(Reg.LEDGER_DATA0 + 4 * i, word)
    await env.write_ok(Reg.LEDGER_WRITE, 0)


async def widen(env, instruments):
    """Long and short limits at the top of the 48-bit range, so only the ledger bounds bite."""
    wide = InstLimits(1 << 20, 1 << 20, MASK48, MASK48)
    for instrument in instruments:
        await env.load_instrument(instrument, wide)
    await env.write_ok(Reg.COMMIT, 0)
    await env.wait_commit_done(8 * env.instruments)


async def restore_under_kill(env, account, instrument, **fields):
    await env.write_ok(Reg.CONTROL, 1)
    await restore(env, account, instrument, **fields)
    await env.write_ok(Reg.CONTROL, 0)


async def saturation_seen(env):
    """STATUS.SATURATION_SEEN as read, after the model has checked the read against its own flag."""
    status, _ = await env.read(Reg.STATUS)
    return bool(status & STATUS_SATURATION_SEEN), env.model.saturation_seen


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def ledger_clipping(dut):
    env, rng = await prepared(dut, 30)
    model = env.model
    seen = {}
    verdicts = {}

    # Open buy quantity driven to exactly 2^48 - 1, then past it by a buy that the long limit still allows.
    await widen(env, (5, 6))
    low = -(1 << 40)
    await restore_under_kill(env, ACCOUNT, 5, position=low, open_buy=MASK48 - 500)
    await env.check_ledger(ACCOUNT, 5)
    verdicts["buy to the top"] = await place(env, rng, 0x8001, instrument=5, quantity=500)
    await env.check_ledger(ACCOUNT, 5)
    exact_top = model.ledger_entry(ACCOUNT, 5)
    seen["open buy at the top"] = await saturation_seen(env)
    verdicts["sell beside the top"] = await place(env, rng, 0x8002, instrument=5, side=SIDE_SELL, quantity=5)
    verdicts["buy past the top"] = await place(env, rng, 0x8003, instrument=5, quantity=1000)
    await env.check_ledger(ACCOUNT, 5)
    clipped = model.ledger_entry(ACCOUNT, 5)
    seen["open buy clipped"] = await saturation_seen(env)
    verdicts["buy after the clip"] = await place(env, rng, 0x8004, instrument=5, quantity=1)
    verdicts["sell after the clip"] = await place(env, rng, 0x8005, instrument=5, side=SIDE_SELL, quantity=1)
    verdicts["other entry"] = await place(env, rng, 0x8006, instrument=6, quantity=1)
    await env.send_report(report_bytes(rng, ReportType.CANCEL, 0x8003))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, 5)
    verdicts["buy after the cancel"] = await place(env, rng, 0x8007, instrument=5, quantity=1)
    await env.check_counters()

    # After a reset, the position driven to exactly -2^47 by a fill, then below it by an overfill of a sell.
    await env.start()
    await env.configure_standard()
    await widen(env, (7,))
    seen["after reset"] = await saturation_seen(env)
    await restore_under_kill(env, ACCOUNT, 7, position=-(1 << 47) + 100)
    verdicts["sell to the bottom"] = await place(env, rng, 0x8101, instrument=7, side=SIDE_SELL, quantity=100)
    await env.send_report(report_bytes(rng, ReportType.FILL, 0x8101, 100))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, 7)
    exact_bottom = model.ledger_entry(ACCOUNT, 7)
    seen["position at the bottom"] = await saturation_seen(env)
    verdicts["sell at the bottom"] = await place(env, rng, 0x8102, instrument=7, side=SIDE_SELL, quantity=50)
    await env.send_report(report_bytes(rng, ReportType.PARTIAL_FILL, 0x8102, 400))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, 7)
    floored = model.ledger_entry(ACCOUNT, 7)
    seen["position clipped"] = await saturation_seen(env)
    verdicts["sell after the floor"] = await place(env, rng, 0x8103, instrument=7, side=SIDE_SELL, quantity=1)
    verdicts["buy after the floor"] = await place(env, rng, 0x8104, instrument=7, quantity=1)
    await env.check_counters()

    env.log.info("verdicts: %s", {k: Reason(v).name if v else "pass" for k, v in verdicts.items()})
    env.log.info("SATURATION_SEEN (read, model): %s", seen)
    env.finish()
    assert all(read == expected for read, expected in seen.values()), f"SATURATION_SEEN read against model: {seen}"
    # The cases must reach both sides of each bound.
    assert exact_top.open_buy == MASK48 and not exact_top.saturated, exact_top
    assert clipped.open_buy == MASK48 and clipped.saturated, clipped
    assert exact_bottom.position == -(1 << 47) and not exact_bottom.saturated, exact_bottom
    assert floored.position == -(1 << 47) and floored.saturated, floored
    assert verdicts["buy past the top"] == 0 and verdicts["sell at the bottom"] == 0, verdicts
    after = ("buy after the clip", "sell after the clip", "buy after the cancel", "sell after the floor",
             "buy after the floor")
    assert all(verdicts[name] == Reason.LEDGER_SATURATED for name in after), verdicts


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def full_set_and_token_cases(dut):
    env, rng = await prepared(dut, 27)
    sets = env.sets
    base = 9
    for k in range(4):
        assert await place(env, rng, base + k * sets, quantity=40) == 0
    full = await place(env, rng, base + 4 * sets)
    elsewhere = await place(env, rng, base + 1)
    duplicate = await place(env, rng, base + 2 * sets)
    await env.check_oot_set(base)

    reports = [
        (ReportType.PARTIAL_FILL, base + 2 * sets, 15),
        (ReportType.CANCEL, base + 2 * sets, 0),
        (ReportType.PARTIAL_FILL, base + 3 * sets, 10),
        (ReportType.REJECT, base + 3 * sets, 0),
        (ReportType.PARTIAL_FILL, base, 50),
        (ReportType.FILL, base + sets, 39),
        (ReportType.ACK, 0x7777, 0),
        (ReportType.FILL, base + 1, 10),
        (ReportType.FILL, base + 1, 10),
    ]
    for kind, token, quantity in reports:
        await env.send_report(report_bytes(rng, kind, token, quantity))
    await env.quiesce()
    await env.check_oot_set(base)
    again = await place(env, rng, base + 5 * sets)
    await env.check_oot_set(base)
    await env.check_ledger(ACCOUNT, 0)
    await env.check_counters()
    env.finish()
    assert (full, elsewhere, duplicate, again) == (Reason.OOT_FULL, 0, Reason.DUPLICATE_TOKEN, 0)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def rate_window_rollover(dut):
    env, rng = await prepared(dut, 28)
    window = 64
    await env.load_account(2, env.model.acct_banks[env.model.active_bank][2]._replace(depth=1, refill=1))
    await env.write_ok(Reg.COMMIT, 0)
    await env.wait_commit_done(8 * env.instruments)
    await env.write_ok(Reg.WINDOW_LENGTH, window)
    await ClockCycles(dut.i_clk, 2 * window)

    def next_rollover(margin):
        m = env.model
        cycle = m.cycle + 1 + (window - m.win_c) % window
        while cycle < m.cycle + margin:
            cycle += window
        return cycle

    outcomes = {}
    token = 0x5000
    for stage in range(0, 10):
        rollover = next_rollover(2 * window)
        token += 2
        await env.send_at(env.order_src, order(rng, token, account=2), rollover - window + 2)
        await env.send_at(env.order_src, order(rng, token + 1, account=2), rollover - stage)
        await env.quiesce()
        outcomes[stage] = (env.verdicts.get(token), env.verdicts.get(token + 1))

    # The same with the rollover falling in stalled cycles between stages 3 and 4.
    stalled = []
    for lead in range(0, 8):
        rollover = next_rollover(2 * window)
        token += 3
        await env.send_at(env.order_src, order(rng, token, account=2), rollover - window + 2)
        await env.send_at(env.order_src, order(rng, token + 1, account=1, quantity=0), rollover - 16 + lead)
        env.backpressure(fwd=itertools.repeat(True), rej=itertools.repeat(True))
        await env.send_at(env.order_src, order(rng, token + 2, account=2), rollover - 4)
        await env.drive_at(rollover + 4)
        env.outputs_ready()
        await env.quiesce()
        probe = [o for o in env.forwarded + env.rejected if o.fields.token == token + 2][-1]
        inside = probe.slot_cycle < rollover < probe.stage4_cycle and probe.stage4_cycle - probe.slot_cycle > 1
        stalled.append((lead, inside, env.verdicts.get(token + 2)))
    env.log.info("rollover at stage -> (first, second) verdicts: %s", outcomes)
    env.log.info("stalled rollover: (lead, rollover inside the stall, verdict): %s", stalled)
    env.finish()
    assert all(first == 0 for first, _ in outcomes.values()), "the bucket was not full at the start of a window"
    assert {second for _, second in outcomes.values()} == {0, Reason.ACCOUNT_RATE}, f"rollover sweep: {outcomes}"
    assert any(inside for _, inside, _ in stalled), "no rollover fell in a stall between stages 3 and 4"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reports_during_stall_then_order(dut):
    env, rng = await prepared(dut, 29, long_limit=350)
    for k in range(3):
        assert await place(env, rng, 0x6000 + k, instrument=2, quantity=100) == 0
    await hold_outputs(env, rng, 0x6100)
    for k in range(3):
        await env.send_report(report_bytes(rng, ReportType.CANCEL, 0x6000 + k))
    await env.send_report(report_bytes(rng, ReportType.ACK, 0x6200))
    await ClockCycles(dut.i_clk, 30)
    waiting = len(env.model.waiting)
    await env.send_order(order(rng, 0x6300, instrument=2, quantity=300))
    await ClockCycles(dut.i_clk, 10)
    env.outputs_ready()
    await env.quiesce()
    await env.check_ledger(ACCOUNT, 2)
    env.finish()
    assert waiting == 3, f"{waiting} reports waited during the stall"
    assert env.verdicts[0x6300] == 0, "order did not see the reports accepted before its first beat"
