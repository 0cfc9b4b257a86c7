import random

import cocotb
from cocotb.triggers import ClockCycles

from model.engine import GRANT_LEAD, RELEASE_LAG, RX_LAG
from model.packets import HEADER_BYTES, MASK32, beats, seq_diff
from model.registers import Counter
from tb.env import Env, budget_ns
from tb.traffic import messages

BUDGET_CYCLES = 200000
LONGEST_MESSAGE_FRAME = 20
LONGEST_HOST_FRAME = 95


def worst_wait(connections):
    """Cycles an eligible connection frame waits at most with the MAC ready, from the scheduling rules."""
    return LONGEST_HOST_FRAME + LONGEST_MESSAGE_FRAME * connections + LONGEST_HOST_FRAME * connections + 3


def answer_bound(env):
    """Cycles from a segment that must be answered to the end of the good frame that carries the answer.

    The pending ACK may wait for an unresolved speculative frame of its connection, then for every other
    connection and host frame, and for one frame of its own connection on the wire.
    """
    latency = env.model.verdict_latency
    return RX_LAG + (latency + 2 + LONGEST_MESSAGE_FRAME) + worst_wait(env.connections) + LONGEST_MESSAGE_FRAME


def frame_gaps(env, since):
    """Idle cycles between consecutive frames on the MAC stream after cycle since."""
    frames = [f for f in env.frame_log if f[0] >= since]
    return [b[0] - a[2] - 1 for a, b in zip(frames, frames[1:])]


def surely_eligible(env, m, frame_index, cycle):
    """True when message m, sent by the frame at frame_index, could have had its first beat in cycle.

    The grant comes at the latest GRANT_LEAD cycles before the first beat, so every condition must hold by
    then. Where the rules leave room, the message is taken as not eligible: the frame before it on its
    connection may hold it for RELEASE_LAG cycles after its end (speculative) or its message's last beat, and
    its own last beat must have arrived.
    """
    model = env.model
    grant = cycle - GRANT_LEAD
    fb = beats(HEADER_BYTES + m.length)
    start = m.first_cycle + max(4, m.beats)
    if m.spec and not (m.verdict is True and m.verdict_cycle + 1 <= grant):
        start = m.first_cycle + max(4, m.beats, model.verdict_latency + 2 - fb)
    if start > cycle or m.last_cycle is None or m.last_cycle + 1 > grant:
        return False
    by_serial = {x.serial: x for x in model.messages}
    for first, _, end, kind, conn, serial, abort in reversed(env.frame_log[:frame_index]):
        if kind != "message" or conn != m.conn:
            continue
        previous = by_serial[serial]
        if previous is m:
            return False
        # The frame ahead blocks until its end, or its message's end, has been applied to the sequence fields,
        # which the specification does not time, so the model's release tolerance is allowed for it.
        resolved = end if previous.spec or abort or previous.last_cycle is None else previous.last_cycle
        if resolved + 1 + RELEASE_LAG > grant:
            return False
        break
    conn = model.conns[m.conn]
    edges = conn.edge_history.between(m.first_cycle - RX_LAG, cycle)
    return all(((m.seq + m.length - una) & MASK32) <= wnd for una, wnd in edges)


