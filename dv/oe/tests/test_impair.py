import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.registers import Counter, State
from tb.env import Env, budget_ns, random_pauses
from tb.traffic import messages
from test_recovery import record, reopen_after_close, start_engine
from test_traffic import verdict_policy

BUDGET_CYCLES = 800000
TIMEOUT_TICKS = 2
BACKOFF_LIMIT = 3
RETRY_LIMIT = 15
CONNECTIONS = 4
RESET_WAIT = 6000  # cycles for the engine to take the peer's data and then its RST
END_COUNTERS = (
    Counter.MSG_ACKED,
    Counter.MSG_CANCELLED,
    Counter.MSG_DISCARDED_ABORT,
    Counter.MSG_DISCARDED_RESET,
    Counter.MSG_DISCARDED_FAILED,
)
REPORTED = (
    Counter.MSG_ACCEPTED,
    Counter.MSG_ACKED,
    Counter.TX_RETRANSMIT_FRAMES,
    Counter.FAST_RETRANSMITS,
    Counter.TIMEOUTS,
    Counter.DUP_ACKS,
    Counter.TX_PROBE_FRAMES,
    Counter.RX_OUT_OF_ORDER,
    Counter.RX_OLD,
    Counter.RX_RESETS,
)


# IMPAIRMENT PLANS


def engine_loss(peer):
    peer.impair_engine = dict(loss=0.05)


def peer_loss(peer):
    peer.impair = dict(loss=0.06, ack_lost=0.1)


def engine_duplicate(peer):
    peer.impair_engine = dict(duplicate=0.1)


def peer_duplicate(peer):
    peer.impair = dict(duplicate=0.1)


def reorder(peer):
    peer.impair = dict(swap=0.1)
    peer.impair_engine = dict(reorder=0.06)


def corrupt(peer):
    peer.impair = dict(corrupt=0.05, fcs=0.05)
    peer.impair_engine = dict(corrupt=0.03, fcs=0.03)


def delay(peer):
    peer.impair_engine = dict(delay=0.2)
    peer.delay = (20, 400)
    peer.gap = (0, 60)
    peer.ack_delay = (0, 200)


def windows(peer):
    # Random window changes can open the window far past what a closed window drains in a run, so they stay off.
    peer.close_rate = 0.0005
    peer.close_hold = (4000, 8000)
    peer.update_loss = 0.6


def engine_acks_dropped(peer):
    peer.impair_engine = dict(ack_drop=0.5)
    peer.ack_loss = 0.2


def everything(peer):
    peer.impair = dict(loss=0.03, duplicate=0.03, swap=0.03, corrupt=0.03, fcs=0.03, old=0.03, keepalive=0.02,
                       overlap=0.03, ack_lost=0.05)
    peer.impair_engine = dict(loss=0.02, duplicate=0.02, reorder=0.02, corrupt=0.01, fcs=0.01, delay=0.05, ack_drop=0.2)
    peer.delay = (20, 300)
    peer.ack_loss = 0.05
    peer.close_rate = 0.0002
    peer.close_hold = (1000, 3000)
    peer.update_loss = 0.3


# RESETS FROM THE PEER


class Resets:
    """Every few thousand cycles the peer resets a connection; it is checked and opened again."""

    def __init__(self, env, rng, connections, windows):
        self.env = env
        self.rng = rng
        self.connections = connections
        self.windows = windows
        self.running = True
        self.count = 0

    async def run(self):
        env = self.env
        peer = env.peer
        while self.running:
            await ClockCycles(env.dut.i_clk, self.rng.randint(1500, 4000))
            if not self.running:
                break
            c = self.rng.choice(self.connections)
            peer_end = peer.conns.get(c)
            if peer_end is None or peer_end.resetting:
                continue

            # The engine takes all the peer's data first, so the RST carries its rcv_nxt.
            peer_end.hold_data = True
            limit = env.cycle + RESET_WAIT
            await env.wait_for(lambda: peer_end.unacked() == 0 and not peer_end.resend_from or env.cycle >= limit)
            peer.reset_connection(peer_end)
            conn = env.model.conns[c]
            await env.wait_for(lambda: not conn.live or env.cycle >= limit + RESET_WAIT)
            assert not conn.live, f"connection {c} still live {RESET_WAIT} cycles after the peer's RST"
            # The model may know the close only to a range of cycles, so STATE is read after its end.
            close_high = conn.close_high
            await env.wait_for(lambda: env.cycle > close_high + 2)
            state = await env.read_state(c)
            assert state["state"] == State.RESET, f"connection {c} STATE {state} after the peer's RST"

            # Frames granted before the close and app packets of the old generation leave first.
            await ClockCycles(env.dut.i_clk, 200)
            await env.wait_for(lambda: not any(p.conn == c for p in env.model.app_expected))
            window, scale = self.windows[c]
            await reopen_after_close(env, c, window=window, scale=scale)
            self.count += 1


# RUN


