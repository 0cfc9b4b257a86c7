import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.engine import GRANT_LEAD
from model.packets import BEAT_BYTES, HEADER_BYTES, MASK32, beats, seq_diff
from model.registers import ConnReg, Counter, Opcode, Reg, Resp, command, conn_address
from tb.env import Env, StallWindow, budget_ns
from test_review import answer_bound, idle_with_work

BUDGET_CYCLES = 200000
HELD = 1 << 30  # peer ACK delay that leaves every ACK to the test


# PLACEMENT


async def receive_at(env, data, first):
    """Put a frame on the MAC receive input with its first beat in cycle first; returns its last beat's cycle."""
    source = env.mac_rx_src
    await source.wait()
    count = len(env.rx_log)
    source.pause = True
    env.receive(data)
    # The source reads pause at the clock edge, so it is cleared in the settled phase of the cycle before.
    await env.wait_for(lambda: env.cycle >= first - 1)
    if env.cycle != first - 1:
        source.pause = False
        raise AssertionError(f"receive_at: cycle {first} already passed (now {env.cycle + 1})")
    source.pause = False
    await env.wait_for(lambda: len(env.rx_log) > count)
    start, last, _ = env.rx_log[count]
    assert start == first, f"receive_at: frame started in cycle {start}, not {first}"
    return last


async def send_messages_at(env, placed):
    """Offer messages with their first beats in given cycles: (frame, first cycle) pairs in order, not overlapping."""
    source = env.msg_src
    await source.wait()
    source.pause = True
    plan = []
    for frame, first in placed:
        source.send_nowait(frame)
        count = len(frame.tdata) // BEAT_BYTES
        start = placed[0][1] + len(plan)
        plan += [False] * (first - start) + [True] * count
    await env.wait_for(lambda: env.cycle >= placed[0][1] - 1)
    if env.cycle != placed[0][1] - 1:
        source.pause = False
        raise AssertionError(f"send_messages_at: cycle {placed[0][1]} already passed (now {env.cycle + 1})")
    for drive in plan:
        source.pause = not drive
        await RisingEdge(env.dut.i_clk)
        await ReadOnly()
    source.pause = False


def advertise(peer, conn, seq, payload, ack, window):
    """A peer segment with a chosen ACK and window field; the peer's right edge follows it."""
    conn.window = window
    edge = (ack + (window << conn.scale)) & MASK32
    if seq_diff(edge, conn.edge) > 0:
        conn.edge = edge
    return peer.segment(conn, seq, payload, ack=ack, window=window)


def peer_ack(peer, conn, ack, window):
    """An ACK from the peer up to ack with a new window field."""
    return advertise(peer, conn, conn.snd_nxt, b"", ack, window)


async def release(env):
    """Let the peer acknowledge everything until the engine has nothing left to send."""
    peer = env.peer
    for _ in range(100):
        await ClockCycles(env.dut.i_clk, 60)
        due = [conn for conn in peer.conns.values() if conn.ack_due is not None]
        if not due and not env.model.outstanding() and env.msg_src.idle() and env.mac_rx_src.idle():
            return
        for conn in due:
            env.receive(peer.ack_segment(conn))
    raise AssertionError(f"engine not quiet after the ACKs were released: {env.model.outstanding()[:4]}")


class SegmentLog:
    """Segments of message frames by message serial, and of pure ACK frames in order."""

    def __init__(self, env):
        self.messages = {}  # serial: [(first, end, segment, abort)]
        self.acks = []  # (connection, end, segment)
        env.subscribers.append(self.event)

    def event(self, kind, item, cycle):
        if kind == "tx_message":
            m, segment, abort, first, _ = item
            self.messages.setdefault(m.serial, []).append((first, cycle, segment, abort))
        elif kind == "tx_ack":
            c, segment = item
            self.acks.append((c, cycle, segment))


def message_frames(env, m):
    return [f for f in env.frame_log if f[3] == "message" and f[5] == m.serial]


async def read_state(env, c):
    """STATE and the live sequence fields of c, read now, against the model."""
    ok = await env.check_registers()
    assert ok, f"connection {c}: registers differ from the model"


