import cocotb
from cocotb.triggers import ClockCycles

from model.packets import MASK32, beats, seq_diff
from model.registers import TICK_CYCLES, ConnReg, Counter, Irq, Opcode, Reg, State, command, conn_address
from tb.env import Env, budget_ns
from test_meets import HELD, advertise, peer_ack, receive_at, send_messages_at

BUDGET_CYCLES = 200000
HOST_BEATS = 95  # longest host frame
MESSAGE_BEATS = 20  # longest message frame
START_SLACK = 24  # cycles from a timer's expiry tick to the first beat of the frame it starts, on an idle MAC
TICK_SLACK = 8  # spread allowed between two expiries measured by the frames they start


# SETUP


async def start_engine(env, timeout, backoff_limit=6, retry_limit=8, verdict_latency=None):
    """Reset with every interrupt enabled, no connection open and the given timer settings."""
    await env.start(connections=0, irq_enable=0xFF, verdict_latency=verdict_latency)
    await env.write_ok(Reg.RETRANSMIT_TIMEOUT, timeout)
    await env.write_ok(Reg.RETRANSMIT_LIMITS, backoff_limit | retry_limit << 8)


async def open_connection(env, c, snd_start=None, **setup):
    """Open c with a random setup, or with its first sequence number at snd_start; returns the peer's end."""
    conf = await env.setup(c, **setup)
    peer_end = env.peer.conns[c]
    if snd_start is not None:
        snd_start &= MASK32
        await env.write_ok(conn_address(c, ConnReg.SND_START), snd_start)
        conf.snd_start = snd_start
        peer_end.rcv_nxt = peer_end.sent_high = snd_start
        peer_end.edge = (snd_start + (conf.window << conf.scale)) & MASK32
    await env.write_ok(Reg.COMMAND, command(Opcode.OPEN, c))
    return peer_end


async def reopen_after_close(env, c, **setup):
    """Check what the closed generation of c left at the peer and the app stream, then open c again."""
    old = env.peer.conns[c]
    accepted, expected = bytes(old.accepted), env.model.expected_stream(c)
    assert expected.startswith(accepted), (
        f"connection {c}: the peer accepted {len(accepted)} bytes that are not a prefix of the {len(expected)} bytes "
        "of messages that ended good"
    )
    delivered = bytes(env.app_bytes.pop(c, b""))
    assert bytes(old.stream).startswith(delivered), f"connection {c}: the app stream is not a prefix of the peer's stream"
    env.peer.retire(old)
    env.acks.waiting.pop(c, None)
    return await open_connection(env, c, **setup)


# OBSERVATION


def frames(env, peer_end, kinds=None, since=-1):
    """(first beat, end, kind, seq, length) of the good frames the peer saw on the wire, by their ends."""
    starts = {f[2]: f[0] for f in env.frame_log}
    return [
        (starts.get(end, end), end, kind, seq, size)
        for end, kind, seq, size in peer_end.log
        if end > since and (kinds is None or kind in kinds)
    ]


def seq_of(peer_end, payload):
    for seq, data in peer_end.wire.items():
        if data == payload:
            return seq
    raise AssertionError("message not seen on the wire")


def end_of(peer_end, payload):
    return (seq_of(peer_end, payload) + len(payload)) & MASK32


async def send_back_to_back(env, c, payloads, spec=False, lead=10):
    """Messages of c with their first beats back to back from lead cycles on."""
    first = env.cycle + lead
    placed = []
    for payload in payloads:
        placed.append((env.message_frame(c, payload, spec=spec), first))
        first += beats(len(payload))
    await send_messages_at(env, placed)


def tick_after(env, c, cycle, count=1):
    """The count-th tick of connection c after cycle: TIME[7:0] equals c, TIME being zero after reset."""
    base = env.model.release_cycle
    first = cycle + 1 + (c - (cycle + 1 - base)) % TICK_CYCLES
    return first + TICK_CYCLES * (count - 1)


def expiry_window(start, ticks):
    """First beats a timer started at the end of cycle start can put on the wire, as (earliest, latest)."""
    return start + TICK_CYCLES * (ticks - 1) + 1, start + TICK_CYCLES * ticks + START_SLACK