def idle_with_work(env, since):
    """Idle cycles between frames after cycle since in which a later message frame was surely eligible."""
    by_serial = {m.serial: m for m in env.model.messages}
    log = env.frame_log
    cases = []
    for index in range(1, len(log)):
        before, after = log[index - 1], log[index]
        if before[0] < since or after[0] - before[2] <= 1:
            continue
        for later in range(index, len(log)):
            if log[later][3] == "message":
                m = by_serial[log[later][5]]
                if m.seq is not None and surely_eligible(env, m, later, after[0] - 1):
                    cases.append((before[2], after[0], m.describe()))
                break
    return cases


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def e1_back_to_back_one_connection(dut):
    """Back-to-back messages on one connection with the MAC ready every cycle; the peer checks every sequence number."""
    env = Env(dut, seed=41)
    rng = random.Random(41)
    await env.start(connections=1)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (0, 4)
    start = env.cycle
    for _ in range(150):
        env.send_paced(0, env.random_payload(64))
    while env.pacer.pending():
        await ClockCycles(dut.i_clk, 1)
    await env.msg_src.wait()
    await env.quiesce()
    gaps = frame_gaps(env, start)
    idle = idle_with_work(env, start)
    env.log.info("review E1: %d frames, idle cycles between them: max %d, %d gaps with work eligible",
                 len(gaps) + 1, max(gaps), len(idle))
    assert not idle, f"idle cycles between frames while a message was eligible (end, next start, message): {idle[:4]}"

    # The same with peer data, so pure ACKs and piggybacked ACKs fall between the grants
    start = env.cycle
    peer.sending = True
    peer.data_rate = 0.05
    peer.sizes = (1, 200)
    await messages(env, rng, 300, connections=[0], spec_share=0.0, gap=(0, 0))
    env.verdicts.policy = lambda index: (True, env.model.verdict_latency)
    await messages(env, rng, 100, connections=[0], spec_share=1.0, gap=(0, 0))
    peer.sending = False
    await env.quiesce()
    gaps = frame_gaps(env, start)
    idle = idle_with_work(env, start)
    env.log.info("review E1 with peer data: %d frames, %d idle cycles between them, %d gaps with work eligible",
                 len(gaps) + 1, sum(gaps), len(idle))
    assert not idle, f"idle cycles between frames while a message was eligible (end, next start, message): {idle[:4]}"
    await env.check_registers()
    counters = env.model.counters
    assert counters[Counter.TX_MESSAGE_FRAMES] == 550 and counters[Counter.TX_ABORTED_FRAMES] == 0
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def e2_cancelled_frames_with_peer_data(dut):
    """Cancelled speculative frames interleaved with peer data: every peer byte acknowledged within the bound."""
    env = Env(dut, seed=42)
    rng = random.Random(42)
    await env.start()
    latency = env.model.verdict_latency
    bound = answer_bound(env)
    env.acks.bound = bound
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (0, 10)
    p0 = peer.conns[0]
    # Cancel lands after the grant, so each frame goes out and ends with the abort mark.
    env.verdicts.policy = lambda index: (index % 5 == 4, latency - rng.randint(0, 3))
    for round_ in range(120):
        env.receive(peer.data_segment(p0, rng.randint(1, 300)))
        await ClockCycles(dut.i_clk, rng.randint(0, 6))
        env.send_message(0, env.random_payload(rng.choice([16, 64, 100])), spec=True)
        if rng.random() < 0.5:
            await ClockCycles(dut.i_clk, rng.randint(2, 12))
            env.receive(peer.data_segment(p0, rng.randint(1, 100)))
        if rng.random() < 0.3:
            c = rng.randrange(1, env.connections)
            env.send_message(c, env.random_payload(64))
        await ClockCycles(dut.i_clk, rng.randint(5, 40))
    await env.quiesce()
    await env.check_registers()
    delays = env.acks.delays
    env.log.info("review E2: %d segments answered, max delay %d cycles (bound %d)", len(delays), max(delays), bound)
    env.results["targets"] = [f"review E2 ack delay: {max(delays)} cycles (bound {bound})"]
    assert env.model.counters[Counter.MSG_CANCELLED] >= 80, "too few cancelled frames"
    assert env.model.counters[Counter.TX_ABORTED_FRAMES] >= 40, "too few aborted frames on the wire"
    env.finish()


class AnswerLog:
    """Segments that must each be answered, and the good frames that answer them, per connection."""

    def __init__(self, env):
        self.env = env
        self.segments = []  # (connection, last beat, rcv_nxt, kind)
        self.answers = {}  # connection: [(end, ack)]
        env.subscribers.append(self.event)

    def event(self, kind, item, cycle):
        model = self.env.model
        if kind == "rx_segment":
            c, segment, good, delivered = item
            rcv_nxt = model.conns[c].rcv_nxt
            if not good or delivered:
                return
            size = segment.payload_length
            if size and seq_diff((segment.seq + size) & MASK32, rcv_nxt) <= 0:
                self.segments.append((c, cycle, rcv_nxt, "old"))
            elif not size and seq_diff(segment.seq, rcv_nxt) == -1:
                self.segments.append((c, cycle, rcv_nxt, "keepalive"))
        elif kind == "tx_ack":
            c, segment = item
            self.answers.setdefault(c, []).append((cycle, segment.ack))
        elif kind == "tx_message" and not item[2]:
            m, segment = item[0], item[1]
            self.answers.setdefault(m.conn, []).append((cycle, segment.ack))

    def delays(self):
        """(segment, cycles to the end of its answer or None) for every logged segment."""
        result = []
        for c, cycle, rcv_nxt, kind in self.segments:
            ends = [end for end, ack in self.answers.get(c, []) if end > cycle and seq_diff(ack, rcv_nxt) >= 0]
            result.append(((c, cycle, kind), min(ends) - cycle if ends else None))
        return result