# ROWS OF THE TABLE


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def grant_meets_ack(dut):
    """A peer ACK placed around the grant of a message that needs it: the grant uses the state before the ACK."""
    env = Env(dut, seed=61)
    await env.start(connections=1, window=128)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    starts = {}
    for offset in range(-12, 5):
        # Two messages fill the window of 128 bytes, so a third fits only once the first is acknowledged.
        for _ in range(2):
            env.send_message(0, env.random_payload(64))
        await env.wait_for(lambda: seq_diff(conn.snd_nxt, conn.snd_una) == 128)
        await ClockCycles(dut.i_clk, 4)
        una = conn.snd_una
        window = 192 if offset % 2 else 128
        first = env.cycle + 30
        ack = cocotb.start_soon(receive_at(env, peer_ack(peer, p0, (una + 64) & MASK32, window), first + offset - 3))
        await send_messages_at(
            env, [(env.message_frame(0, env.random_payload(64)), first), (env.message_frame(0, env.random_payload(64)), first + 4)]
        )
        third, fourth = model.messages[-2:]
        last = await ack
        await ClockCycles(dut.i_clk, 150)
        await read_state(env, 0)

        # The third message needs the ACK, so it is granted from the cycle after the ACK took effect at the earliest.
        frames = message_frames(env, third)
        assert len(frames) == 1 and not frames[0][6], f"offset {offset}: third message sent {len(frames)} times"
        assert frames[0][0] >= last + 1 + GRANT_LEAD, (
            f"offset {offset}: frame of the third message started in cycle {frames[0][0]}, "
            f"the ACK's last beat was in cycle {last}"
        )
        starts[offset] = (frames[0][0] - first, last - first)
        # The window of the ACK holds the fourth message only when it is 192 bytes.
        sent = message_frames(env, fourth)
        assert bool(sent) == (window == 192), f"offset {offset}: fourth message sent {len(sent)} times with window {window}"
        assert conn.snd_una == (una + 64) & MASK32 and conn.snd_wnd == window
        p0.window = 128
        await release(env)
    env.log.info("meets: third frame start and ACK last beat, from the third first beat, by offset: %s", starts)
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def grant_meets_accepted_segment(dut):
    """Peer data placed around the grant of a message: an older acknowledgement leaves the pending ACK set."""
    env = Env(dut, seed=62)
    await env.start(connections=1)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (10, 10)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    env.acks.bound = answer_bound(env)
    log = SegmentLog(env)
    outcomes = {}
    for offset in range(-14, 6):
        before = conn.rcv_nxt
        first = env.cycle + 30
        data = peer.data_segment(p0, 100)
        segment = cocotb.start_soon(receive_at(env, data, first + offset - beats(len(data)) + 1))
        await env.send_at(env.message_frame(0, env.random_payload(64)), first)
        m = model.messages[-1]
        await segment
        await env.quiesce()
        after = conn.rcv_nxt
        assert after == (before + 100) & MASK32, f"offset {offset}: rcv_nxt did not take the segment"
        (start, end, carried, abort), = log.messages[m.serial]
        assert not abort and carried.ack in (before, after), f"offset {offset}: message carries ack {carried.ack:#010x}"
        later = [a for a in log.acks if a[1] > end and a[2].ack == after]
        if carried.ack == before:
            # The frame carried the older number, so the pending ACK stayed set and a pure ACK followed.
            assert later, f"offset {offset}: no ACK of the segment after a frame that carried the older rcv_nxt"
        outcomes[offset] = "older" if carried.ack == before else "newer"
    env.log.info("meets: acknowledgement carried by the message, by segment offset: %s", outcomes)
    assert set(outcomes.values()) == {"older", "newer"}, "the segments did not fall on both sides of the grant"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def verdict_meets_last_beat(dut):
    """A verdict transferred in the cycle its frame's last beat is first valid is late, with and without a stall."""
    stall = StallWindow()
    env = Env(dut, seed=63, mac_ready=stall)
    await env.start(connections=1)
    env.start_peer()
    model = env.model
    counters = model.counters
    for latency in (12, 20, 5):
        await env.write_ok(Reg.VERDICT_LATENCY, latency)
        for length in (64, 16, 100, 256):
            fb = beats(HEADER_BYTES + length)
            start = max(4, beats(length), latency + 2 - fb)
            last_beat = start + fb - 1
            for passed in (True, False):
                for stall_cycles in (0, 3):
                    for delay, late in ((last_beat, True), (last_beat - 1, False)):
                        env.verdicts.policy = lambda index, p=passed, d=delay: (p, d)
                        before = list(counters)
                        frames_before = len(env.frame_log)
                        count = len(model.spec_first_cycles)
                        env.send_message(0, env.random_payload(length), spec=True)
                        await env.wait_for(lambda: len(model.spec_first_cycles) > count)
                        first = model.spec_first_cycles[-1]
                        stall.start = first + last_beat if stall_cycles else None
                        stall.cycles = stall_cycles
                        await env.quiesce()
                        stall.start = None
                        m = model.spec_entries[-1]
                        frames = [f for f in env.frame_log[frames_before:] if f[3] == "message"]
                        name = f"latency {latency}, length {length}, {'pass' if passed else 'cancel'} in cycle {delay}, stall {stall_cycles}"
                        assert m.verdict_cycle == first + delay, f"{name}: verdict transferred in cycle {m.verdict_cycle - first}"
                        assert frames and frames[0][0] == first + start and frames[0][1] == first + last_beat, (
                            f"{name}: frame from cycle {frames[0][0] - first if frames else None}"
                        )
                        assert frames[0][6] == (late or not passed), f"{name}: abort mark {int(frames[0][6])}"
                        late_count = counters[Counter.LATE_VERDICT] - before[Counter.LATE_VERDICT]
                        cancelled = counters[Counter.MSG_CANCELLED] - before[Counter.MSG_CANCELLED]
                        assert late_count == int(late), f"{name}: LATE_VERDICT counted {late_count}"
                        assert cancelled == int(not passed), f"{name}: MSG_CANCELLED counted {cancelled}"
                        # A late pass sends the message again as an ordinary one; a cancel leaves it unsent.
                        resent = len(frames) == 2 and not frames[1][6]
                        assert (len(frames) == 1) if not (late and passed) else resent, f"{name}: {len(frames)} frames"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def frame_end_meets_grant(dut):
    """The next message's grant around a frame's end: free after an ordinary frame, after the end of a speculative one."""
    env = Env(dut, seed=64)
    await env.start(connections=1, verdict_latency=12)
    env.start_peer()
    env.peer.ack_delay = (0, 4)
    model = env.model
    log = SegmentLog(env)

    # Ordinary frame A, then B with its start time swept across A's end
    since = env.cycle
    for distance in range(4, 16):
        first = env.cycle + 20
        await send_messages_at(
            env, [(env.message_frame(0, env.random_payload(64)), first), (env.message_frame(0, env.random_payload(64)), first + distance)]
        )
        a, b = model.messages[-2:]
        await env.quiesce()
        (a_first, _, a_end, *_), = message_frames(env, a)
        (b_first, *_), = message_frames(env, b)
        expected = max(a_end + 1, b.first_cycle + 4)
        assert a_first == first + 4 and b_first == expected, (
            f"B {distance} cycles after A: frames start in cycles {a_first - first} and {b_first - first}, "
            f"expected 4 and {expected - first}"
        )
        assert log.messages[b.serial][0][2].seq == (log.messages[a.serial][0][2].seq + 64) & MASK32
    idle = idle_with_work(env, since)
    assert not idle, f"idle cycles between frames while a message was eligible: {idle[:4]}"

    # Speculative A, granted before its verdict: B waits for A's end, whether A ends good or aborts
    waits = {}
    for length in (16, 64, 200):
        for kind in ("pass", "late pass", "cancel"):
            first, a, b, a_frames, b_first = await speculative_then_ordinary(env, length, kind)
            a_end = a_frames[0][2]
            name = f"{length}-byte A, {kind}"
            waits[name] = (a_frames[1][0] if kind == "late pass" else b_first) - a_end - 1
            # A is unresolved until its end, seen from the next cycle, and a grant comes three cycles ahead.
            if kind == "late pass":
                assert len(a_frames) == 2 and a_frames[0][6] and not a_frames[1][6], f"{name}: frames {a_frames}"
                assert a_frames[1][0] >= a_end + 1 + GRANT_LEAD, f"{name}: A sent again in cycle {a_frames[1][0] - first}"
                seqs = [entry[2].seq for entry in log.messages[a.serial]]
                assert seqs[0] == seqs[1], f"{name}: A sent again with seq {seqs[1]:#010x}, first {seqs[0]:#010x}"
                assert log.messages[b.serial][0][2].seq == (seqs[0] + length) & MASK32
            else:
                assert len(a_frames) == 1 and a_frames[0][6] == (kind == "cancel"), f"{name}: frames {a_frames}"
                assert b_first >= a_end + 1 + GRANT_LEAD, f"{name}: B started in cycle {b_first - first}, A ended in {a_end - first}"
                a_seq = log.messages[a.serial][0][2].seq
                expected = a_seq if kind == "cancel" else (a_seq + length) & MASK32
                assert log.messages[b.serial][0][2].seq == expected, f"{name}: B carries the wrong sequence number"
    # The specification does not time the release after a speculative end, so the idle cycles are reported.
    env.log.info("meets: idle cycles after a speculative frame's end: %s", waits)
    env.results["targets"] = [f"idle cycles after a speculative frame's end: {min(waits.values())} to {max(waits.values())}"]
    await env.check_registers()
    env.finish()