async def counters(env, *names):
    return {k: await env.read_counter(k) for k in names}


async def wait_or_fail(env, predicate, cycles, what):
    limit = env.cycle + cycles
    await env.wait_for(lambda: predicate() or env.cycle >= limit)
    assert predicate(), f"{what} within {cycles} cycles"


def record(env, line):
    env.log.info(line)
    env.results.setdefault("targets", []).append(line)


# FAST RETRANSMISSION


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def fast_retransmission(dut):
    """The first of five messages is lost: its resend follows the third duplicate ACK, once, long before the timer."""
    timeout = 4
    env = Env(dut, seed=131)
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    iss = p0.sent_high
    peer.engine_filter = lambda conn, kind, seq, payload: kind == "new" and seq == iss
    payloads = [env.random_payload(64) for _ in range(5)]
    answers = len(env.rx_log)
    await send_back_to_back(env, 0, payloads)
    await wait_or_fail(env, lambda: p0.retransmissions >= 1, 3 * TICK_CYCLES, "no retransmission")
    a_end = frames(env, p0, ("new",))[0][1]
    resent = frames(env, p0, ("resend",))
    dup_acks = env.rx_log[answers:]
    assert resent[0][3] == iss, f"the first resend carries seq {resent[0][3]:#010x}, not the lost message's {iss:#010x}"
    assert len(dup_acks) >= 3 and resent[0][0] > dup_acks[2][1], "the resend started before the third duplicate ACK"
    assert resent[0][0] < a_end + TICK_CYCLES * (timeout - 1), "the resend waited for the timer"

    # A fourth duplicate ACK starts nothing more, and the timer is still far off.
    await ClockCycles(dut.i_clk, 200)
    assert len(frames(env, p0, ("resend",))) == 1, "more than one fast retransmission"
    values = await counters(env, Counter.FAST_RETRANSMITS, Counter.DUP_ACKS, Counter.TIMEOUTS)
    assert values[Counter.FAST_RETRANSMITS] == 1 and values[Counter.DUP_ACKS] == 4, f"counters {values}"
    assert values[Counter.TIMEOUTS] == 0

    # The peer acknowledges the resent message; the four it rejected come back on the timer, in order.
    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce()
    resent = frames(env, p0, ("resend",))
    seqs = [seq_of(p0, x) for x in payloads]
    assert [r[3] for r in resent] == seqs, f"resends {[hex(r[3]) for r in resent]}, expected {[hex(s) for s in seqs]}"
    values = await counters(env, Counter.FAST_RETRANSMITS, Counter.TIMEOUTS, Counter.TX_RETRANSMIT_FRAMES)
    assert values == {Counter.FAST_RETRANSMITS: 1, Counter.TIMEOUTS: 1, Counter.TX_RETRANSMIT_FRAMES: 5}, f"counters {values}"
    await env.check_registers()
    env.finish()