async def old_segment_case(env, c, frame, name, bound, answered=True):
    """One segment to an idle connection: a single pure ACK with rcv_nxt must follow, or nothing."""
    model = env.model
    dut = env.dut
    acks = []

    def watch(kind, item, cycle):
        if kind == "tx_ack":
            acks.append((item[0], item[1], cycle))

    before = len(env.frame_log)
    env.subscribers.append(watch)
    env.receive(frame)
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 2)
    last = env.rx_log[-1][1]
    await ClockCycles(dut.i_clk, bound + 40)
    env.subscribers.remove(watch)
    frames = env.frame_log[before:]
    conn = model.conns[c]
    env.log.info("review E3 %s: %s", name, [(f[3], f[4], f[0] - last, f[2] - last) for f in frames])
    if not answered:
        assert not frames, f"E3 {name}: {len(frames)} frames answer a segment that needs no ACK"
        return None
    assert len(frames) == 1 and len(acks) == 1, f"E3 {name}: {len(frames)} frames, {len(acks)} pure ACKs, expected one"
    first, _, end, kind, conn_index, _, abort = frames[0]
    _, segment, _ = acks[0]
    assert conn_index == c and not abort and first > last, f"E3 {name}: frame {frames[0]} after the segment in cycle {last}"
    assert segment.ack == conn.rcv_nxt and segment.seq == conn.snd_gnt, (
        f"E3 {name}: ACK carries seq {segment.seq:#010x} ack {segment.ack:#010x}, "
        f"model snd_gnt {conn.snd_gnt:#010x} rcv_nxt {conn.rcv_nxt:#010x}"
    )
    assert end - last <= bound, f"E3 {name}: answered after {end - last} cycles, bound {bound}"
    return end - last


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def e3_old_segments_answered(dut):
    """The peer loses the engine's ACKs and retransmits old bytes: every old segment and keepalive is answered."""
    env = Env(dut, seed=45)
    rng = random.Random(45)
    connections = min(env.connections, 4)
    await env.start(connections=0)
    # The peer's stream of connection 0 crosses the sequence wrap.
    await env.open(0, rcv_start=(1 << 32) - 700)
    for c in range(1, connections):
        await env.open(c)
    env.start_peer()
    peer = env.peer
    model = env.model
    bound = answer_bound(env)
    env.acks.bound = bound
    answers = AnswerLog(env)

    # Directed cases on an idle engine, the peer's retransmission timer held off
    peer.ack_loss = 1.0
    peer.retransmit_timeout = 1 << 30
    p0 = peer.conns[0]
    for _ in range(3):
        env.receive(peer.data_segment(p0, 300))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, bound)
    rcv_nxt = model.conns[0].rcv_nxt
    assert rcv_nxt == p0.snd_nxt and p0.acks_lost >= 1, "the peer's data was not delivered and acknowledged"
    cases = [
        ("the last segment again", peer.resend_segment(p0, (rcv_nxt - 300) & MASK32, 300), True),
        ("old bytes across the wrap", peer.resend_segment(p0, (p0.peer_start + 600) & MASK32, 200), True),
        ("the first byte again", peer.resend_segment(p0, p0.peer_start, 1), True),
        ("one byte at rcv_nxt - 1", peer.resend_segment(p0, (rcv_nxt - 1) & MASK32, 1), True),
        ("keepalive at rcv_nxt - 1", peer.keepalive(p0), True),
        ("largest segment ending at rcv_nxt", peer.segment(p0, (rcv_nxt - 1460) & MASK32, bytes(1460)), True),
        ("a window behind", peer.segment(p0, (rcv_nxt - 40000) & MASK32, bytes(100)), True),
        ("ACK at rcv_nxt", peer.ack_segment(p0), False),
    ]
    for c in range(1, connections):
        cases.append((f"keepalive at rcv_nxt - 1 on connection {c}", peer.keepalive(peer.conns[c]), True))
    delays = []
    for name, frame, answered in cases:
        c = next(index for index, conn in peer.conns.items() if frame[26:30] == conn.ip.to_bytes(4, "big"))
        delay = await old_segment_case(env, c, frame, name, bound, answered)
        if delay is not None:
            delays.append(delay)
    assert model.conns[0].rcv_nxt == rcv_nxt, "an old segment moved rcv_nxt"
    assert model.counters[Counter.RX_OLD] == 6
    await env.check_registers()

    # Two old segments back to back: the second arrives while the answer to the first is on its way.
    answered_before = len(env.acks.delays)
    for _ in range(2):
        env.receive(peer.resend_segment(p0, (rcv_nxt - 100) & MASK32, 100))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, bound + 40)
    assert len(env.acks.delays) >= answered_before + 2, "back-to-back old segments were not both answered"

    # Mixed traffic with most ACKs lost, so the peer keeps retransmitting bytes the engine already has
    peer.retransmit_timeout = 150
    peer.ack_loss = 0.7
    peer.sending = True
    peer.data_rate = 0.03
    peer.sizes = (1, 400)
    peer.impair = dict(keepalive=0.15, old=0.1)
    await messages(env, rng, 300, connections=list(range(connections)), spec_share=0.3, gap=(0, 40))
    peer.sending = False
    peer.ack_loss = 0.0
    await env.quiesce()
    await env.check_registers()

    results = answers.delays()
    missing = [case for case, delay in results if delay is None]
    late = [(case, delay) for case, delay in results if delay is not None and delay > bound]
    counts = {kind: sum(case[2] == kind for case, _ in results) for kind in ("old", "keepalive")}
    worst = max(delay for _, delay in results if delay is not None)
    lost = sum(conn.acks_lost for conn in peer.conns.values())
    env.log.info("review E3: %s answered, worst %d cycles (bound %d), %d engine ACKs lost at the peer", counts, worst, bound, lost)
    env.results["targets"] = [f"review E3 answer delay: {worst} cycles (bound {bound})"]
    assert not missing, f"old segments or keepalives never answered (connection, cycle, kind): {missing[:4]}"
    assert not late, f"old segments or keepalives answered late: {late[:4]}"
    assert counts["old"] >= 40 and counts["keepalive"] >= 15, f"too few old segments or keepalives: {counts}"
    env.finish()