async def speculative_then_ordinary(env, length, kind):
    """A speculative message A granted before its verdict, then an ordinary 64-byte message B right behind it.

    kind is "pass" or "cancel" at VERDICT_LATENCY, or "late pass" in the cycle A's last beat is first valid.
    """
    model = env.model
    latency = model.verdict_latency
    fb = beats(HEADER_BYTES + length)
    start = max(4, beats(length), latency + 2 - fb)
    delay = start + fb - 1 if kind == "late pass" else latency
    env.verdicts.policy = lambda index: (kind != "cancel", delay)
    first = env.cycle + 20
    placed = [
        (env.message_frame(0, env.random_payload(length), spec=True), first),
        (env.message_frame(0, env.random_payload(64)), first + beats(length)),
    ]
    await send_messages_at(env, placed)
    a, b = model.messages[-2:]
    await env.quiesce()
    a_frames = message_frames(env, a)
    (b_first, *_), = message_frames(env, b)
    env.log.info(
        "meets %d-byte A, %s: A frames %s, B from %d", length, kind, [(f[0] - first, f[2] - first, f[6]) for f in a_frames], b_first - first
    )
    assert a_frames[0][0] == first + start, f"{length}-byte A, {kind}: frame started in cycle {a_frames[0][0] - first}"
    return first, a, b, a_frames, b_first


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def frame_end_meets_ack(dut):
    """A peer ACK of an earlier message placed around a frame's good end: both take effect."""
    env = Env(dut, seed=65)
    await env.start(connections=1)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    for offset in range(-10, 5):
        env.send_message(0, env.random_payload(64))
        await env.wait_for(lambda: seq_diff(conn.snd_nxt, conn.snd_una) == 64)
        await ClockCycles(dut.i_clk, 4)
        una = conn.snd_una
        first = env.cycle + 30
        # On an idle engine a 64-byte message's frame runs from cycle 4 to 11 after its first beat.
        end = first + 11
        ack = cocotb.start_soon(receive_at(env, peer_ack(peer, p0, (una + 64) & MASK32, p0.window), end + offset - 3))
        await env.send_at(env.message_frame(0, env.random_payload(64)), first)
        m = model.messages[-1]
        await ack
        await ClockCycles(dut.i_clk, 100)
        (frame_first, _, frame_end, *_), = message_frames(env, m)
        assert frame_end == end, f"offset {offset}: frame ended in cycle {frame_end - first}"
        assert conn.snd_una == (una + 64) & MASK32 and conn.snd_nxt == (una + 128) & MASK32
        await read_state(env, 0)
        await release(env)
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def frame_end_meets_pending_set(dut):
    """Peer data placed around the good end of a frame that would clear the pending ACK: the set wins."""
    env = Env(dut, seed=70)
    await env.start(connections=1)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (10, 10)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    env.acks.bound = answer_bound(env)
    log = SegmentLog(env)

    async def answered(name, since, before, offset):
        """The segment was taken and the last good frame since cycle since carries the new rcv_nxt."""
        await env.quiesce()
        after = conn.rcv_nxt
        assert after == (before + 20) & MASK32, f"{name}, offset {offset}: rcv_nxt did not take the segment"
        answers = [(end, segment.ack) for _, end, segment in log.acks if end > since]
        answers += [(entry[1], entry[2].ack) for entries in log.messages.values() for entry in entries if entry[1] > since and not entry[3]]
        answers.sort()
        assert answers and answers[-1][1] == after, f"{name}, offset {offset}: last answer {answers[-1:]} leaves {after:#010x} unacknowledged"
        return "older" if answers[0][1] != after else "newer"

    # A message frame, which ends 11 cycles after its first beat on an idle engine. Every segment of the sweep
    # comes after the grant, so the frame carries the older rcv_nxt and must leave the pending ACK set.
    segment_beats = beats(HEADER_BYTES + 20)
    outcomes = {}
    for offset in range(-12, 5):
        first = env.cycle + 30
        before = conn.rcv_nxt
        segment = cocotb.start_soon(receive_at(env, peer.data_segment(p0, 20), first + 11 + offset - segment_beats + 1))
        await send_messages_at(env, [(env.message_frame(0, env.random_payload(64)), first)])
        await segment
        outcomes[offset] = await answered("message frame", first, before, offset)
    env.log.info("meets: first answer after a message frame, by segment offset from its end: %s", outcomes)

    # A pure ACK, whose end is measured once from the segment that sets the pending ACK
    start = env.cycle
    last = await receive_at(env, peer.data_segment(p0, 20), env.cycle + 10)
    await env.quiesce()
    (_, ack_end, _), = [a for a in log.acks if a[1] > start]
    lag = ack_end - last
    # The second segment follows the first on the same input, two idle cycles apart at the least, so it cannot
    # reach the pure ACK's grant.
    outcomes = {}
    for offset in range(segment_beats - lag + 2, 5):
        before = conn.rcv_nxt
        last = await receive_at(env, peer.data_segment(p0, 20), env.cycle + 30)
        await receive_at(env, peer.data_segment(p0, 20), last + lag + offset - segment_beats + 1)
        outcomes[offset] = await answered("pure ACK", last, (before + 20) & MASK32, offset)
    env.log.info("meets: first answer after a pure ACK %d cycles after its segment, by offset from its end: %s", lag, outcomes)
    assert 0 in outcomes, "no segment ended in the cycle of the pure ACK's end"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def open_meets_first_beat(dut):
    """A first beat in the cycles around OPEN's BVALID: checked against the state before the OPEN takes effect."""
    env = Env(dut, seed=66)
    model = env.model
    firsts = []
    env.subscribers.append(lambda kind, item, cycle: firsts.append(cycle) if kind in ("first_beat", "first_beat_drop") else None)
    wanted = set(range(-3, 4))
    seen = {}
    rounds = 0
    while wanted - set(seen) and rounds < 6:
        rounds += 1
        await env.start(connections=0)
        env.start_peer()
        # Cycles from issuing a register write to its BVALID, so the first beat can be placed against it
        issue = env.cycle + 4
        await env.drive_at(issue)
        await env.write_ok(Reg.IRQ_ENABLE, 0xF)
        lead = env.write_log[-1][0] - issue
        for c in range(env.connections):
            missing = sorted(wanted - set(seen)) or sorted(wanted)
            distance = missing[c % len(missing)]
            await env.setup(c)
            before = list(model.counters)
            first = env.cycle + 20
            message = cocotb.start_soon(env.send_at(env.message_frame(c, env.random_payload(16)), first))
            await env.drive_at(first - distance - lead)
            resp = await env.write(Reg.COMMAND, command(Opcode.OPEN, c))
            await message
            assert resp == Resp.OKAY
            actual = firsts[-1] - env.write_log[-1][0]
            await env.quiesce()
            # The model's counters are replaced at every reset, so they are looked up afresh.
            counters = model.counters
            dropped = counters[Counter.MSG_DROP_CONN] - before[Counter.MSG_DROP_CONN]
            accepted = counters[Counter.MSG_ACCEPTED] - before[Counter.MSG_ACCEPTED]
            sent = counters[Counter.TX_MESSAGE_FRAMES] - before[Counter.TX_MESSAGE_FRAMES]
            outcome = (dropped, accepted, sent)
            seen.setdefault(actual, outcome)
            # The OPEN takes effect in its BVALID cycle and is seen by the first-beat checks from the next one.
            expected = (1, 0, 0) if actual <= 0 else (0, 1, 1)
            assert outcome == expected, (
                f"first beat {actual} cycles after OPEN's BVALID: dropped, accepted, sent {outcome}, expected {expected}"
            )
        await env.check_registers()
        env.finish()
    env.log.info("meets: outcome by first beat minus BVALID cycle: %s", dict(sorted(seen.items())))
    assert wanted <= set(seen), f"first beats at {sorted(wanted - set(seen))} cycles from BVALID were not placed"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def open_of_established_connection(dut):
    """OPEN of a connection that is not closed, with its messages in flight: SLVERR and nothing changes."""
    env = Env(dut, seed=67)
    rng = random.Random(67)
    await env.start(connections=2)
    env.start_peer()
    env.peer.ack_delay = (100, 300)
    model = env.model
    for round_ in range(6):
        for _ in range(8):
            env.send_message(round_ % 2, env.random_payload(rng.choice([16, 64, 256])))
        await ClockCycles(dut.i_clk, 10 + 13 * round_)
        state_before, _ = await env.read(conn_address(round_ % 2, ConnReg.STATE))
        resp = await env.write(Reg.COMMAND, command(Opcode.OPEN, round_ % 2))
        assert resp == Resp.SLVERR, f"OPEN of established connection {round_ % 2} answered {resp}"
        state_after, _ = await env.read(conn_address(round_ % 2, ConnReg.STATE))
        assert state_after & 0x37 == state_before & 0x37 == model.conns[round_ % 2].state_word() & 0x37
        await env.quiesce()
        await env.check_registers()
    assert model.counters[Counter.MSG_ACCEPTED] == 48 and model.counters[Counter.TX_MESSAGE_FRAMES] == 48
    env.finish()