# GO-BACK


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def go_back_with_new_messages(dut):
    """Three messages lost and a fourth ahead of them: the timer resends all four in order, then two new ones follow."""
    timeout = 2
    env = Env(dut, seed=132)
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    lost = [env.random_payload(n) for n in (64, 100, 200)]
    peer.engine_filter = lambda conn, kind, seq, payload: kind == "new" and payload in lost
    await send_back_to_back(env, 0, lost)
    await wait_or_fail(env, lambda: len(frames(env, p0, ("new",))) == 3, 200, "the three messages were not sent")
    a_end = frames(env, p0, ("new",))[0][1]

    # A fourth message goes out before the expiry and reaches the peer ahead of the lost ones.
    fourth = env.random_payload(48)
    await send_back_to_back(env, 0, [fourth])
    await wait_or_fail(env, lambda: p0.retransmissions >= 1, 3 * TICK_CYCLES, "no go-back")
    first_resend = frames(env, p0, ("resend",))[0]
    earliest, latest = expiry_window(a_end, timeout)
    assert earliest <= first_resend[0] <= latest, (
        f"go-back started in cycle {first_resend[0]}, outside {earliest} to {latest} for a timer started at {a_end}"
    )

    # Two more messages arrive while the go-back runs; they follow the four resends.
    later = [env.random_payload(n) for n in (64, 16)]
    await send_back_to_back(env, 0, later, lead=2)
    await wait_or_fail(env, lambda: all(x in p0.wire.values() for x in later), 400, "the new messages were not sent")
    state = await env.read_state(0)
    recover = await env.read_recover(0)
    assert state["go_back"] and state["retries"] == 1 and state["backoff"] == 1, f"STATE after the expiry {state}"
    assert recover == end_of(p0, fourth), f"RECOVER {recover:#010x}, expected {end_of(p0, fourth):#010x}"
    sequence = [(kind, seq) for _, _, kind, seq, _ in frames(env, p0, ("new", "resend"), since=first_resend[1] - 1)]
    expected = [("resend", seq_of(p0, x)) for x in lost + [fourth]] + [("new", seq_of(p0, x)) for x in later]
    assert sequence == expected, f"frames from the go-back on {sequence}, expected {expected}"

    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce()
    state = await env.read_state(0)
    assert not state["go_back"] and state["retries"] == 0 and state["backoff"] == 0, f"STATE after the ACK {state}"
    assert await env.read_counter(Counter.TIMEOUTS) == 1
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def backoff_to_failure(dut):
    """Every frame is lost: expiries come at the doubled timeout up to BACKOFF_LIMIT, and the connection fails."""
    timeout, backoff_limit, retry_limit = 2, 2, 3
    env = Env(dut, seed=133)
    await start_engine(env, timeout, backoff_limit, retry_limit)
    p0 = await open_connection(env, 0, window=200)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    peer.engine_filter = lambda conn, kind, seq, payload: bool(payload)
    env.verdicts.policy = lambda index: (True, 8000)

    # Two messages fill the window; a third and a speculative fourth wait behind them.
    sent = [env.random_payload(64), env.random_payload(100)]
    await send_back_to_back(env, 0, sent + [env.random_payload(64)])
    await send_back_to_back(env, 0, [env.random_payload(32)], spec=True)
    failed = {}
    env.cycle_hooks.append(lambda t: failed.setdefault("cycle", t) if int(dut.o_irq.value) else None)
    await wait_or_fail(env, lambda: "cycle" in failed, 30 * TICK_CYCLES, "the connection did not fail")
    a_end = frames(env, p0, ("new",))[0][1]

    # Each go-back resends the two messages sent; expiries are 1, 2 and 4 timeouts apart, capped at BACKOFF_LIMIT.
    resends = frames(env, p0, ("resend",))
    rounds = [resends[k][0] for k in range(0, len(resends), 2)]
    assert len(resends) == 2 * retry_limit, f"{len(resends)} resends, expected {2 * retry_limit}"
    earliest, latest = expiry_window(a_end, timeout)
    assert earliest <= rounds[0] <= latest, f"first go-back in cycle {rounds[0]}, outside {earliest} to {latest}"
    steps = [timeout << min(k, backoff_limit) for k in range(1, retry_limit + 1)]
    marks = rounds + [failed["cycle"]]
    for k, ticks in enumerate(steps):
        gap = marks[k + 1] - marks[k]
        # The failure shows on o_irq, which follows IRQ_STATUS by a cycle, so its gap is measured from a frame start.
        assert abs(gap - ticks * TICK_CYCLES) <= START_SLACK, f"expiry {k + 2} came {gap} cycles after expiry {k + 1}, not {ticks} ticks"
    record(env, f"recovery backoff: expiries {', '.join(str(b - a) for a, b in zip(marks, marks[1:]))} cycles apart")

    await ClockCycles(dut.i_clk, 20)
    state = await env.read_state(0)
    assert state["state"] == State.FAILED, f"STATE after the last expiry {state}"
    status, _ = await env.read(Reg.IRQ_STATUS)
    assert status >> Irq.FAILED & 1, f"IRQ_STATUS {status:#x}"
    values = await counters(env, Counter.MSG_ACCEPTED, Counter.MSG_DISCARDED_FAILED, Counter.MSG_ACKED)
    assert values[Counter.MSG_ACCEPTED] == 4 and values[Counter.MSG_DISCARDED_FAILED] == 4, f"counters {values}"
    ends = len(p0.log)
    await ClockCycles(dut.i_clk, 4 * TICK_CYCLES)
    assert len(p0.log) == ends, "a failed connection sent a good frame"

    # The verdict of the speculative message is still taken; then the connection opens again and works.
    await env.wait_for(lambda: env.model.verdicts_in == 1)
    peer.engine_filter = None
    peer.ack_delay = (0, 10)
    p0 = await reopen_after_close(env, 0)
    await send_back_to_back(env, 0, [env.random_payload(64), env.random_payload(200)])
    await env.quiesce()
    assert len(frames(env, p0, ("new",))) == 2 and not frames(env, p0, ("resend",))
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def expiry_meets_covering_ack(dut):
    """An ACK of all outstanding data placed from ten cycles before to four after the timer's expiry tick."""
    timeout = 2
    env = Env(dut, seed=134)
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    outcomes = {}
    for offset in range(-10, 5):
        # The frame ends well clear of a tick, so the expiry tick does not depend on when the timer starts.
        first = tick_after(env, 0, env.cycle + 20) + 60
        payload = env.random_payload(64)
        before = await counters(env, Counter.TIMEOUTS, Counter.TX_RETRANSMIT_FRAMES)
        await send_messages_at(env, [(env.message_frame(0, payload), first)])
        await wait_or_fail(env, lambda: payload in p0.wire.values(), 100, "message not sent")
        end = frames(env, p0, ("new",))[-1][1]
        expiry = tick_after(env, 0, end, timeout)
        ack = peer_ack(peer, p0, end_of(p0, payload), p0.window)
        p0.ack_due = None
        last = await receive_at(env, ack, expiry + offset - beats(len(ack)) + 1)
        assert last == expiry + offset
        await ClockCycles(dut.i_clk, 300)
        after = await counters(env, Counter.TIMEOUTS, Counter.TX_RETRANSMIT_FRAMES)
        state = await env.read_state(0)
        timer = await env.read_timer(0)
        expired = after[Counter.TIMEOUTS] - before[Counter.TIMEOUTS]
        resent = after[Counter.TX_RETRANSMIT_FRAMES] - before[Counter.TX_RETRANSMIT_FRAMES]
        outcomes[offset] = (expired, resent)
        assert expired in (0, 1) and resent <= expired, f"offset {offset}: {expired} expiries, {resent} resends"
        assert state["backoff"] == 0 and state["retries"] == 0 and not timer[1], f"offset {offset}: STATE {state}, TIMER {timer}"
        await env.quiesce()

    # The ACK is applied at most five cycles after its last beat and wins when it meets the expiry, so an ACK up
    # to five cycles ahead may still win and one in the tick or later never does.
    record(env, f"recovery expiry meets ACK: (expiries, resends) by ACK offset {outcomes}")
    expired = [offset for offset, (count, _) in outcomes.items() if count]
    assert expired, "no ACK came after the expiry"
    boundary = min(expired)
    assert expired == list(range(boundary, 5)), f"expiries at offsets {expired} are not one run up to the last"
    assert -4 <= boundary <= 0, f"ACKs up to offset {boundary - 1} won over the expiry, outside the five cycles allowed"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def duplicate_acks_during_go_back(dut):
    """Three duplicate ACKs while a go-back is in progress start no fast retransmission."""
    timeout = 2
    env = Env(dut, seed=135)
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    peer.engine_filter = lambda conn, kind, seq, payload: bool(payload)
    payloads = [env.random_payload(n) for n in (64, 64, 128)]
    iss = p0.sent_high
    await send_back_to_back(env, 0, payloads)
    await wait_or_fail(env, lambda: p0.retransmissions >= 3, 3 * TICK_CYCLES, "the go-back did not resend three messages")
    state = await env.read_state(0)
    assert state["go_back"], f"STATE during the go-back {state}"

    since = env.cycle
    before = await counters(env, Counter.DUP_ACKS, Counter.FAST_RETRANSMITS)
    for _ in range(3):
        await receive_at(env, advertise(peer, p0, p0.snd_nxt, b"", iss, p0.window), env.cycle + 4)
    await ClockCycles(dut.i_clk, 100)
    assert not frames(env, p0, ("resend",), since=since), "a frame was resent after the duplicate ACKs"
    after = await counters(env, Counter.DUP_ACKS, Counter.FAST_RETRANSMITS)
    state = await env.read_state(0)
    assert after[Counter.DUP_ACKS] == before[Counter.DUP_ACKS] + 3, f"DUP_ACKS {before} then {after}"
    assert after[Counter.FAST_RETRANSMITS] == before[Counter.FAST_RETRANSMITS] == 0, f"FAST_RETRANSMITS {after}"
    assert state["dup_acks"] == 3 and state["go_back"], f"STATE after the duplicate ACKs {state}"

    # The next expiry resends from snd_una again, and this time the frames arrive.
    peer.engine_filter = None
    peer.ack_delay = (0, 10)
    await env.quiesce()
    assert await env.read_counter(Counter.TIMEOUTS) == 2
    assert await env.read_counter(Counter.FAST_RETRANSMITS) == 0
    await env.check_registers()
    env.finish()


