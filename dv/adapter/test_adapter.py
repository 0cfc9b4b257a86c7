import os
import random

import cocotb

from env import GATE_LATENCY, GRANT_LEAD, AdapterEnv, Reason, budget_ns, engine_tb, parameters, plan_orders

SEED = 3011
IDLE_ORDERS = 100
SPACED_ORDERS = 150
BURST_ORDERS = 400
HELD_ORDERS = 600
BUDGET_CYCLES = 400000


def idle_spacing(rng):
    # Long enough for a frame, its verdict and the peer's ACK to be over before the next order
    return rng.randint(40, 56)


def moderate_spacing(rng):
    return rng.randint(8, 40)


class BurstSpacing:
    """Back-to-back orders, one per four cycles, in bursts with a pause after each."""

    def __init__(self, low=4, high=24):
        self.low = low
        self.high = high
        self.left = 0

    def __call__(self, rng):
        if self.left <= 0:
            self.left = rng.randint(self.low, self.high)
        self.left -= 1
        return 4 if self.left else rng.randint(60, 400)


def failures(env, *records, extra=()):
    return (
        env.gate.model.errors
        + env.engine.model.errors
        + env.engine.peer.errors
        + [text for record in records for text in record.problems]
        + list(extra)
    )


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def speculative_against_committed(dut):
    """The same orders twice: forked to both blocks speculatively, then sent to the engine from the forward stream."""
    seed = SEED + 1000 * int(os.environ.get("PRG_SEED", 0))
    env = AdapterEnv(dut, seed)
    sizes = parameters()
    env.log.info("sizes: %s", ", ".join(f"{name} {value}" for name, value in sizes.items()))
    plan = plan_orders(
        random.Random(seed),
        env.gate.accounts,
        env.gate.instruments,
        [
            ("idle engine", IDLE_ORDERS, idle_spacing),
            ("spaced 8 to 40 cycles", SPACED_ORDERS, moderate_spacing),
            ("bursts", BURST_ORDERS, BurstSpacing()),
        ],
    )

    speculative = await env.run(plan, committed=False)
    committed = await env.run(plan, committed=True)
    figures, problems = env.compare(plan, speculative, committed, exact_phases=("idle engine",))
    for line in figures:
        env.log.info(line)

    # The traffic must have exercised what the checks are about
    codes = {order.code for order in speculative.orders.values()}
    reasons = {Reason(code).name for code in codes if code}
    if 0 not in codes or len(reasons) < 6:
        problems.append(f"traffic too narrow: pass {0 in codes}, reject reasons {sorted(reasons)}")
    leads = [
        first - (speculative.orders[serial].cycle0 + GATE_LATENCY + 1)
        for serial, firsts in speculative.aborted.items()
        if serial in speculative.orders
        for first in firsts
    ]
    if not leads:
        problems.append("no speculative frame ended with the abort mark")
    else:
        known = [lead for lead in leads if lead > GRANT_LEAD]
        figures.append(
            f"adapter frames cancelled on the wire (speculative run): {len(leads)}, of which {len(known)} started "
            f"more than {GRANT_LEAD} cycles after the engine knew the cancel (largest {max(leads)})"
        )

    env.gate.commits.finish()
    env.write_stats(dict(module="test_adapter", figures=figures, speculative=speculative.stats,
                         committed=committed.stats))
    errors = failures(env, speculative, committed, extra=problems)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def full_engine_holds_the_fork(dut):
    """Long bursts while the MAC stalls, so the engine's verdict queue fills and the fork holds both blocks."""
    seed = SEED + 1 + 1000 * int(os.environ.get("PRG_SEED", 0))
    env = AdapterEnv(dut, seed)
    plan = plan_orders(random.Random(seed), env.gate.accounts, env.gate.instruments,
                       [("long bursts", HELD_ORDERS, BurstSpacing(40, 80))])
    stalls = engine_tb.phased_pauses(random.Random(seed + 2), [((100, 400), 0.0), ((100, 500), 0.95)])
    record = await env.run(plan, committed=False, mac_pauses=stalls)

    held = record.stats["strategy_waits"].get("order stream not ready", 0)
    problems = []
    if not held:
        problems.append("the engine never held the order stream, so the fork was not exercised")
    passed = sum(order.code == 0 for order in record.orders.values())
    figure = (f"adapter fork held by the engine: {held} cycles; {passed} orders passed, "
              f"{len(record.orders) - passed} rejected")
    env.log.info(figure)
    env.gate.commits.finish()
    env.write_stats(dict(module="test_adapter", figures=[figure], speculative=record.stats))
    errors = failures(env, record, extra=problems)
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"