async def deadline_case(env, length, verdict_delay, passed, stall, name):
    """One speculative message on an idle engine; returns the frames it produced."""
    model = env.model
    latency = model.verdict_latency
    fb = beats(HEADER_BYTES + length)
    env.verdicts.policy = lambda index: (passed, verdict_delay)
    env.stall = stall
    before = len(env.frame_log)
    env.send_message(0, env.random_payload(length), spec=True)
    await env.quiesce()
    frames = [f for f in env.frame_log[before:] if f[3] == "message"]
    first = model.spec_first_cycles[-1]
    late, _ = await env.read(0x100 + 4 * Counter.LATE_VERDICT)
    if late != model.counters[Counter.LATE_VERDICT]:
        model.error(f"E5 {name}, length {length}: LATE_VERDICT reads {late}, model {model.counters[Counter.LATE_VERDICT]}")
    expected_start = first + max(4, beats(length), latency + 2 - fb)
    if not frames:
        # A cancel known before the grant, which is at the latest three cycles before the first beat, leaves no frame.
        env.log.info("review E5 %s: length %d, verdict in cycle %d, no frame", name, length, verdict_delay)
        assert not passed and verdict_delay + 1 <= expected_start - first - 3, f"{name}: no frame"
        return [(None, None, None, None, None, None, True)]
    start, last_offer, end, _, _, _, abort = frames[0]
    env.log.info(
        "review E5 %s: length %d, verdict in cycle %d, frame %d to %d (last beat first valid %d), abort %d, %d frames",
        name, length, verdict_delay, start - first, end - first, last_offer - first, abort, len(frames),
    )
    assert start == expected_start, f"{name}: speculative frame started in cycle {start - first}, not {expected_start - first}"
    return frames


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def e5_verdict_at_the_deadline(dut):
    """Verdicts exactly at VERDICT_LATENCY and one cycle late, with and without MAC stalls on the last beat."""
    stall_state = {"from": None, "cycles": 0}

    def mac_ready(cycle):
        start = stall_state["from"]
        return start is None or not start <= cycle < start + stall_state["cycles"]

    env = Env(dut, seed=43, mac_ready=mac_ready)
    await env.start(connections=1)
    env.start_peer()

    def arm(cycle):
        # Stall from the cycle the last beat is first offered, known once the first beat is valid.
        watch = env.monitor.mac_tx
        if watch.data is not None and watch.first == cycle and env.stall:
            length = env.last_length
            stall_state["from"] = cycle + beats(HEADER_BYTES + length) - 1
            stall_state["cycles"] = env.stall

    env.cycle_hooks.append(arm)
    for latency in (12, 20, 5):
        await env.write_ok(0x020, latency)
        for length in (64, 16, 256, 100):
            env.last_length = length
            for stall in (0, 3):
                frames = await deadline_case(env, length, latency, True, stall, f"pass at the deadline, stall {stall}")
                assert len(frames) == 1 and not frames[0][6], "a verdict at the deadline did not end the frame good"
                frames = await deadline_case(env, length, latency + 1, True, stall, f"pass one cycle late, stall {stall}")
                if frames[0][1] - model_first(env) >= latency + 2:
                    # The message was long enough for its last beat to come after the late verdict.
                    assert not frames[0][6]
                else:
                    assert frames[0][6] and len(frames) == 2 and not frames[1][6], "a late pass was not aborted and resent"
                frames = await deadline_case(env, length, latency, False, stall, f"cancel at the deadline, stall {stall}")
                assert len(frames) == 1 and frames[0][6], "a cancel at the deadline did not abort the frame"
                frames = await deadline_case(env, length, latency + 1, False, stall, f"cancel one cycle late, stall {stall}")
                assert len(frames) == 1 and frames[0][6]
            # A pass that arrives while the MAC stalls the last beat comes after the mark was decided.
            env.stall = 4
            first_offer = latency + 1
            delay = max(latency + 1, first_offer + 1)
            late = env.model.counters[Counter.LATE_VERDICT]
            frames = await deadline_case(env, length, delay, True, 4, "pass during the stall")
            check_stalled_pass(env, frames, length, delay, late)
    await env.check_registers()
    env.log.info("review E5: late verdicts %d", env.model.counters[Counter.LATE_VERDICT])
    env.finish()