# WINDOW PROBES


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def zero_window_probes(dut):
    """A zero window with messages queued: probes at the backed-off timeout, and only a window update sends data."""
    timeout, backoff_limit = 2, 2
    env = Env(dut, seed=136)
    await start_engine(env, timeout, backoff_limit)
    p0 = await open_connection(env, 0, window=0x4000)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    first = env.random_payload(64)
    await send_back_to_back(env, 0, [first])
    await wait_or_fail(env, lambda: first in p0.wire.values(), 100, "the first message was not sent")
    una = end_of(p0, first)
    await receive_at(env, peer_ack(peer, p0, una, 0), env.cycle + 4)
    p0.ack_due = None

    # Two messages wait; the peer answers each probe with its window, still zero.
    queued = [env.random_payload(64), env.random_payload(64)]
    since = env.cycle
    await send_back_to_back(env, 0, queued)
    last_beat = env.cycle
    await ClockCycles(dut.i_clk, 20)
    waiting = await env.read_state(0)
    await wait_or_fail(env, lambda: p0.probes >= 4, 16 * TICK_CYCLES * timeout, "fewer than four probes")
    probes = [f[0] for f in frames(env, p0, ("probe",))]
    assert not frames(env, p0, ("new", "resend"), since=since), "data was sent into a zero window"
    earliest, latest = expiry_window(last_beat - beats(64), timeout)
    assert earliest <= probes[0] <= latest + 16, f"first probe in cycle {probes[0]}, outside {earliest} to {latest + 16}"
    gaps = [b - a for a, b in zip(probes, probes[1:])]
    steps = [timeout << min(k, backoff_limit) for k in range(1, 4)]
    for gap, ticks in zip(gaps, steps):
        assert abs(gap - ticks * TICK_CYCLES) <= TICK_SLACK, f"probes {gaps} cycles apart, expected {steps} ticks"
    record(env, f"recovery probes: {len(probes)} probes {gaps} cycles apart")
    probing = await env.read_state(0)
    assert await env.read_counter(Counter.TX_PROBE_FRAMES) == len(probes)

    # A window update without a new ACK reopens sending.
    update = await receive_at(env, advertise(peer, p0, p0.snd_nxt, b"", una, 0x4000), env.cycle + 4)
    await wait_or_fail(env, lambda: all(x in p0.wire.values() for x in queued), 200, "no data after the window update")
    sent = frames(env, p0, ("new",), since=update)
    assert len(sent) == 2 and sent[0][0] > update, f"frames after the update {sent}"
    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce()

    # The window closes again and its update is lost, so the answer to a probe reopens it.
    peer.ack_delay = (HELD, HELD)
    una = p0.sent_high
    await receive_at(env, peer_ack(peer, p0, una, 0), env.cycle + 4)
    p0.ack_due = None
    last = env.random_payload(100)
    probes_before = p0.probes
    await send_back_to_back(env, 0, [last])
    await wait_or_fail(env, lambda: p0.probes > probes_before, 4 * TICK_CYCLES * timeout, "no probe")
    p0.window = 0x4000
    peer.note("window update lost")
    await wait_or_fail(env, lambda: last in p0.wire.values(), 4 * TICK_CYCLES * (timeout << backoff_limit), "no data after a probe")
    probe_ends = [f[1] for f in frames(env, p0, ("probe",))]
    data_start = frames(env, p0, ("new",))[-1][0]
    assert len(probe_ends) >= probes_before + 2 and data_start > probe_ends[-1], "the data did not follow a probe's answer"
    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce()
    await env.check_registers()
    env.finish()
    assert waiting["probe_wanted"] and probing["probe_wanted"], f"STATE before the first probe {waiting}, after four {probing}"
    assert probing["backoff"] == backoff_limit, f"STATE after four probes {probing}"


