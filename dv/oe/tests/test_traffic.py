import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.registers import Counter
from tb.env import Env, budget_ns, phased_pauses, random_pauses
from tb.traffic import host_frames, messages

BUDGET_CYCLES = 400000


def verdict_policy(env, rng):
    """Pass or cancel at random, most verdicts near VERDICT_LATENCY, some exactly at it or late."""

    def policy(index):
        latency = env.model.verdict_latency
        roll = rng.random()
        if roll < 0.15:
            delay = latency
        elif roll < 0.3:
            delay = latency + rng.randint(1, 30)
        else:
            delay = max(1, latency + rng.randint(-10, 0))
        return rng.random() < 0.65, delay

    return policy


async def mixed(dut, seed, messages_count, window_changes):
    # PRG_SEED moves every seed of the run, to explore beyond the fixed ones
    seed += 1000 * int(os.environ.get("PRG_SEED", 0))
    env = Env(dut, seed=seed)
    rng = random.Random(seed)
    await env.start(scale=rng.randint(0, 3))
    env.verdicts.policy = verdict_policy(env, random.Random(seed + 1))
    env.backpressure(
        mac=phased_pauses(random.Random(seed + 2), [((20, 200), 0.0), ((20, 200), 0.3), ((5, 30), 0.9)]),
        app=random_pauses(random.Random(seed + 3), 0.3),
        host=phased_pauses(random.Random(seed + 4), [((50, 400), 0.1), ((100, 800), 1.0)]),
    )
    env.host_tx_src.set_pause_generator(random_pauses(random.Random(seed + 6), 0.3))
    peer = env.peer
    peer.sending = True
    peer.data_rate = 0.01
    peer.window_changes = window_changes
    peer.impair = dict(loss=0.05, duplicate=0.05, reorder=0.05, corrupt=0.05, fcs=0.05, old=0.05, keepalive=0.03,
                       overlap=0.08)
    peer.host_rate = 0.002
    peer.extra_padding = 0.05
    env.start_peer()

    host = cocotb.start_soon(host_frames(env, random.Random(seed + 5), 12))
    await messages(env, rng, messages_count, spec_share=0.5, gap=[(0, 2), (0, 10), (10, 60)])
    await host
    peer.sending = False
    peer.host_rate = 0
    await ClockCycles(dut.i_clk, 200)
    await env.quiesce(max_cycles=60000)
    await env.check_registers()

    counters = env.model.counters
    env.log.info("counters: %s", ", ".join(f"{k.name} {counters[k]}" for k in Counter))
    assert counters[Counter.MSG_CANCELLED] > 0 and counters[Counter.VERDICT_PASS] > 0, "verdicts were not mixed"
    assert counters[Counter.RX_DELIVERED] > 0 and counters[Counter.RX_HOST_FRAMES] > 0, "receive traffic was not mixed"
    assert counters[Counter.TX_HOST_FRAMES] > 0, "no host frame was sent"
    for k in (Counter.LATE_VERDICT, Counter.TX_ABORTED_FRAMES, Counter.RX_TRIMMED, Counter.RX_OLD, Counter.RX_OUT_OF_ORDER,
              Counter.RX_BAD_CHECKSUM, Counter.RX_BAD_FCS, Counter.TX_ACK_FRAMES):
        assert counters[k] > 0, f"mixed traffic left {k.name} at zero"
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def mixed_traffic(dut):
    await mixed(dut, 101, 1500, window_changes=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def mixed_traffic_window_changes(dut):
    await mixed(dut, 202, 800, window_changes=True)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def small_windows(dut):
    """Windows that hold two or three messages, scaled and not, so frames wait for the peer's acknowledgements."""
    env = Env(dut, seed=303)
    rng = random.Random(303)
    await env.start(connections=0)
    windows = [(300, 0), (2, 8), (3, 7), (0x90, 1)]
    for c in range(min(env.connections, len(windows))):
        window, scale = windows[c]
        await env.open(c, window=window, scale=scale)
    env.start_peer()
    env.peer.ack_delay = (50, 150)
    env.verdicts.policy = verdict_policy(env, random.Random(304))
    used = list(range(min(env.connections, len(windows))))
    await messages(env, rng, 150, connections=used, spec_share=0.3, gap=(0, 3))
    await env.quiesce()
    await env.check_registers()
    served = sum(1 for c in used if env.peer.conns[c].frames_good)
    env.log.info("frames per connection: %s", [env.peer.conns[c].frames_good for c in used])
    assert served == len(used), "a connection sent nothing"
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def stress(dut):
    """Mostly speculative messages with slow verdicts, so the verdict queue fills, under heavy backpressure."""
    await run_stress(dut)


async def run_stress(dut):
    seed = 404 + 1000 * int(os.environ.get("PRG_SEED", 0))
    env = Env(dut, seed=seed)
    rng = random.Random(seed)
    await env.start(scale=rng.randint(0, 2))
    vrng = random.Random(seed + 1)
    env.verdicts.policy = lambda index: (vrng.random() < 0.5, vrng.choice([1, 12, 13, 40, 300, 1000, 2000]))
    env.backpressure(
        mac=phased_pauses(random.Random(seed + 2), [((20, 200), 0.6), ((5, 50), 0.95), ((20, 100), 0.0)]),
        app=phased_pauses(random.Random(seed + 3), [((20, 200), 0.6), ((50, 300), 1.0)]),
        host=random_pauses(random.Random(seed + 4), 0.8),
    )
    peer = env.peer
    peer.sending = True
    peer.data_rate = 0.02
    peer.impair = dict(loss=0.05, duplicate=0.05, reorder=0.05, corrupt=0.05, fcs=0.05, old=0.05, overlap=0.05)
    peer.host_rate = 0.004
    env.start_peer()
    host = cocotb.start_soon(host_frames(env, random.Random(seed + 5), 10, gap=(50, 500)))
    await messages(env, rng, 700, spec_share=0.9, gap=[(0, 0), (0, 0), (0, 5), (20, 100)])
    await host
    peer.sending = False
    peer.host_rate = 0
    await env.quiesce(max_cycles=80000)
    await env.check_registers()
    counters = env.model.counters
    env.log.info("counters: %s", ", ".join(f"{k.name} {counters[k]}" for k in Counter))
    env.log.info("message input stalled by a full verdict queue in %d cycles", env.stats["msg_valid_not_ready"])
    assert env.stats["msg_valid_not_ready"] > 0, "the verdict queue never filled"
    env.finish()