def model_first(env):
    return env.model.spec_first_cycles[-1]


def check_stalled_pass(env, frames, length, delay, late_before):
    """The mark of a frame whose pass may come while its last beat is stalled, against the model's message."""
    model = env.model
    m = model.spec_entries[-1]
    first = model.spec_first_cycles[-1]
    fb = beats(HEADER_BYTES + length)
    start, last_offer, end, _, _, _, abort = frames[0]
    assert last_offer == start + fb - 1, f"pass during the stall: last beat first valid in cycle {last_offer - first}"
    assert m.verdict is True and m.verdict_cycle == first + delay, "pass during the stall: the verdict went elsewhere"
    expected = not (m.verdict_known(last_offer) and m.verdict)
    assert abort == expected, (
        f"pass during the stall, length {length}: abort mark {int(abort)}, expected {int(expected)} "
        f"(last beat first valid in cycle {last_offer - first}, verdict known in cycle {delay + 1})"
    )
    if expected:
        # The late pass sends the message again as an ordinary one.
        assert len(frames) == 2 and not frames[1][6], "a pass after a late abort was not sent again"
        assert model.counters[Counter.LATE_VERDICT] == late_before + 1
    else:
        assert len(frames) == 1 and model.counters[Counter.LATE_VERDICT] == late_before


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def verdict_binding(dut):
    """Verdicts of dropped speculative messages are consumed, so later ones bind to the right message."""
    env = Env(dut, seed=44)
    await env.start(connections=min(env.connections, 4) - 1)
    env.start_peer()
    closed = min(env.connections, 4) - 1
    # Each dropped message gets the verdict that would wrongly pass or cancel the next message if it were skipped.
    plan = []

    def policy(index):
        return plan[index], 14

    env.verdicts.policy = policy
    rng = random.Random(44)
    for round_ in range(12):
        kind = round_ % 4
        drop_pass = rng.random() < 0.5
        plan.append(drop_pass)
        if kind == 0:
            await env.msg_src.send(env.message_frame(0, b"", spec=True, length=0, beats_sent=1))
        elif kind == 1:
            await env.msg_src.send(env.message_frame(closed, env.random_payload(64), spec=True))
        elif kind == 2:
            await env.msg_src.send(env.message_frame(1, env.random_payload(64), spec=True, length=100))
        else:
            await env.send_at(env.message_frame(2 % closed, env.random_payload(64), spec=True), env.cycle + 4, gaps={2: 1})
        plan.append(not drop_pass)
        env.send_message(round_ % closed, env.random_payload(64), spec=True)
        await env.quiesce()
    counters = env.model.counters
    await env.check_registers()
    passes = plan[1::2].count(True)
    assert counters[Counter.VERDICT_PASS] + counters[Counter.VERDICT_CANCEL] == len(plan)
    assert counters[Counter.MSG_CANCELLED] == len(plan) // 2 - passes
    env.finish()