# SEQUENCE WRAP


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def recovery_across_the_wrap(dut):
    """Outstanding data spans 2^32: a fast retransmission just below it and a go-back across it."""
    timeout = 3
    env = Env(dut, seed=137)
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0, snd_start=-150, rcv_start=-40)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (5, 20)

    # Peer data across the wrap of the receive sequence
    for size in (30, 30):
        env.receive(peer.data_segment(p0, size))
    first = env.random_payload(64)
    await send_back_to_back(env, 0, [first])
    await env.quiesce()

    # The second message (below the wrap) and the third (across it) are lost once.
    payloads = [env.random_payload(n) for n in (64, 100, 64, 64, 64, 64)]
    peer.engine_filter = lambda conn, kind, seq, payload: kind == "new" and payload in payloads[:2]
    await send_back_to_back(env, 0, payloads)
    await env.quiesce(max_cycles=20 * TICK_CYCLES * timeout)
    seqs = [seq_of(p0, x) for x in payloads]
    assert seq_diff(seqs[1], 0) < 0 and seq_diff(end_of(p0, payloads[1]), 0) > 0, "the third message does not span 2^32"
    resent = [f[3] for f in frames(env, p0, ("resend",))]
    assert resent == seqs[:6], f"resends {[hex(s) for s in resent]}, expected {[hex(s) for s in seqs]}"
    values = await counters(env, Counter.FAST_RETRANSMITS, Counter.TIMEOUTS)
    assert values == {Counter.FAST_RETRANSMITS: 1, Counter.TIMEOUTS: 1}, f"counters {values}"
    await env.check_registers()
    env.finish()


