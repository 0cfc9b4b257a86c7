"""Directed corner cases: framing at every beat, kill timing, limit commit and reference races, stalls."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.records import SIDE_BUY, Reason, Reg
from tb.env import Env, budget_ns
from tb.stimulus import Session, Tokens, order_bytes

BUDGET_CYCLES = 60000
INSTRUMENT = 3
ACCOUNT = 1


async def prepared(dut, seed, **limits):
    env = Env(dut)
    rng = random.Random(seed)
    await env.start()
    await env.configure_standard(**limits)
    env.outputs_ready()
    return env, rng


def plain_order(rng, token, **fields):
    values = dict(account=ACCOUNT, instrument=INSTRUMENT, side=SIDE_BUY, token=token, quantity=10, price=1000)
    values.update(fields)
    return order_bytes(rng, **values)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def framing_every_position(dut):
    env, rng = await prepared(dut, 1)
    cases = [dict(beats=n) for n in (1, 2, 3, 5, 6, 9)]
    cases += [dict(gaps={k: g}) for k in (1, 2, 3) for g in (1, 3)]
    cases += [dict(gaps={2: 1, 3: 2}), dict(beats=6, gaps={4: 1}), dict(beats=5, gaps={1: 2})]
    bad = []
    token = 0x100
    for case in cases:
        token += 1
        bad.append(token)
        data = plain_order(rng, token, beats=case.get("beats", 4))
        await env.send_at(env.order_src, data, env.cycle + 3, case.get("gaps"))
        token += 1
        await env.send_at(env.order_src, plain_order(rng, token), env.cycle + 1)
    await env.quiesce()
    await env.check_counters()
    env.finish()
    assert all(env.verdicts.get(t) == Reason.FRAMING for t in bad), "a malformed order was not seen as FRAMING"
    assert all(env.verdicts.get(t) == 0 for t in range(0x102, token + 1, 2)), "order after a malformed one not passed"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def kill_pin_every_position(dut):
    env, rng = await prepared(dut, 2)
    intent = {}
    for offset in range(0, 9):
        token = 0x200 + offset
        start = env.cycle + 4
        task = cocotb.start_soon(env.send_at(env.order_src, plain_order(rng, token), start))
        await env.drive_at(start + offset)
        dut.i_kill.value = 1
        await env.drive_at(start + 9)
        dut.i_kill.value = 0
        await task
        await ClockCycles(dut.i_clk, 4)
        intent[token] = Reason.KILL if offset <= 6 else 0
    # A pulse that ends before the commit cycle leaves the order alone.
    start = env.cycle + 4
    task = cocotb.start_soon(env.send_at(env.order_src, plain_order(rng, 0x2FF), start))
    await env.drive_at(start + 2)
    dut.i_kill.value = 1
    await env.drive_at(start + 4)
    dut.i_kill.value = 0
    await task
    intent[0x2FF] = 0
    await env.quiesce()
    env.finish()
    seen = {token: env.verdicts.get(token) for token in intent}
    assert seen == intent, f"kill pin sweep produced {seen}"


async def register_kill_sweep(env, rng, register, value, base_token):
    outcomes = {}
    for offset in range(-4, 10):
        token = base_token + offset + 4
        start = env.cycle + 8
        task = cocotb.start_soon(env.send_at(env.order_src, plain_order(rng, token), start))
        await env.drive_at(start + offset)
        marks = []
        env.subscribers.append(lambda kind, item, cycle: marks.append(cycle) if kind == "csr_write" else None)
        await env.write_ok(register, value)
        env.subscribers.pop()
        await env.drive_at(max(env.cycle + 1, start + 10))
        await env.write_ok(register, 0)
        await task
        await env.quiesce()
        outcomes[marks[0] - start] = env.verdicts.get(token)
    return outcomes


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def kill_bits_every_position(dut):
    env, rng = await prepared(dut, 3)
    control = await register_kill_sweep(env, rng, Reg.CONTROL, 1, 0x300)
    account = await register_kill_sweep(env, rng, Reg.ACCOUNT_KILL_LO, 1 << ACCOUNT, 0x400)
    env.log.info("CONTROL.KILL write cycle relative to the first beat -> reason: %s", control)
    env.log.info("ACCOUNT_KILL write cycle relative to the first beat -> reason: %s", account)
    env.finish()
    assert {Reason.KILL, 0} <= set(control.values()), "CONTROL.KILL sweep did not reach both sides of the commit"
    assert {Reason.ACCOUNT_KILL, 0} <= set(account.values()), "ACCOUNT_KILL sweep did not reach both sides"
    inside = [k for k, v in control.items() if 0 <= k <= 7 and v == Reason.KILL]
    assert len(inside) >= 6, f"kill bit raised between the first beat and commit rejected only {inside}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def global_rate_at_stage4(dut):
    env, rng = await prepared(dut, 7)
    await env.write_ok(Reg.GLOBAL_RATE, 0)
    outcomes = {}
    stages = {}
    for offset in range(-6, 9):
        token = 0x710 + offset
        start = env.cycle + 12
        task = cocotb.start_soon(env.send_at(env.order_src, plain_order(rng, token), start))
        await env.drive_at(start + offset - 2)
        await env.write_ok(Reg.GLOBAL_RATE, 1 | 1 << 16)
        opened = env.write_log[-1][0]
        await env.write_ok(Reg.GLOBAL_RATE, 0)
        await task
        await env.quiesce()
        probe = [o for o in env.forwarded + env.rejected if o.fields.token == token][-1]
        outcomes[opened - start] = env.verdicts.get(token)
        stages[opened - start] = probe.stage4_cycle - probe.cycle0
    env.log.info("GLOBAL_RATE opened in cycle (relative to the first beat) -> reason: %s", outcomes)
    env.finish()
    assert set(stages.values()) == {4}, f"stage 4 not four cycles after the first beat: {stages}"
    assert {0, Reason.GLOBAL_RATE} <= set(outcomes.values()), f"sweep missed one side: {outcomes}"
    assert any(k == 4 and v == 0 for k, v in outcomes.items()), f"a write in the stage-4 cycle was missed: {outcomes}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def commit_in_burst(dut):
    env, rng = await prepared(dut, 4, max_quantity=100)
    offsets = set()
    quantities = [50, 100]
    token = 0x500
    for phase in range(8):
        new_max = quantities[phase % 2]
        await env.load_instrument(INSTRUMENT, env.model.inst_banks[env.model.active_bank][INSTRUMENT]._replace(
            max_quantity=new_max))
        marks = []
        firsts = []

        def watch(kind, item, cycle):
            if kind == "csr_write" and item[0] == Reg.COMMIT:
                marks.append(cycle)
            elif kind == "first_beat":
                firsts.append(cycle)

        env.subscribers.append(watch)
        for _ in range(12):
            token += 1
            env.order_src.send_nowait(plain_order(rng, token, quantity=75))
        await env.wait_for(lambda: len(firsts) >= 4)
        if phase % 4:
            await ClockCycles(dut.i_clk, phase % 4)
        await env.write_ok(Reg.COMMIT, 0)
        await env.quiesce()
        env.subscribers.remove(watch)
        before = [c for c in firsts if c <= marks[0]]
        offsets.add(marks[0] - before[-1])
        await env.wait_commit_done(8 * env.instruments)
    env.log.info("COMMIT BVALID cycle relative to the first beat of the order in flight: %s", sorted(offsets))
    env.finish()
    passed = sum(1 for o in env.forwarded)
    assert 0 < passed < len(env.forwarded) + len(env.rejected), "burst did not straddle the commit"
    assert offsets >= {0, 1, 2, 3}, f"commit landed only at beat offsets {sorted(offsets)}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reference_race(dut):
    env, rng = await prepared(dut, 5, collar=10)
    token = 0x600
    seen = {}
    for offset in (-2, -1, 0, 1, 2):
        token += 1
        start = env.cycle + 4
        task = cocotb.start_soon(env.send_at(env.order_src, plain_order(rng, token, price=2000), start))
        await env.refp_at(start + 1 + offset, INSTRUMENT, 2000)
        await task
        await env.quiesce()
        seen[offset] = env.verdicts.get(token)
        await env.refp_write(INSTRUMENT, 1000)
    register = {}
    for offset in range(-6, 3):
        token += 1
        await env.write_ok(Reg.REF_PRICE, 2000)
        await env.write_ok(Reg.REF_FLAGS, 1)
        start = env.cycle + 10
        marks = []
        task = cocotb.start_soon(env.send_at(env.order_src, plain_order(rng, token, price=2000), start))
        await env.drive_at(start + offset)
        env.subscribers.append(lambda kind, item, cycle: marks.append(cycle) if kind == "csr_write" else None)
        await env.write_ok(Reg.REF_WRITE, INSTRUMENT)
        env.subscribers.pop()
        await task
        await env.quiesce()
        register[marks[0] - start - 1] = env.verdicts.get(token)
        await env.ref_write(INSTRUMENT, 1000)
    # A side-port write past the table is ignored, and REF_WRITE wins a cycle over a waiting side-port write.
    await env.refp_write(env.instruments + INSTRUMENT, 5000)
    token += 1
    await env.send_order(plain_order(rng, token, price=1000))
    await env.quiesce()
    ignored = env.verdicts.get(token)
    clashes = []
    for offset in range(4):
        await env.write_ok(Reg.REF_PRICE, 1000)
        await env.write_ok(Reg.REF_FLAGS, 1)
        dut.i_refp_instrument.value = INSTRUMENT
        dut.i_refp_price.value = 2000
        dut.i_refp_price_valid.value = 1
        dut.i_refp_halt.value = 0
        write = cocotb.start_soon(env.write(Reg.REF_WRITE, INSTRUMENT))
        await ClockCycles(dut.i_clk, offset)
        dut.i_refp_valid.value = 1
        await write
        await ClockCycles(dut.i_clk, 1)
        dut.i_refp_valid.value = 0
        token += 1
        await env.send_order(plain_order(rng, token, price=2000))
        await env.quiesce()
        clashes.append(env.verdicts.get(token))
        await env.refp_write(INSTRUMENT, 1000)
    env.log.info("side-port write relative to stage 1 -> reason: %s", seen)
    env.log.info("REF_WRITE against a held side-port write -> reason: %s", clashes)
    env.log.info("REF_WRITE relative to stage 1 -> reason: %s", register)
    env.finish()
    assert seen == {-2: 0, -1: 0, 0: Reason.COLLAR, 1: Reason.COLLAR, 2: Reason.COLLAR}, f"side-port race: {seen}"
    assert {0, Reason.COLLAR} <= set(register.values()), f"REF_WRITE sweep missed one side: {register}"
    assert ignored == 0, "a side-port write past the table changed a reference price"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def stalls_after_each_stage(dut):
    env, rng = await prepared(dut, 6, max_quantity=60)
    session = Session(env, rng)
    tokens = Tokens(rng, session)
    for ready_run, stall_run in itertools.product((1, 2, 3, 5, 7), (1, 2, 4)):
        pattern = [False] * ready_run + [True] * stall_run
        env.backpressure(fwd=itertools.cycle(pattern), rej=itertools.cycle(pattern))
        for _ in range(12):
            env.order_src.send_nowait(plain_order(rng, tokens.fresh(), quantity=rng.randint(1, 100),
                                                  account=rng.randrange(2), instrument=rng.randrange(4)))
            record = session.next_report()
            if record is not None:
                env.report_src.send_nowait(record)
        await env.quiesce()
    env.outputs_ready()
    for account in range(2):
        for instrument in range(4):
            await env.check_ledger(account, instrument)
    stages = env.model.stats.stall_stages
    env.log.info("stalled cycles by the stage of an order in flight: %s", dict(sorted(stages.items())))
    env.finish()
    assert {1, 4, 5, 6, 7} <= set(stages), f"stalls missed stages: {sorted(stages)}"
    assert {0, Reason.MAX_QUANTITY} <= set(env.verdicts.values())