async def drive_verdict(env, cycle, passed):
    """Offer one verdict from the given cycle until it is transferred; returns the transfer cycle."""
    dut = env.dut
    model = env.model
    taken = model.verdicts_in
    await env.drive_at(cycle)
    dut.i_verdict_valid.value = 1
    dut.i_verdict_pass.value = int(passed)
    await env.wait_for(lambda: model.verdicts_in > taken)
    transfer = model.verdict_log[taken][0]
    await RisingEdge(dut.i_clk)
    dut.i_verdict_valid.value = 0
    return transfer


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def first_beat_meets_verdict(dut):
    """A verdict offered in the cycle of its message's first beat is transferred in the next cycle."""
    env = Env(dut, seed=68)
    await env.start(connections=2, verdict_latency=12)
    env.start_peer()
    model = env.model
    counters = model.counters
    env.verdicts.hold = True

    # Alone: o_verdict_ready is low in the first-beat cycle, so the verdict goes one cycle later.
    for length, passed in ((64, True), (16, False), (256, True), (1, False)):
        first = env.cycle + 20
        verdict = cocotb.start_soon(drive_verdict(env, first, passed))
        await env.send_at(env.message_frame(0, env.random_payload(length), spec=True), first)
        m = model.messages[-1]
        transfer = await verdict
        await env.quiesce()
        assert transfer == first + 1, f"{length} bytes: verdict transferred {transfer - first} cycles after the first beat"
        frames = message_frames(env, m)
        assert m.verdict is passed and (len(frames) == 1 and not frames[0][6]) == passed, f"{length} bytes: frames {frames}"

    # Behind a speculative message still waiting: the verdict offered in the first-beat cycle is the earlier one's.
    for earlier_pass in (False, True):
        cancelled = counters[Counter.MSG_CANCELLED]
        env.send_message(1, env.random_payload(64), spec=True)
        await env.wait_for(lambda: int(dut.o_verdict_ready.value) == 1)
        earlier = model.spec_entries[-1]
        first = env.cycle + 10
        verdict = cocotb.start_soon(drive_verdict(env, first, earlier_pass))
        await env.send_at(env.message_frame(0, env.random_payload(64), spec=True), first)
        later = model.spec_entries[-1]
        transfer = await verdict
        assert transfer == first and earlier.verdict is earlier_pass and later.verdict is None
        transfer = await drive_verdict(env, env.cycle + 2, not earlier_pass)
        await env.quiesce()
        assert later.verdict is (not earlier_pass)
        sent = [bool(message_frames(env, x)) and not message_frames(env, x)[-1][6] for x in (earlier, later)]
        assert sent == [earlier_pass, not earlier_pass], f"good frames of the earlier and later message: {sent}"
        assert counters[Counter.MSG_CANCELLED] == cancelled + 1
    env.verdicts.hold = False
    await env.check_registers()
    env.finish()