# SPECULATIVE MESSAGES


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def resend_only_passed_messages(dut):
    """A go-back resends the ordinary and passed messages only, never a cancelled one or one awaiting its verdict."""
    timeout = 2
    env = Env(dut, seed=138)
    await start_engine(env, timeout, verdict_latency=12)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    plan = [(False, 12), (True, 12), (True, 1500), (False, 2500)]
    env.verdicts.policy = lambda index: plan[index]
    ordinary, cancelled, passed, late_pass, late_cancel = (env.random_payload(n) for n in (64, 64, 80, 64, 48))
    peer.engine_filter = lambda conn, kind, seq, payload: kind == "new" and payload in (ordinary, passed)

    await send_back_to_back(env, 0, [ordinary])
    for payload in (cancelled, passed, late_pass, late_cancel):
        await send_back_to_back(env, 0, [payload], spec=True)
        await ClockCycles(dut.i_clk, 40)
    await wait_or_fail(env, lambda: p0.retransmissions >= 2, 3 * TICK_CYCLES, "no go-back")
    await ClockCycles(dut.i_clk, 100)
    resent = [f[3] for f in frames(env, p0, ("resend",))]
    assert resent == [seq_of(p0, ordinary), seq_of(p0, passed)], f"go-back resent {[hex(s) for s in resent]}"
    assert late_pass not in p0.wire.values(), "a message was sent good before its verdict"

    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce(max_cycles=20000)
    for payload in (cancelled, late_cancel):
        assert payload not in p0.wire.values(), "a cancelled message was sent good"
    assert p0.wire.get(seq_of(p0, late_pass)) == late_pass
    assert bytes(p0.accepted) == ordinary + passed + late_pass
    values = await counters(env, Counter.LATE_PASS, Counter.LATE_CANCEL, Counter.MSG_CANCELLED, Counter.TX_RETRANSMIT_FRAMES)
    assert values[Counter.LATE_PASS] == 1 and values[Counter.LATE_CANCEL] == 1 and values[Counter.MSG_CANCELLED] == 2, (
        f"counters {values}"
    )
    await env.check_registers()
    env.finish()


# NEW MESSAGES DURING A GO-BACK


