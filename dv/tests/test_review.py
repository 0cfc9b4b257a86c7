"""Cases from the second review of the plan: notional sign, waiting reports, busy copies, restore, read hazards."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.records import MASK16, MASK32, SIDE_BUY, SIDE_SELL, STATUS_COMMIT_BUSY, Reason, Reg, ReportType, Resp
from tb.env import AcctLimits, Env, InstLimits, budget_ns
from tb.stimulus import order_bytes, report_bytes

BUDGET_CYCLES = 80000
ACCOUNT = 1
LEDGER_RANGE = (1 << 48) - 1


async def prepared(dut, seed, **limits):
    env = Env(dut)
    rng = random.Random(seed)
    await env.start()
    await env.configure_standard(**limits)
    env.outputs_ready()
    return env, rng


def order(rng, token, instrument=0, side=SIDE_BUY, quantity=10, account=ACCOUNT, price=1000, **fields):
    return order_bytes(rng, account, instrument, side, token, quantity, price, **fields)


def find(env, token):
    """The last order with this token that has left the gate."""
    return [o for o in env.forwarded + env.rejected if o.fields.token == token][-1]


async def place(env, rng, token, **fields):
    await env.send_order(order(rng, token, **fields))
    await env.quiesce()
    return env.verdicts.get(token)


def stall_stages(env, first_ready):
    """Stages of an order after which non-ready cycles followed, from the per-cycle ready log."""
    stages = set()
    previous = None
    for _, count in env.ready_log:
        if previous is not None and count == previous:
            stages.add(count - 1 - first_ready)
        previous = count
    return stages


class Opener:
    """Pause values for an output stream: paused, except for one value per requested opening."""

    def __init__(self):
        self.requests = 0

    def __iter__(self):
        return self

    def __next__(self):
        if self.requests:
            self.requests -= 1
            return False
        return True


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def negative_price_notional(dut):
    env = Env(dut)
    rng = random.Random(51)
    await env.start()
    maximum = 1_000_000_000
    reference = -1_000_000
    instrument = 5
    limits = InstLimits(max_quantity=MASK32, collar=MASK32, long_limit=LEDGER_RANGE, short_limit=LEDGER_RANGE)
    await env.configure({instrument: limits}, {ACCOUNT: AcctLimits(maximum, MASK16, MASK16)},
                        {instrument: (reference, True, False)}, window_length=1, global_rate=(MASK16, MASK16))
    env.outputs_ready()

    # (name, side, price, quantity, intended reason)
    cases = [
        ("large order at a negative price", SIDE_BUY, reference, 1_000_000, Reason.MAX_NOTIONAL),
        ("large sell at a negative price", SIDE_SELL, reference, 1_000_000, Reason.MAX_NOTIONAL),
        ("exactly +limit", SIDE_BUY, 1000, 1_000_000, 0),
        ("one unit beyond +limit", SIDE_BUY, 1000, 1_000_001, Reason.MAX_NOTIONAL),
        ("exactly -limit", SIDE_BUY, -1000, 1_000_000, 0),
        ("one unit beyond -limit", SIDE_BUY, -1000, 1_000_001, Reason.MAX_NOTIONAL),
        ("exactly -limit at the reference", SIDE_SELL, reference, 1000, 0),
        ("one unit beyond -limit at the reference", SIDE_SELL, reference, 1001, Reason.MAX_NOTIONAL),
        ("one tick beyond +limit", SIDE_BUY, 1_000_001, 1000, Reason.MAX_NOTIONAL),
        ("most negative product", SIDE_BUY, -(1 << 31), MASK32, Reason.MAX_NOTIONAL),
    ]
    token = 0x100
    tokens = {}
    for name, side, price, quantity, _ in cases:
        token += 1
        tokens[name] = token
        env.order_src.send_nowait(order(rng, token, instrument, side, quantity, price=price))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, instrument)
    seen = {name: env.verdicts.get(tokens[name]) for name, *_ in cases}
    env.log.info("notional cases -> reason: %s", seen)
    env.finish()
    missed = {name: seen[name] for name, *_, intended in cases if seen[name] != intended}
    assert not missed, f"stimulus did not reach its case: {missed}"


async def reports_behind_stall(env, rng, instrument, last_kind, quantity):
    """Hold three reports, the last of them fill or cancel, through a stall; the order follows the stall."""
    token = 0x2000 + 16 * instrument
    assert await place(env, rng, token, instrument=instrument, quantity=50) == 0
    await env.send_report(report_bytes(rng, ReportType.ACK, token))
    await env.quiesce()

    # Keep one-beat orders flowing, so the output register always holds a reject and each ready cycle is asked for.
    opener = Opener()
    env.backpressure(fwd=itertools.repeat(True), rej=opener)
    feeding = True

    async def feed():
        filler = 0x7000 + 64 * instrument
        while feeding:
            if env.order_src.count() < 2:
                filler += 1
                env.order_src.send_nowait(order(rng, filler, instrument, beats=1))
            await ClockCycles(env.dut.i_clk, 1)

    feeder = cocotb.start_soon(feed())
    model = env.model
    await env.wait_for(lambda: model.init_done and len(env.ready_log) > 2
                       and env.ready_log[-1][1] == env.ready_log[-3][1])

    accepted = []
    env.subscribers.append(lambda kind, item, cycle: accepted.append(item) if kind == "report" else None)
    base = model.report_seq
    reports = [report_bytes(rng, ReportType.ACK, token) for _ in range(7)]
    reports.append(report_bytes(rng, last_kind, token, 100))
    for record in reports:
        env.report_src.send_nowait(record)
    openings = []
    while model.report_seq - base < len(reports):
        await env.wait_for(lambda: len(model.waiting) == 3 or model.report_seq - base == len(reports))
        if model.report_seq - base == len(reports):
            break
        if model.report_seq - base == len(reports) - 1:
            # The next report is the last one, so stop the filler and let the order follow it.
            feeding = False
            env.order_src.clear()
            env.order_src.pause = True
        before = model.ready_index
        opener.requests = 1
        await env.wait_for(lambda: model.ready_index > before)
        await ClockCycles(env.dut.i_clk, 2)
        openings.append(model.ready_index - before)
    await feeder
    await env.wait_for(lambda: model.report_seq - base == len(reports))
    await ClockCycles(env.dut.i_clk, 3)

    env.subscribers.pop()
    firsts = []
    env.subscribers.append(lambda kind, item, cycle: firsts.append((item, len(model.waiting)))
                           if kind == "first_beat" else None)
    probe = token + 1
    env.order_src.send_nowait(order(rng, probe, instrument, quantity=quantity))
    env.order_src.pause = False
    await ClockCycles(env.dut.i_clk, 3)
    env.outputs_ready()
    await env.quiesce()
    env.subscribers.pop()
    await env.check_ledger(ACCOUNT, instrument)
    await env.check_oot_set(token % env.sets)
    first, waiting = [(o, w) for o, w in firsts if o.fields.token == probe][0]
    last = accepted[-1]
    return dict(verdict=env.verdicts.get(probe), waiting=waiting, openings=openings,
                last_before_first=last.accept_cycle < first.cycle0, last_slot=last.slot, order_slot=first.slot)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reports_during_long_stall(dut):
    env, rng = await prepared(dut, 52, long_limit=100)
    stall_before = env.model.stats.report_stall_cycles
    outcomes = {}
    for instrument, kind, quantity in ((0, ReportType.FILL, 50), (1, ReportType.CANCEL, 50),
                                       (2, ReportType.CANCEL, 100)):
        outcomes[(kind.name, quantity)] = await reports_behind_stall(env, rng, instrument, kind, quantity)
    stalled = env.model.stats.report_stall_cycles - stall_before
    await env.check_counters()
    for name, outcome in outcomes.items():
        env.log.info("last report %s, buy %d: %s", name[0], name[1], outcome)
    env.log.info("report tvalid high with tready low in %d cycles", stalled)
    env.finish()
    assert all(o["last_before_first"] for o in outcomes.values()), "the order did not follow the last report"
    assert all(o["waiting"] == 3 for o in outcomes.values()), "the queue was not full at the order's first beat"
    assert stalled > 0, "o_report_tready never held back a waiting report"
    verdicts = {name: o["verdict"] for name, o in outcomes.items()}
    assert verdicts == {("FILL", 50): Reason.LONG_LIMIT, ("CANCEL", 50): 0, ("CANCEL", 100): 0}, verdicts


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def commit_busy_never_stalls(dut):
    env, rng = await prepared(dut, 53)
    start = env.cycle
    await env.write(Reg.INST_DATA0, 7)
    quiet = env.cycle - start

    feeding = True

    async def feed():
        token = 0
        while feeding:
            while env.order_src.count() < 4:
                token += 1
                env.order_src.send_nowait(order(rng, token & MASK16, beats=1))
            await ClockCycles(dut.i_clk, 1)

    feeder = cocotb.start_soon(feed())
    await ClockCycles(dut.i_clk, 20)
    latencies = {}
    responses = {}

    async def timed(address, value):
        begin = env.cycle
        resp = await env.write(address, value)
        latencies.setdefault(int(address), []).append(env.cycle - begin)
        responses.setdefault(int(address), []).append(resp)
        return resp

    committed = env.cycle
    assert await timed(Reg.COMMIT, 0) == Resp.OKAY
    busy_reads = 0
    duration = None
    while env.cycle - committed < 8 * env.instruments:
        for address, value in ((Reg.INST_WRITE, 1), (Reg.ACCT_WRITE, 1), (Reg.COMMIT, 0)):
            await timed(address, value)
        await timed(Reg.CONTROL, 1)
        await timed(Reg.CONTROL, 0)
        status, _ = await env.read(Reg.STATUS)
        if not status & STATUS_COMMIT_BUSY:
            duration = env.cycle - committed
            break
        busy_reads += 1
    feeding = False
    await feeder
    await env.quiesce()
    await env.check_counters()
    refused = {Reg(a).name: sum(r == Resp.SLVERR for r in rs) for a, rs in responses.items()}
    slowest = {Reg(a).name: max(ls) for a, ls in latencies.items()}
    env.log.info("quiet write latency %d cycles; slowest write latency during the copy %s", quiet, slowest)
    env.log.info("refusals %s; copy done after %s cycles with %d STATUS reads showing busy", refused, duration,
                 busy_reads)
    env.finish()
    assert duration is not None, f"COMMIT_BUSY still set {8 * env.instruments} cycles after the commit"
    assert duration < 4 * env.instruments, f"copy took {duration} cycles"
    assert all(latency <= quiet for latency in slowest.values()), f"writes slowed down during the copy: {slowest}"
    assert refused["INST_WRITE"] and refused["ACCT_WRITE"] and refused["COMMIT"] > 0, refused
    assert busy_reads > 0, "the copy was over before a refusal could be tried"


async def restore_entry(env, account, instrument, position=0, open_buy=0, open_sell=0, saturated=False):
    position &= LEDGER_RANGE
    words = [position & MASK32, int(saturated) << 31 | position >> 32, open_buy & MASK32, open_buy >> 32,
             open_sell & MASK32, open_sell >> 32]
    await env.write_ok(Reg.LEDGER_KEY, account << 16 | instrument)
    for i, word in enumerate(words):
        await env.write_ok(Reg.LEDGER_DATA0 + 4 * i, word)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def restore_after_reset(dut):
    env, rng = await prepared(dut, 54, long_limit=1000)
    instrument = 2
    token = 0x300
    assert await place(env, rng, token, instrument=instrument, quantity=900) == 0
    await env.send_report(report_bytes(rng, ReportType.FILL, token, 900))
    await env.quiesce()
    await env.check_ledger(ACCOUNT, instrument)
    position = env.model.ledger_entry(ACCOUNT, instrument).position

    await env.reset()
    await env.write_ok(Reg.CONTROL, 1)
    await env.wait_init()
    await env.configure_standard(long_limit=1000)
    await restore_entry(env, ACCOUNT, instrument, position=position)

    # Refusals: kill clear, then an order or a report between its slot and its commit.
    await env.write_ok(Reg.CONTROL, 0)
    kill_clear = await env.write(Reg.LEDGER_WRITE, 0)
    await env.write_ok(Reg.CONTROL, 1)
    in_flight = []
    for offset in range(0, 12):
        token += 1
        start = env.cycle + 8
        if offset % 2:
            event = cocotb.start_soon(env.send_at(env.order_src, order(rng, token, instrument=7), start))
        else:
            event = cocotb.start_soon(env.send_at(env.report_src, report_bytes(rng, ReportType.ACK, 0x7777), start))
        await env.drive_at(start + offset - 2)
        resp = await env.write(Reg.LEDGER_WRITE, 0)
        bvalid = env.write_log[-1][0]
        await event
        await env.quiesce()
        commit = env.model.commit_cycles[-1]
        in_flight.append((bvalid - start, resp, bvalid - commit))
    await env.check_ledger(ACCOUNT, instrument)
    await restore_entry(env, ACCOUNT, instrument, position=position)
    restored = await env.write(Reg.LEDGER_WRITE, 0)
    await env.check_ledger(ACCOUNT, instrument)
    await env.write_ok(Reg.CONTROL, 0)

    token = 0x400
    too_much = await place(env, rng, token, instrument=instrument, quantity=1000)
    fits = await place(env, rng, token + 1, instrument=instrument, quantity=100)
    await env.check_ledger(ACCOUNT, instrument)
    env.log.info("LEDGER_WRITE beside traffic (BVALID - first beat, resp, BVALID - commit): %s", in_flight)
    env.log.info("kill clear -> %s, restore -> %s, buy 1000 -> %s, buy 100 -> %s", kill_clear, restored, too_much,
                 fits)
    env.finish()
    assert kill_clear == Resp.SLVERR and restored == Resp.OKAY
    assert any(resp == Resp.SLVERR for _, resp, _ in in_flight), "no LEDGER_WRITE met an event in flight"
    assert any(resp == Resp.OKAY for _, resp, _ in in_flight), "every LEDGER_WRITE of the sweep was refused"
    assert (too_much, fits) == (Reason.LONG_LIMIT, 0), (too_much, fits)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def stall_between_read_and_use(dut):
    env, rng = await prepared(dut, 55, long_limit=100)
    sets = env.sets
    own, other, far = 0, 1, 2
    base = 0x21
    resting = base + sets
    assert await place(env, rng, resting, instrument=own, quantity=60) == 0
    neighbour = base + 2 * sets
    assert await place(env, rng, neighbour, instrument=other, quantity=95) == 0
    distant = base + 7
    assert await place(env, rng, distant, instrument=far, quantity=95) == 0

    results = []
    slots = {}
    env.subscribers.append(lambda kind, item, cycle: slots.__setitem__(item.fields.token, item.slot)
                           if kind == "slot" else None)
    token = base + 3 * sets
    # A buy of 40 passes on its own entry and fails on the other key's; a buy of 41 fails on its own entry only.
    for same_set, stage, quantity in itertools.product((True, False), range(4, 9), (40, 41)):
        report_token = neighbour if same_set else distant
        start = env.cycle + 20
        env.ready_log.clear()
        env.backpressure(fwd=itertools.repeat(True), rej=itertools.repeat(True))
        # The one-beat order reaches the held output register just before the order's stage.
        await env.send_at(env.order_src, order(rng, 0x7F00 + stage, beats=1), start + stage - 12)
        tasks = [
            cocotb.start_soon(env.send_at(env.order_src, order(rng, token, instrument=own, quantity=quantity),
                                          start)),
            cocotb.start_soon(env.send_at(env.report_src,
                                          report_bytes(rng, ReportType.PARTIAL_FILL, report_token, 1), start + 1)),
        ]
        await env.wait_for(lambda: env.model.cycle > start + stage + 4)
        env.outputs_ready()
        for task in tasks:
            await task
        await env.quiesce()
        probe = find(env, token)
        stalls = stall_stages(env, probe.t)
        results.append((same_set, stage, quantity, env.verdicts.get(token), sorted(s for s in stalls if s >= 0),
                        slots[report_token] - probe.slot))
        if env.verdicts.get(token) == 0:
            await env.send_report(report_bytes(rng, ReportType.CANCEL, token))
            await env.quiesce()
        token += sets
    for key in ((ACCOUNT, own), (ACCOUNT, other), (ACCOUNT, far)):
        await env.check_ledger(*key)
    for index in {base % sets, distant % sets, token % sets}:
        await env.check_oot_set(index)
    await env.check_counters()
    for row in results:
        env.log.info("same set %s, stall before stage %d, buy %d -> reason %s, stalls after stages %s, "
                     "report slot - order slot %d", *row)
    env.finish()
    misplaced = [row for row in results if row[1] - 1 not in row[4] or row[5] != 1]
    assert not misplaced, f"stall or report slot not where intended: {misplaced}"
    assert {0, Reason.LONG_LIMIT} <= {row[3] for row in results}
