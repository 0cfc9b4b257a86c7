import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.packets import HEADER_BYTES, beats
from model.registers import Counter
from tb.env import Env, budget_ns
from tb.traffic import host_frames
from test_review import worst_wait

BUDGET_CYCLES = 200000


def report(env, name, value, limit, unit="cycles"):
    line = f"target {name}: {value} {unit} (limit {limit})"
    env.log.info(line)
    env.results.setdefault("targets", []).append(line)


def message_starts(env, since=0):
    """(first beat of each message, first beat of its first frame) for messages whose first beat is after since."""
    firsts = {}
    for first, _, _, kind, _, serial, _ in env.frame_log:
        if kind == "message" and serial not in firsts:
            firsts[serial] = first
    return [(m.first_cycle, firsts[m.serial], m) for m in env.model.messages if m.serial in firsts and m.first_cycle >= since]


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def idle_latency(dut):
    """A 64-byte message on an idle engine starts its frame at most 4 cycles after its first beat."""
    env = Env(dut, seed=51)
    await env.start(connections=2)
    env.start_peer()
    since = env.cycle
    for k in range(20):
        env.send_message(k % 2, env.random_payload(64))
        await env.quiesce()
    latencies = [start - first for first, start, _ in message_starts(env, since)]
    report(env, "idle_latency", max(latencies), 4)
    assert len(latencies) == 20 and max(latencies) <= 4, f"idle latencies {sorted(set(latencies))}"
    # Other lengths follow max(4, n)
    for length in (1, 16, 17, 65, 128, 200, 256):
        env.send_message(0, env.random_payload(length))
        await env.quiesce()
        first, start, _ = message_starts(env)[-1]
        assert start - first <= max(4, beats(length)), f"{length}-byte message started after {start - first} cycles"
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def speculative_latency(dut):
    """With VERDICT_LATENCY 12 a speculative 64-byte message starts at most 6 cycles after its first beat."""
    env = Env(dut, seed=52)
    await env.start(connections=2, verdict_latency=12)
    env.start_peer()
    env.verdicts.policy = lambda index: (True, 12)
    since = env.cycle
    for k in range(20):
        env.send_message(k % 2, env.random_payload(64), spec=True)
        await env.quiesce()
    latencies = [start - first for first, start, _ in message_starts(env, since)]
    report(env, "speculative_latency", max(latencies), 6)
    assert len(latencies) == 20 and max(latencies) <= 6, f"speculative latencies {sorted(set(latencies))}"
    assert env.model.counters[Counter.LATE_VERDICT] == 0, "a verdict at VERDICT_LATENCY came too late"
    for length in (1, 100, 256):
        env.send_message(0, env.random_payload(length), spec=True)
        await env.quiesce()
        first, start, _ = message_starts(env)[-1]
        limit = max(4, beats(length), 12 + 2 - beats(HEADER_BYTES + length))
        assert start - first <= limit, f"speculative {length}-byte message started after {start - first} cycles"
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def frames_back_to_back(dut):
    """With the MAC ready and messages queued, a frame starts in the cycle after the previous frame's last beat."""
    env = Env(dut, seed=53)
    rng = random.Random(53)
    await env.start()
    env.start_peer()
    env.peer.ack_delay = (0, 4)
    # Queue work on every connection faster than the MAC can carry it, with host frames among it
    lengths = [64] * 200 + [rng.randint(1, 256) for _ in range(200)]
    for k, length in enumerate(lengths):
        env.send_message(k % env.connections, env.random_payload(length))
    start = env.cycle
    hosts = cocotb.start_soon(host_frames(env, random.Random(54), 10, gap=(50, 200), oversize_share=0))
    await env.msg_src.wait()
    end = env.cycle
    await hosts
    frames = [f for f in env.frame_log if start + 100 <= f[0] and f[2] <= end]
    gaps = [b[0] - a[2] - 1 for a, b in zip(frames, frames[1:])]
    idle = sum(gaps)
    report(env, "frame_gap", max(gaps), 0, "idle cycles between frames")
    env.log.info("%d frames while messages were queued, %d idle cycles in all", len(frames), idle)
    await env.quiesce()
    assert len(frames) > 100 and max(gaps) == 0, f"idle cycles between frames: {sorted(set(gaps))}"

    # Worst-case waits with the MAC ready: a message is eligible once the one before it on its connection was
    # granted and its own start time has come.
    waits = []
    previous = {}
    for first, start_, m in sorted(message_starts(env, start), key=lambda x: x[2].serial):
        eligible = max(first + max(4, beats(m.length)), previous.get(m.conn, 0))
        waits.append(start_ - eligible)
        previous[m.conn] = start_ - 3
    bound = worst_wait(env.connections)
    report(env, "connection_frame_wait", max(waits), bound)
    report(env, "host_frame_wait", max(env.host_waits), 95 + 20 + 3)
    assert max(waits) <= bound and max(env.host_waits) <= 95 + 20 + 3
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def message_input_rate(dut):
    """The message input takes one beat per cycle while the connection has room."""
    env = Env(dut, seed=54)
    await env.start()
    env.start_peer()
    env.peer.ack_delay = (0, 2)
    stalls_before = env.stats["msg_valid_not_ready"]
    start = env.cycle
    beats_in = 0
    # Stay within half of every send buffer, so every message finds room
    count = env.connections * env.send_buffer // 2 // 160
    for k in range(count):
        length = 64 if k % 2 else 256
        beats_in += beats(length)
        env.send_message(k % env.connections, env.random_payload(length))
    await env.msg_src.wait()
    cycles = env.cycle - start
    stalls = env.stats["msg_valid_not_ready"] - stalls_before
    report(env, "message_input_stalls", stalls, 0, f"cycles with tvalid and not tready in {cycles} cycles")
    await env.quiesce()
    assert env.model.counters[Counter.MSG_DROP_ROOM] == 0, "messages were dropped for room"
    assert stalls == 0, f"o_msg_tready low with tvalid high in {stalls} cycles"
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def receive_rate(dut):
    """Back-to-back frames of 64 to 1,518 bytes on the MAC receive input, app stream ready: nothing dropped."""
    env = Env(dut, seed=55)
    rng = random.Random(55)
    await env.start(connections=4)
    env.start_peer()
    peer = env.peer
    peer.back_to_back = True
    start = env.cycle
    count = 300
    for k in range(count):
        conn = peer.conns[k % 4]
        size = rng.choice([6, 1460, rng.randint(6, 1460)])
        peer.queue("app", peer.data_segment(conn, size))
    await env.wait_for(lambda: not peer.outbox and env.mac_rx_src.idle())
    cycles = env.cycle - start
    received = [r for r in env.rx_log if r[0] >= start]
    busy = sum(last - first + 1 for first, last, _ in received)
    await env.quiesce()
    counters = env.model.counters
    drops = counters[Counter.RX_DROP_APP_ROOM]
    report(env, "receive_drops", drops, 0, f"frames dropped of {len(received)} back to back ({busy} beats in {cycles} cycles)")
    assert drops == 0 and counters[Counter.RX_DELIVERED] >= count
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def delivery_latency(dut):
    """A segment's first payload beat leaves at most 4 cycles after its frame's last beat."""
    env = Env(dut, seed=56)
    rng = random.Random(56)
    await env.start(connections=2)
    env.start_peer()
    peer = env.peer
    latencies = []
    for k in range(40):
        conn = peer.conns[k % 2]
        env.receive(peer.data_segment(conn, rng.choice([1, 6, 64, 500, 1460])))
        await env.quiesce()
    for first, end, conn, data, packet in env.app_log:
        latencies.append(first - packet.last_cycle)
    report(env, "delivery_latency", max(latencies), 4)
    assert max(latencies) <= 4, f"delivery latencies {sorted(set(latencies))}"
    env.finish()