async def impaired(dut, name, seed, count, plan, resets=False, small_windows=False):
    seed += 1000 * int(os.environ.get("PRG_SEED", 0))
    env = Env(dut, seed=seed)
    rng = random.Random(seed)
    await start_engine(env, TIMEOUT_TICKS, BACKOFF_LIMIT, RETRY_LIMIT)
    used = list(range(min(env.connections, CONNECTIONS)))
    if small_windows:
        options = [(2048, 0), (600, 0), (160, 2), (1024, 1)]
    else:
        options = [(0xFFFF, rng.randint(0, 2)) for _ in used]
    conn_windows = {c: options[c % len(options)] for c in used}
    for c in used:
        window, scale = conn_windows[c]
        await env.open(c, window=window, scale=scale)
    env.verdicts.policy = verdict_policy(env, random.Random(seed + 1))
    env.backpressure(mac=random_pauses(random.Random(seed + 2), 0.1), app=random_pauses(random.Random(seed + 3), 0.2))
    peer = env.peer
    peer.sending = True
    peer.data_rate = 0.03
    peer.sizes = (1, 600)
    plan(peer)
    env.start_peer()
    reset_task = None
    if resets:
        reset_task = Resets(env, random.Random(seed + 4), used, conn_windows)
        task = cocotb.start_soon(reset_task.run())

    await messages(env, rng, count, connections=used, spec_share=0.4, gap=[(0, 2), (0, 10), (10, 60)])
    if reset_task is not None:
        reset_task.running = False
        await task
    peer.sending = False
    await ClockCycles(dut.i_clk, 500)
    peer.calm()
    await env.quiesce(max_cycles=200000)
    await env.check_registers()

    # End states from the engine's counters: every accepted message acknowledged, cancelled or discarded
    values = {k: await env.read_counter(k) for k in (Counter.MSG_ACCEPTED,) + END_COUNTERS + REPORTED}
    ends = sum(values[k] for k in END_COUNTERS)
    assert values[Counter.MSG_ACCEPTED] == ends, f"{values[Counter.MSG_ACCEPTED]} messages accepted, {ends} ended"

    applied = dict(sorted(peer.applied.items()))
    resent = sum(c.retransmissions for c in peer.conns.values())
    figures = ", ".join(f"{k.name} {values[k]}" for k in REPORTED)
    record(env, f"impair {name}: {figures}; peer saw {resent} resends on open connections; applied {applied}")
    if reset_task is not None:
        record(env, f"impair {name}: {reset_task.count} connections reset by the peer and opened again")
    env.finish()
    return env, values, applied


def applied_at_least(applied, names, least=3):
    for name in names:
        assert applied.get(name, 0) >= least, f"impairment '{name}' applied {applied.get(name, 0)} times, fewer than {least}"


# EACH IMPAIRMENT ALONE


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def engine_frames_lost(dut):
    _, values, applied = await impaired(dut, "engine frames lost", 501, 400, engine_loss)
    applied_at_least(applied, ["engine frame lost"])
    assert values[Counter.TX_RETRANSMIT_FRAMES] and values[Counter.TIMEOUTS] + values[Counter.FAST_RETRANSMITS]


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def peer_segments_lost(dut):
    _, values, applied = await impaired(dut, "peer segments lost", 502, 300, peer_loss)
    applied_at_least(applied, ["peer ack lost"])
    assert values[Counter.RX_OUT_OF_ORDER], "no segment of the peer arrived out of order"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def engine_frames_duplicated(dut):
    env, _, applied = await impaired(dut, "engine frames duplicated", 503, 300, engine_duplicate)
    applied_at_least(applied, ["engine frame duplicated"])
    assert sum(c.rejected for c in env.peer.conns.values()), "the peer rejected no duplicate"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def peer_segments_duplicated(dut):
    _, values, _ = await impaired(dut, "peer segments duplicated", 504, 300, peer_duplicate)
    assert values[Counter.RX_OLD], "no duplicate segment reached the engine as old"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reordered(dut):
    _, values, applied = await impaired(dut, "reordered", 505, 400, reorder)
    applied_at_least(applied, ["engine frame reordered"])
    assert values[Counter.RX_OUT_OF_ORDER], "no segment of the peer arrived out of order"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def corrupted(dut):
    env, values, applied = await impaired(dut, "corrupted", 506, 400, corrupt)
    applied_at_least(applied, ["engine frame corrupted", "engine frame with bad FCS"], least=2)
    counters = env.model.counters
    assert counters[Counter.RX_BAD_CHECKSUM] and counters[Counter.RX_BAD_FCS], "no bad segment reached the engine"
    assert values[Counter.TX_RETRANSMIT_FRAMES], "no frame was resent"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def delayed(dut):
    _, _, applied = await impaired(dut, "delayed", 507, 300, delay)
    applied_at_least(applied, ["engine frame delayed"])


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def window_changes(dut):
    _, values, applied = await impaired(dut, "window changes", 508, 600, windows, small_windows=True)
    applied_at_least(applied, ["window closed", "window update lost"], least=2)
    assert values[Counter.TX_PROBE_FRAMES], "no window probe was sent"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def engine_acks_lost(dut):
    _, _, applied = await impaired(dut, "engine ACKs dropped", 509, 300, engine_acks_dropped)
    applied_at_least(applied, ["engine ack dropped"])


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def peer_resets(dut):
    _, values, applied = await impaired(dut, "peer resets", 510, 600, lambda peer: None, resets=True)
    applied_at_least(applied, ["peer reset"], least=2)
    assert values[Counter.RX_RESETS] == applied["peer reset"], f"RX_RESETS {values[Counter.RX_RESETS]}"


# ALL TOGETHER


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def all_impairments(dut):
    _, values, applied = await impaired(dut, "all", 511, 600, everything, resets=True, small_windows=True)
    applied_at_least(applied, ["engine frame lost", "engine frame reordered", "window closed", "peer reset"], least=1)
    assert values[Counter.TX_RETRANSMIT_FRAMES], "no frame was resent"