async def go_back_then_new_message(dut, seed, partly_acknowledged, duplicates=0):
    """Four messages sent and unacknowledged, then an expiry. A new message queued at the first resend must start
    within the scheduling bound of the last resend before it, with no ACK that advances snd_una and no expiry
    after the first. With partly_acknowledged, the peer holds the first three, and an ACK of them arrives while
    the first resend is on the wire, so the third at least is skipped. Copies of that ACK follow it as duplicate
    ACKs, which start no fast retransmission during the go-back."""
    env = Env(dut, seed=seed)
    bound = HOST_BEATS + (MESSAGE_BEATS + HOST_BEATS) * env.connections + 3
    # The second expiry comes two timeouts after the first, well after the bound.
    timeout = max(2, -(-(bound + 400) // (2 * TICK_CYCLES)))
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    model = env.model
    conn = model.conns[0]
    sent = [env.random_payload(n) for n in (256, 256, 64, 100)]
    lost = sent[3:] if partly_acknowledged else sent
    peer.engine_filter = lambda c, kind, seq, payload: kind == "new" and payload in lost
    events = []
    env.subscribers.append(lambda kind, item, cycle: events.append((cycle, kind)) if kind in ("acked", "expiry") else None)
    await send_back_to_back(env, 0, sent)
    await wait_or_fail(env, lambda: len(frames(env, p0, ("new",))) == 4, 400, "the four messages were not sent")
    await ClockCycles(dut.i_clk, 8)
    expiry = conn.timer.expire_low

    # At the first beat after the expiry the go-back is on the wire; the ACK and the new message follow at once.
    state = {}

    def first_resend(t):
        if "start" not in state and t > expiry and env.monitor.mac_tx.first == t:
            state["start"] = t
            if partly_acknowledged:
                ack = peer.ack_segment(p0)
                for _ in range(1 + duplicates):
                    env.receive(ack)

    env.cycle_hooks.append(first_resend)
    await wait_or_fail(env, lambda: "start" in state, timeout * TICK_CYCLES + 200, "no frame after the expiry")
    fresh = env.random_payload(32)
    env.send_message(0, fresh)
    await wait_or_fail(env, lambda: fresh in p0.wire.values(), bound + 400, "the new message was not sent")
    env.cycle_hooks.remove(first_resend)

    found = frames(env, p0, ("new", "resend"), since=state["start"])
    sequence = [(kind, seq) for _, _, kind, seq, _ in found]
    resent = [x for x in sent if ("resend", seq_of(p0, x)) in sequence]
    skipped = [k for k, x in enumerate(sent) if x not in resent]
    expected = [("resend", seq_of(p0, x)) for x in resent] + [("new", seq_of(p0, fresh))]
    assert sequence == expected, f"frames from the go-back on {sequence}, expected {expected}"
    if partly_acknowledged:
        assert 2 in skipped and 3 not in skipped, f"messages {skipped} skipped, expected the third at least"
    else:
        assert not skipped, f"messages {skipped} were not resent"
    last_resend, new = found[-2], found[-1]
    wait = new[0] - last_resend[0]
    late = [(cycle, kind) for cycle, kind in events if last_resend[0] <= cycle <= new[0]]
    record(env, f"new message after the go-back: {wait} cycles after the last resend's first beat (bound {bound}), "
                f"skipped {skipped}")
    assert wait <= bound, f"the new message started {wait} cycles after the last resend, bound {bound}"
    assert not late, f"an advancing ACK or an expiry came before the new message: {late}"
    assert await env.read_counter(Counter.TIMEOUTS) == 1
    assert await env.read_counter(Counter.FAST_RETRANSMITS) == 0

    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def new_message_after_go_back(dut):
    """A message queued during a go-back follows the resends within the scheduling bound, with no ACK."""
    await go_back_then_new_message(dut, 141, partly_acknowledged=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def new_message_after_partly_acknowledged_go_back(dut):
    """As above, with an ACK during the go-back that covers messages not yet resent."""
    await go_back_then_new_message(dut, 142, partly_acknowledged=True)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def new_message_after_go_back_with_duplicate_acks(dut):
    """As above, with three copies of that ACK, so the go-back meets duplicate ACKs."""
    await go_back_then_new_message(dut, 143, partly_acknowledged=True, duplicates=3)
