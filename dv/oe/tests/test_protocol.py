import random

import cocotb
from cocotb.triggers import ClockCycles

from model.engine import GRANT_LEAD
from model.packets import MASK32, beats, seq_diff
from model.registers import VERDICTS, Counter
from tb.env import Env, StallWindow, budget_ns
from test_meets import HELD, SegmentLog, advertise, message_frames, peer_ack, receive_at, release, send_messages_at
from test_review import answer_bound

BUDGET_CYCLES = 200000
PROBE_TIMEOUT = 20  # ticks of the retransmission timer, which sends the probe at its expiry
PROBE_WAIT = 256 * PROBE_TIMEOUT + 2000  # cycles of quiet allowed before a window probe


async def send_one(env, length, spec=False):
    """A message with its first beat ten cycles from now; returns the model's message."""
    await send_messages_at(env, [(env.message_frame(0, env.random_payload(length), spec=spec), env.cycle + 10)])
    return env.model.messages[-1]


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def window_past_right_edge(dut):
    """An older segment whose ACK advances snd_una sets the window, though SND.WL1 is past it."""
    env = Env(dut, seed=81)
    await env.start(connections=1, window=192)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    conn = env.model.conns[0]
    iss = conn.snd_una
    await send_one(env, 64)
    await env.wait_for(lambda: conn.snd_nxt == (iss + 64) & MASK32)

    # Two peer segments of 10 bytes, delivered in reverse order; the later one carries A's ACK and window 128.
    first_seq = p0.snd_nxt
    peer.data_segment(p0, 10)
    second_seq = p0.snd_nxt
    peer.data_segment(p0, 10)
    later = advertise(peer, p0, second_seq, bytes(p0.stream[-10:]), iss, 192)
    older = advertise(peer, p0, first_seq, bytes(p0.stream[-20:-10]), (iss + 64) & MASK32, 128)
    await receive_at(env, later, env.cycle + 10)
    await receive_at(env, older, env.cycle + 10)
    await ClockCycles(dut.i_clk, 40)
    assert conn.snd_una == (iss + 64) & MASK32 and conn.snd_wnd == 128
    await env.check_registers()

    # B needs a right edge of ISS + 256, which no ACK has advertised yet.
    b = await send_one(env, 192)
    await ClockCycles(dut.i_clk, 300)
    assert not message_frames(env, b), "B was sent past the peer's right edge"
    last = await receive_at(env, peer_ack(peer, p0, (iss + 64) & MASK32, 192), env.cycle + 10)
    await ClockCycles(dut.i_clk, 60)
    frames = message_frames(env, b)
    assert len(frames) == 1 and frames[0][0] >= last + 1 + GRANT_LEAD, f"B frames {frames} after the ACK in cycle {last}"
    await release(env)
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reordered_window_only_acks(dut):
    """Two ACKs with the same SEG.SEQ and SEG.ACK arrive reordered: the smaller window is taken last."""
    env = Env(dut, seed=82)
    await env.start(connections=1, window=192)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    conn = env.model.conns[0]
    iss = conn.snd_una
    await send_one(env, 64)
    await env.wait_for(lambda: conn.snd_nxt == (iss + 64) & MASK32)
    first_ack = advertise(peer, p0, p0.snd_nxt, b"", (iss + 64) & MASK32, 64)
    second_ack = advertise(peer, p0, p0.snd_nxt, b"", (iss + 64) & MASK32, 192)
    await receive_at(env, second_ack, env.cycle + 10)

    # B fits the edge ISS + 256 advertised before its grant.
    b = await send_one(env, 128)
    await env.wait_for(lambda: conn.snd_nxt == (iss + 192) & MASK32)
    assert len(message_frames(env, b)) == 1
    await receive_at(env, first_ack, env.cycle + 10)
    await ClockCycles(dut.i_clk, 40)
    assert conn.snd_wnd == 64, "the model did not take the older window"
    await env.check_registers()

    # With 128 bytes outstanding and a window of 64, C waits for the next ACK.
    c = await send_one(env, 64)
    await ClockCycles(dut.i_clk, 300)
    assert not message_frames(env, c), "C was sent past the window"
    p0.window = 192
    await release(env)
    assert len(message_frames(env, c)) == 1
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def fast_retransmission_withdrawn(dut):
    """Three duplicate ACKs while C's frame stalls unresolved, then the ACK covering B: no frame at snd_una."""
    stall = StallWindow()
    env = Env(dut, seed=83, mac_ready=stall)
    await env.start(connections=1, verdict_latency=12)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    model = env.model
    counters = model.counters
    conn = model.conns[0]
    iss = conn.snd_una
    b = await send_one(env, 64)
    await env.wait_for(lambda: conn.snd_nxt == (iss + 64) & MASK32)
    since = len(env.frame_log)

    # C's frame is granted and then held by the MAC, so C stays unresolved and nothing else of the connection
    # can be granted while the duplicate ACKs and then the ACK covering B arrive.
    env.verdicts.policy = lambda index: (True, 12)
    first = env.cycle + 10
    stall.start = first + 4
    stall.cycles = 200
    c = await send_one(env, 64, spec=True)
    assert c.first_cycle == first
    for _ in range(3):
        await receive_at(env, advertise(peer, p0, p0.snd_nxt, b"", iss, p0.window), env.cycle + 2)
    assert counters[Counter.FAST_RETRANSMITS] == 1 and conn.fast is b
    await receive_at(env, advertise(peer, p0, p0.snd_nxt, b"", (iss + 64) & MASK32, p0.window), env.cycle + 2)
    assert env.cycle < stall.start + stall.cycles - 10, "the stall ended before the ACK covering B"
    await env.wait_for(lambda: counters[Counter.TX_MESSAGE_FRAMES] >= 2)
    await release(env)
    frames = [f[3:6] for f in env.frame_log[since:]]
    assert frames == [("message", 0, c.serial)], f"frames after B: {frames}"
    assert len(message_frames(env, b)) == 1 and c.verdict is True
    assert counters[Counter.TX_RETRANSMIT_FRAMES] == 0
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES + PROBE_WAIT), timeout_unit="ns")
async def persist_probe(dut):
    """A window update lost while a message waits for room: a probe at snd_una - 1 brings the peer's window back."""
    env = Env(dut, seed=84)
    await env.start(connections=1, window=192)
    await env.set_timer(timeout=PROBE_TIMEOUT)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    conn = env.model.conns[0]
    probe_log = []
    env.subscribers.append(lambda kind, item, cycle: probe_log.append((cycle, item[1])) if kind == "tx_probe" else None)
    iss = conn.snd_una
    await send_one(env, 64)
    await env.wait_for(lambda: conn.snd_nxt == (iss + 64) & MASK32)
    await receive_at(env, peer_ack(peer, p0, (iss + 64) & MASK32, 100), env.cycle + 10)
    p0.ack_due = None

    # B does not fit a window of 100 and the peer's update to 192 is lost, so only a probe can move it.
    b = await send_one(env, 128)
    since = env.cycle
    await env.wait_for(lambda: probe_log or env.cycle > since + PROBE_WAIT)
    probes = [segment for _, segment in probe_log]
    assert probes, f"no window probe in {PROBE_WAIT} cycles while B waits for room"
    assert probes[0].seq == (iss + 63) & MASK32, f"probe carries seq {probes[0].seq:#010x}, not snd_una - 1"
    await receive_at(env, peer_ack(peer, p0, (iss + 64) & MASK32, 192), env.cycle + 10)
    await ClockCycles(dut.i_clk, 60)
    assert len(message_frames(env, b)) == 1, "B was not sent after the peer's answer"
    await release(env)
    await env.quiesce()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def verdict_entry_reuse(dut):
    """A verdict entry held by a waiting message is not handed to a later one after the other entries cycle."""
    env = Env(dut, seed=85)
    await env.start(connections=1, window=0)
    env.start_peer()
    peer = env.peer
    p0 = peer.conns[0]
    model = env.model
    counters = model.counters

    # A passes but waits for the window, so it holds its entry; every other entry is taken and freed once.
    plan = [True] + [index % 2 == 0 for index in range(VERDICTS - 1)] + [False]
    env.verdicts.policy = lambda index: (plan[index], 2)
    a = await send_one(env, 64, spec=True)
    for _ in range(VERDICTS - 1):
        await env.msg_src.send(env.message_frame(0, b"", spec=True, length=0, beats_sent=1))
    await env.msg_src.wait()
    await env.wait_for(lambda: model.verdicts_in == VERDICTS)
    c = await send_one(env, 64, spec=True)
    await env.wait_for(lambda: model.verdicts_in == VERDICTS + 1)
    assert a.verdict is True and c.verdict is False and c.state == "accepted"
    await ClockCycles(dut.i_clk, 40)
    assert not message_frames(env, a), "A was sent with a window of zero"

    p0.window = 0xFFFF
    env.receive(peer.ack_segment(p0))
    await env.quiesce()
    frames = message_frames(env, a)
    assert len(frames) == 1 and not frames[0][6], f"A frames {frames}"
    assert not message_frames(env, c)
    assert counters[Counter.MSG_CANCELLED] == 1 and counters[Counter.MSG_ACCEPTED] == 2
    assert counters[Counter.MSG_DROP_LENGTH] == VERDICTS - 1
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def abort_then_ack(dut):
    """Peer data around the last beat of a speculative frame that aborts: the next frame carries the rolled-back number."""
    env = Env(dut, seed=86)
    await env.start(connections=1, verdict_latency=12)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (0, 10)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    env.acks.bound = answer_bound(env)
    log = SegmentLog(env)
    # On an idle engine the 64-byte speculative frame runs from cycle 6 to 13, so a verdict in 13 is late.
    for passed in (False, True):
        env.verdicts.policy = lambda index, p=passed: (p, 13)
        for offset in range(-10, 5):
            first = env.cycle + 30
            before = conn.rcv_nxt
            data = peer.data_segment(p0, 30)
            segment = cocotb.start_soon(receive_at(env, data, first + 13 + offset - beats(len(data)) + 1))
            await send_messages_at(env, [(env.message_frame(0, env.random_payload(64), spec=True), first)])
            a = model.messages[-1]
            await segment
            await env.quiesce()
            name = f"{'pass' if passed else 'cancel'} one cycle late, segment offset {offset}"
            (a_first, _, a_end, _, _, _, abort), *_ = message_frames(env, a)
            assert a_first == first + 6 and a_end == first + 13 and abort, f"{name}: A's first frame"
            seq = log.messages[a.serial][0][2].seq
            after = [(end, segment) for _, end, segment in log.acks if end > a_end]
            after += [(entry[1], entry[2]) for entries in log.messages.values() for entry in entries if entry[1] > a_end and not entry[3]]
            after.sort(key=lambda x: x[0])
            assert after and after[0][1].seq == seq, f"{name}: next good frame carries seq {after[0][1].seq:#010x}, not {seq:#010x}"
            assert after[-1][1].ack == conn.rcv_nxt == (before + 30) & MASK32, f"{name}: the segment was not acknowledged"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def ack_on_unacceptable_segments(dut):
    """Out-of-order and wholly old segments still advance snd_una, set the window and set the pending ACK."""
    env = Env(dut, seed=87)
    rng = random.Random(87)
    await env.start(connections=1, window=0x4000)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    counters = model.counters
    env.receive(peer.data_segment(p0, 100))
    await env.quiesce()
    for kind in ("out of order", "wholly old", "out of order", "wholly old"):
        await send_one(env, 64)
        await env.wait_for(lambda: seq_diff(conn.snd_nxt, conn.snd_una) == 64)
        await ClockCycles(dut.i_clk, 4)
        before = list(counters)
        acks_before = counters[Counter.TX_ACK_FRAMES]
        rcv_nxt = conn.rcv_nxt
        window = rng.randrange(0x1000, 0x4000)
        if kind == "out of order":
            frame = advertise(peer, p0, (rcv_nxt + 200) & MASK32, bytes(40), conn.snd_nxt, window)
        else:
            frame = advertise(peer, p0, (rcv_nxt - 60) & MASK32, bytes(p0.stream[-60:]), conn.snd_nxt, window)
        await receive_at(env, frame, env.cycle + 10)
        await ClockCycles(dut.i_clk, 100)
        assert conn.snd_una == conn.snd_nxt and conn.snd_wnd == window and conn.rcv_nxt == rcv_nxt
        assert counters[Counter.ACKS] == before[Counter.ACKS] + 1
        counter = Counter.RX_OUT_OF_ORDER if kind == "out of order" else Counter.RX_OLD
        assert counters[counter] == before[counter] + 1
        assert counters[Counter.TX_ACK_FRAMES] == acks_before + 1, f"{kind}: the segment was not answered by one pure ACK"
        await env.check_registers()
        p0.ack_due = None
    await release(env)
    await env.quiesce()
    env.finish()
