import cocotb
from cocotb.triggers import ClockCycles

from model.registers import (
    TICK_CYCLES,
    ConnReg,
    Counter,
    Opcode,
    Reg,
    Resp,
    State,
    command,
    conn_address,
    counter_address,
)
from tb.env import Env, budget_ns
from tb.lifecycle import FrameTap, IrqWatch, MacStall, command_at, write_lead
from model.packets import HEADER_BYTES, MASK32, beats, seq_diff
from test_meets import HELD, drive_verdict, peer_ack, receive_at, send_messages_at
from test_recovery import (
    START_SLACK,
    counters,
    end_of,
    expiry_window,
    frames,
    open_connection,
    reopen_after_close,
    send_back_to_back,
    start_engine,
    tick_after,
    wait_or_fail,
)

BUDGET_CYCLES = 200000
UNMAPPED = 0x3F0


def pauses(env, probability):
    while True:
        yield env.rng.random() < probability


# REGISTER RESPONSES HELD BY THE MASTER


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def register_responses_stalled(dut):
    """BREADY and RREADY low for random stretches: each response is held unchanged until it is taken."""
    env = Env(dut, seed=701)
    await env.start(connections=2)
    env.start_peer()
    env.csr.write_if.b_channel.set_pause_generator(pauses(env, 0.6))
    env.csr.read_if.r_channel.set_pause_generator(pauses(env, 0.6))

    # Responses must not change while stalled
    stalls = {"b": 0, "r": 0}
    faults = []
    held = {}

    def watch(t):
        for name, valid, ready, value in (
            ("b", dut.o_csr_bvalid, dut.i_csr_bready, (dut.o_csr_bresp,)),
            ("r", dut.o_csr_rvalid, dut.i_csr_rready, (dut.o_csr_rdata, dut.o_csr_rresp)),
        ):
            sample = tuple(int(v.value) for v in value)
            if name in held and (not int(valid.value) or sample != held[name]):
                faults.append(f"cycle {t}: {name} response changed while stalled")
            held.pop(name, None)
            if int(valid.value) and not int(ready.value):
                stalls[name] += 1
                held[name] = sample

    env.cycle_hooks.append(watch)

    # Writes and reads answered OKAY and SLVERR, with traffic beside them
    for round_index in range(12):
        env.send_message(round_index % 2, env.random_payload(env.rng.randint(1, 256)))
        await env.write_ok(Reg.IRQ_ENABLE, env.rng.randrange(256))
        assert await env.write(UNMAPPED, round_index) == Resp.SLVERR, "write to an unmapped address was not refused"
        assert await env.write(Reg.TIME, round_index) == Resp.OKAY, "write to a read-only register was refused"
        _, resp = await env.read(UNMAPPED)
        assert resp == Resp.SLVERR, "read of an unmapped address was not refused"
        await env.read(Reg.TIME)
        await env.read(counter_address(Counter.MSG_ACCEPTED))
        await env.read(conn_address(round_index % 2, ConnReg.SND_NXT))
    await env.quiesce()
    await env.check_registers()

    env.cycle_hooks.remove(watch)
    env.csr.write_if.b_channel.set_pause_generator(None)
    env.csr.read_if.r_channel.set_pause_generator(None)
    assert not faults, faults[0]
    assert stalls["b"] and stalls["r"], f"responses were never stalled ({stalls})"
    env.log.info(f"closure stalls: {stalls['b']} write and {stalls['r']} read response cycles held")
    env.finish()


# RETRANSMIT_TIMEOUT OF ZERO


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def zero_timeout_taken_as_one(dut):
    """RETRANSMIT_TIMEOUT 0 acts as one tick: with every frame lost, expiries come one tick apart until failure."""
    retry_limit = 3
    env = Env(dut, seed=703)
    await start_engine(env, timeout=0, backoff_limit=0, retry_limit=retry_limit)
    p0 = await open_connection(env, 0)
    env.start_peer()
    env.peer.ack_delay = (HELD, HELD)
    env.peer.engine_filter = lambda conn, kind, seq, payload: bool(payload)

    await send_back_to_back(env, 0, [env.random_payload(64)])
    failed = {}
    env.cycle_hooks.append(lambda t: failed.setdefault("cycle", t) if int(dut.o_irq.value) else None)
    await wait_or_fail(env, lambda: "cycle" in failed, 20 * TICK_CYCLES, "the connection did not fail")

    sent = frames(env, p0, ("new",))
    resends = frames(env, p0, ("resend",))
    assert len(sent) == 1 and len(resends) == retry_limit, f"{len(sent)} sends and {len(resends)} resends"
    earliest, latest = expiry_window(sent[0][1], 1)
    assert earliest <= resends[0][0] <= latest, f"first resend in cycle {resends[0][0]}, outside {earliest} to {latest}"
    starts = [frame[0] for frame in resends]
    for first, second in zip(starts, starts[1:]):
        assert abs(second - first - TICK_CYCLES) <= START_SLACK, f"resends {second - first} cycles apart, not one tick"

    await ClockCycles(dut.i_clk, 20)
    state = await env.read_state(0)
    assert state["state"] == State.FAILED, f"STATE after the last expiry {state}"

    # The connection opens again and works
    env.peer.engine_filter = None
    env.peer.ack_delay = (0, 10)
    await reopen_after_close(env, 0)
    env.send_message(0, env.random_payload(40))
    await env.quiesce()
    await env.check_registers()
    env.finish()


# OPEN AND DRAIN REPEATED


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def open_meets_first_beat_each_connection(dut):
    """A first beat in the BVALID cycle of OPEN for each connection in turn is dropped, since it sees the connection
    closed; the connection is then aborted for the next round."""
    env = Env(dut, seed=707)
    await env.start(connections=0)
    env.start_peer()
    model = env.model
    issue = env.cycle + 4
    await env.drive_at(issue)
    await env.write_ok(Reg.IRQ_ENABLE, 0xF)
    lead = env.write_log[-1][0] - issue
    for round_index in range(6):
        c = round_index % env.connections
        await env.setup(c)
        before = model.counters[Counter.MSG_DROP_CONN]
        first = env.cycle + 20
        message = cocotb.start_soon(env.send_at(env.message_frame(c, env.random_payload(16)), first))
        await env.drive_at(first - lead)
        assert await env.write(Reg.COMMAND, command(Opcode.OPEN, c)) == Resp.OKAY, f"OPEN of {c} refused"
        await message
        assert env.write_log[-1][0] == first, f"OPEN of {c} answered in cycle {env.write_log[-1][0]}, not {first}"
        await env.quiesce()
        assert model.counters[Counter.MSG_DROP_CONN] == before + 1, f"round {round_index}: the first beat was taken"
        assert await env.abort(c) == Resp.OKAY, f"ABORT of {c} refused"
        await ClockCycles(dut.i_clk, 20)
        env.peer.retire(env.peer.conns[c])
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def drain_of_idle_connection(dut):
    """DRAIN of an idle connection closes it at its next tick, and OPEN starts it again."""
    env = Env(dut, seed=708)
    await start_engine(env, timeout=1406)
    await open_connection(env, 0)
    env.start_peer()
    for round_index in range(3):
        env.send_message(0, env.random_payload(32))
        await env.quiesce()
        written = env.cycle
        assert await env.drain(0) == Resp.OKAY, "DRAIN refused"
        assert env.cycle - written <= TICK_CYCLES + 40, f"round {round_index}: the drain took {env.cycle - written} cycles"
        state = await env.read_state(0)
        assert state["state"] == State.CLOSED, f"round {round_index}: STATE {state} after the drain"
        await reopen_after_close(env, 0)
    await env.quiesce()
    await env.check_registers()
    env.finish()


# AN EXPIRY AND AN ACK THAT LEAVES DATA OUTSTANDING


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def expiry_meets_partial_ack(dut):
    """An ACK of the first of two messages placed from ten cycles before to four after the expiry tick: when it
    wins, the timer restarts with nothing resent; when it loses, one expiry resends from snd_una."""
    timeout = 2
    env = Env(dut, seed=709)
    await start_engine(env, timeout)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    outcomes = {}
    for offset in range(-10, 5):
        first = tick_after(env, 0, env.cycle + 20) + 60
        payloads = [env.random_payload(64), env.random_payload(48)]
        before = await counters(env, Counter.TIMEOUTS, Counter.TX_RETRANSMIT_FRAMES)
        await send_messages_at(env, [(env.message_frame(0, payloads[0]), first),
                                     (env.message_frame(0, payloads[1]), first + 4)])
        await wait_or_fail(env, lambda: payloads[1] in p0.wire.values(), 100, "messages not sent")
        end = frames(env, p0, ("new",))[-2][1]
        expiry = tick_after(env, 0, end, timeout)
        ack = peer_ack(peer, p0, end_of(p0, payloads[0]), p0.window)
        p0.ack_due = None
        last = await receive_at(env, ack, expiry + offset - beats(len(ack)) + 1)
        assert last == expiry + offset
        await ClockCycles(dut.i_clk, 60)
        after = await counters(env, Counter.TIMEOUTS, Counter.TX_RETRANSMIT_FRAMES)
        _, running = await env.read_timer(0)
        expired = after[Counter.TIMEOUTS] - before[Counter.TIMEOUTS]
        resent = after[Counter.TX_RETRANSMIT_FRAMES] - before[Counter.TX_RETRANSMIT_FRAMES]
        outcomes[offset] = (expired, resent)
        assert expired in (0, 1) and resent <= 2 * expired, f"offset {offset}: {expired} expiries, {resent} resends"
        # A lost race resends the second message, which the peer already holds and answers with an ACK of all
        if not expired:
            assert running, f"offset {offset}: the ACK won but the timer stopped with the second message outstanding"

        # The peer then takes everything
        await receive_at(env, peer_ack(peer, p0, end_of(p0, payloads[1]), p0.window), env.cycle + 10)
        p0.ack_due = None
        await env.quiesce()

    # Same boundary rule as for an ACK that covers everything
    env.log.info(f"closure expiry meets partial ACK: (expiries, resends) by ACK offset {outcomes}")
    expired = [offset for offset, (count, _) in outcomes.items() if count]
    assert expired, "no ACK came after the expiry"
    boundary = min(expired)
    assert expired == list(range(boundary, 5)), f"expiries at offsets {expired} are not one run up to the last"
    assert -4 <= boundary <= 0, f"ACKs up to offset {boundary - 1} won over the expiry, outside the five cycles allowed"
    await env.check_registers()
    env.finish()


# A COMMAND ON THE TICK OF ITS CONNECTION


@cocotb.test(timeout_time=budget_ns(2 * BUDGET_CYCLES), timeout_unit="ns")
async def abort_meets_tick(dut):
    """ABORT of c answered around the tick of c while its timer runs: the close wins and the timer stops."""
    env = Env(dut, seed=706)
    await start_engine(env, timeout=1406)
    await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    for repeat in range(5):
        for lead in range(1, 6):
            name = f"ABORT written {lead} cycles before the tick, round {repeat}"
            env.send_message(0, env.random_payload(64))
            await env.wait_for(lambda: env.model.conns[0].snd_nxt != env.model.conns[0].snd_una)
            _, running = await env.read_timer(0)
            assert running, f"{name}: timer stopped with data outstanding"
            tick = env.model.tick_after(0, env.cycle + 40)
            await env.drive_at(tick - lead)
            assert await env.abort(0) == Resp.OKAY, f"{name}: ABORT refused"
            await ClockCycles(dut.i_clk, 20)
            _, running = await env.read_timer(0)
            assert not running, f"{name}: timer still running after the close"
            await reopen_after_close(env, 0)
            peer.ack_delay = (HELD, HELD)
    await env.quiesce()
    await env.check_registers()
    env.finish()


# A CLOSE IN EACH CYCLE OF A MESSAGE


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def abort_at_each_message_beat(dut):
    """ABORT of c placed from before the first beat to after the last beat of a four-beat message of c."""
    env = Env(dut, seed=702)
    await start_engine(env, timeout=1406)
    await open_connection(env, 0)
    env.start_peer()
    model = env.model
    outcomes = []

    for offset in range(-4, 14):
        name = f"message offered {offset} cycles after the ABORT write starts"
        before = (await counters(env, Counter.MSG_DROP_CONN))[Counter.MSG_DROP_CONN]
        accepted = len(model.messages)
        write_start = env.cycle + 20
        env.log.info(f"closure: {name}, write from cycle {write_start}")
        sender = cocotb.start_soon(env.send_at(env.message_frame(0, env.random_payload(64)), write_start + offset))
        await env.drive_at(write_start)
        assert await env.abort(0) == Resp.OKAY, f"{name}: ABORT refused"
        await sender
        await ClockCycles(dut.i_clk, 40)
        dropped = (await counters(env, Counter.MSG_DROP_CONN))[Counter.MSG_DROP_CONN] - before
        outcomes.append(dropped)
        state = await env.read_state(0)
        assert state["state"] == State.CLOSED, f"{name}: STATE {state} after the ABORT"

        # The reopened connection takes the next message whole
        await reopen_after_close(env, 0)
        env.send_message(0, env.random_payload(48))
        await env.quiesce()
        assert len(model.messages) > accepted, f"{name}: no message was recorded"

    # Early offsets drop at the first beat or close first; late ones end before the close
    assert 1 in outcomes and 0 in outcomes, f"the sweep did not cross the close ({outcomes})"
    await env.check_registers()
    env.finish()


# A COMMAND AND A SEGMENT OF ITS CONNECTION


@cocotb.test(timeout_time=budget_ns(4 * BUDGET_CYCLES), timeout_unit="ns")
async def abort_meets_segment(dut):
    """ABORT of c placed from before to after the arrival of a segment of c, for several segment sizes."""
    env = Env(dut, seed=705)
    await start_engine(env, timeout=1406)
    await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    delivered = []
    for size in (1, 16, 40, 100, 300):
        for offset in range(-14, 6):
            name = f"{size}-byte segment arriving {offset} cycles after the ABORT write starts"
            before = len(env.app_bytes.get(0, b""))
            write_start = env.cycle + 30
            env.log.info(f"closure: {name}, write from cycle {write_start}")
            segment = peer.data_segment(peer.conns[0], size)
            arrival = cocotb.start_soon(receive_at(env, segment, write_start + offset))
            await env.drive_at(write_start)
            assert await env.abort(0) == Resp.OKAY, f"{name}: ABORT refused"
            await arrival
            await ClockCycles(dut.i_clk, 40)
            delivered.append(len(env.app_bytes.get(0, b"")) - before)
            await reopen_after_close(env, 0)
            peer.ack_delay = (HELD, HELD)
            await ClockCycles(dut.i_clk, 20)
    assert any(delivered) and not all(delivered), f"the sweep did not cross the close ({delivered})"
    await env.quiesce()
    await env.check_registers()
    env.finish()


# CLOSES AT A TICK AND IN THE CYCLES AROUND A SEGMENT'S APPLICATION

APPLY_LAG = 3  # a segment whose last beat is in cycle R is applied in R + 3


def stream_segment(env, peer_end, size, ack):
    """New bytes of the peer's stream with a chosen ACK field, so the segment can leave snd_una where it is."""
    payload = env.random_payload(size)
    seq = peer_end.snd_nxt
    peer_end.stream += payload
    peer_end.snd_nxt = (seq + size) & MASK32
    peer_end.ack_due = None
    return env.peer.segment(peer_end, seq, payload, ack=ack)


async def segment_outcome(env, tap, c, seq, size, delivered_before, counted_before, since):
    """(app bytes, RCV_NXT advance, RX_DELIVERED advance, ACK frames covering the segment) after a segment."""
    app = len(env.app_bytes.get(c, b"")) - delivered_before
    rcv_nxt, _ = await env.read(conn_address(c, ConnReg.RCV_NXT))
    counted = await env.read_counter(Counter.RX_DELIVERED) - counted_before
    covering = [
        f for f in tap.of(c, since) if not f[4] and seq_diff(f[3].ack, (seq + size) & MASK32) >= 0
    ]
    return app, (rcv_nxt - seq) & MASK32, counted, covering


def judge(name, applied, size, outcome):
    """Empty when the segment had the effect the close rule gives, else a line saying what differed."""
    app, advance, counted, _ = outcome
    want = (size, size, 1) if applied else (0, 0, 0)
    seen = (app, advance, counted)
    if seen == want:
        return ""
    rule = "applied" if applied else "without effect"
    return (
        f"{name}: expected the segment {rule} (app bytes, RCV_NXT advance, RX_DELIVERED advance) = {want}, "
        f"seen {seen}"
    )


@cocotb.test(timeout_time=budget_ns(2 * BUDGET_CYCLES), timeout_unit="ns")
async def failure_meets_frame_end_and_grant(dut):
    """Failure at the retry limit with a 64-byte message of the connection placed from 16 cycles before to 2 after
    the failing tick, so that its frame offers its last beat in the tick or is granted in it."""
    env = Env(dut, seed=711)
    await start_engine(env, timeout=1, backoff_limit=0, retry_limit=0)
    tap = FrameTap(env)
    model = env.model
    peer_end = await open_connection(env, 0)
    env.start_peer()
    env.peer.ack_delay = (HELD, HELD)
    hits = {"offered": 0, "started_after": 0}
    faults = []

    for placement in range(-16, 3):
        # A short message whose unacknowledged end starts the timer well away from the tick
        tick = tick_after(env, 0, env.cycle + 40)
        await send_messages_at(env, [(env.message_frame(0, env.random_payload(16)), tick + 40)])
        await wait_or_fail(env, lambda: model.conns[0].timer.running, 200, "the timer did not start")
        timer = model.conns[0].timer
        close = tick_after(env, 0, tick + 40)
        assert timer.expire_low == timer.expire_high == close, f"expiry not decided at the tick {close}"
        name = f"64-byte message {placement} cycles after the failing tick {close}"
        env.log.info(f"closure: {name}")

        await send_messages_at(env, [(env.message_frame(0, env.random_payload(64)), close + placement)])
        await ClockCycles(dut.i_clk, max(0, close + 60 - env.cycle))

        # Frames of the failed connection; a fault is logged and the sweep goes on to the grants
        for first, last_offer, end, segment, abort in tap.of(0, since=close - 40):
            hits["offered"] += last_offer == close
            hits["started_after"] += first > close
            if not abort and last_offer >= close:
                faults.append(
                    f"{name}: frame of {segment.payload_length} payload bytes (first beat {first}, last beat first "
                    f"offered {last_offer}, taken {end}) ended with tuser 0; expected the abort mark, since its last "
                    f"beat was first offered in the close cycle {close} or later"
                )
                env.log.error(faults[-1])
        state = await env.read_state(0)
        assert state["state"] == State.FAILED, f"{name}: STATE {state} after the failing tick"
        if not await env.check_registers():
            faults.append(f"{name}: registers or counters differ from the model")

        # After a fault the peer holds bytes the model counts as discarded, so its stream is not compared
        if faults:
            env.peer.retire(env.peer.conns[0])
            env.app_bytes.pop(0, None)
            env.acks.waiting.pop(0, None)
            await open_connection(env, 0)
        else:
            await reopen_after_close(env, 0)
        peer_end = env.peer.conns[0]
        env.peer.ack_delay = (HELD, HELD)

    env.log.info(f"closure failure meets frames: {hits}")
    assert not faults, "; ".join(faults)
    assert hits["offered"], "no frame offered its last beat in the failing tick"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(2 * BUDGET_CYCLES), timeout_unit="ns")
async def abort_meets_segment_application(dut):
    """ABORT answered 1 to 6 cycles after the last beat of an in-order 20-byte segment: the segment is applied
    whole when the ABORT comes after R + 3 and has no effect otherwise."""
    env = Env(dut, seed=712)
    await start_engine(env, timeout=1406)
    tap = FrameTap(env)
    peer_end = await open_connection(env, 0)
    env.start_peer()
    env.peer.ack_delay = (HELD, HELD)
    lead = await write_lead(env)
    faults = []

    for offset in list(range(1, 7)) * 2:
        await env.quiesce()
        seq = peer_end.snd_nxt
        delivered = len(env.app_bytes.get(0, b""))
        counted = await env.read_counter(Counter.RX_DELIVERED)
        segment = env.peer.data_segment(peer_end, 20)
        first = env.cycle + 30
        last = first + beats(len(segment)) - 1
        closing = cocotb.start_soon(command_at(env, Opcode.ABORT, 0, last + offset, lead))
        assert await receive_at(env, segment, first) == last
        resp, bvalid = await closing
        assert resp == Resp.OKAY and bvalid == last + offset, f"ABORT answered {resp} in cycle {bvalid}"
        await ClockCycles(dut.i_clk, 40)

        name = f"ABORT in R + {offset}"
        outcome = await segment_outcome(env, tap, 0, seq, 20, delivered, counted, first)
        line = judge(name, offset > APPLY_LAG, 20, outcome)
        if line:
            faults.append(line)
        env.log.info(f"closure: {name}: {outcome[:3]}")

        await reopen_after_close(env, 0)
        peer_end = env.peer.conns[0]
        env.peer.ack_delay = (HELD, HELD)

    assert not faults, "; ".join(faults)
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(4 * BUDGET_CYCLES), timeout_unit="ns")
async def drain_end_meets_segment_application(dut):
    """DRAIN of an idle connection with an in-order segment ending 0 to 6 cycles before the tick that ends the drain.
    A segment applied in that tick or before sets the pending ACK, so it holds the drain and is acknowledged before a
    later tick ends it; one applied after the tick has no effect."""
    env = Env(dut, seed=713)
    await start_engine(env, timeout=1406)
    tap = FrameTap(env)
    irq = IrqWatch(env)
    peer_end = await open_connection(env, 0)
    env.start_peer()
    lead = await write_lead(env)
    faults = []

    for size in (20, 60):
        for before in range(0, 7):
            await env.quiesce()
            await env.write_ok(Reg.IRQ_STATUS, 0xFF)
            seq = peer_end.snd_nxt
            delivered = len(env.app_bytes.get(0, b""))
            counted = await env.read_counter(Counter.RX_DELIVERED)
            tick = tick_after(env, 0, env.cycle + 60)
            segment = env.peer.data_segment(peer_end, size)
            first = tick - before - beats(len(segment)) + 1
            resp, _ = await command_at(env, Opcode.DRAIN, 0, tick - 30, lead)
            assert resp == Resp.OKAY, f"DRAIN answered {resp}"
            assert await receive_at(env, segment, first) == tick - before
            await wait_or_fail(env, lambda: irq.since(tick - 30), 3 * TICK_CYCLES, "the drain did not end")
            ended = tick_after(env, 0, irq.since(tick - 30)[0] - TICK_CYCLES)
            await ClockCycles(dut.i_clk, 20)

            name = f"{size}-byte segment ending {before} cycles before the drain tick"
            applied = before >= APPLY_LAG
            outcome = await segment_outcome(env, tap, 0, seq, size, delivered, counted, first)
            line = judge(name, applied, size, outcome)
            covering = outcome[3]
            if applied and ended == tick:
                line += f"; {name}: the drain ended in that tick with the segment's ACK pending"
            if applied and not any(f[2] < ended for f in covering):
                line += f"; {name}: no ACK frame covering the segment ended before the drain ended in cycle {ended}"
            if not applied and ended != tick:
                line += f"; {name}: the drain ended in cycle {ended}, not in the tick {tick}"
            if not applied and covering:
                line += f"; {name}: an ACK frame covers a segment that had no effect"
            if line:
                faults.append(line.lstrip("; "))
            env.log.info(f"closure: {name}: {outcome[:3]}, drain ended in tick {ended} of {tick}")

            await reopen_after_close(env, 0)
            peer_end = env.peer.conns[0]

    assert not faults, "; ".join(faults)
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(2 * BUDGET_CYCLES), timeout_unit="ns")
async def failure_meets_segment_application(dut):
    """Failure at the retry limit with an in-order segment ending 0 to 6 cycles before the failing tick: applied
    when it ends more than three cycles before, otherwise without effect."""
    env = Env(dut, seed=714)
    await start_engine(env, timeout=1, backoff_limit=0, retry_limit=0)
    tap = FrameTap(env)
    model = env.model
    peer_end = await open_connection(env, 0)
    env.start_peer()
    env.peer.ack_delay = (HELD, HELD)
    faults = []

    for before in list(range(0, 7)) * 2:
        tick = tick_after(env, 0, env.cycle + 40)
        await send_messages_at(env, [(env.message_frame(0, env.random_payload(16)), tick + 40)])
        await wait_or_fail(env, lambda: model.conns[0].timer.running, 200, "the timer did not start")
        close = tick_after(env, 0, tick + 40)
        timer = model.conns[0].timer
        assert timer.expire_low == timer.expire_high == close, f"expiry not decided at the tick {close}"

        seq = peer_end.snd_nxt
        delivered = len(env.app_bytes.get(0, b""))
        counted = await env.read_counter(Counter.RX_DELIVERED)
        segment = stream_segment(env, peer_end, 20, env.setups[0].snd_start)
        first = close - before - beats(len(segment)) + 1
        assert await receive_at(env, segment, first) == close - before
        await ClockCycles(dut.i_clk, 40)

        name = f"segment ending {before} cycles before the failing tick"
        state = await env.read_state(0)
        assert state["state"] == State.FAILED, f"{name}: STATE {state}"
        outcome = await segment_outcome(env, tap, 0, seq, 20, delivered, counted, first)
        line = judge(name, before > APPLY_LAG, 20, outcome)
        if line:
            faults.append(line)
        env.log.info(f"closure: {name}: {outcome[:3]}")

        await reopen_after_close(env, 0)
        peer_end = env.peer.conns[0]
        env.peer.ack_delay = (HELD, HELD)

    assert not faults, "; ".join(faults)
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(2 * BUDGET_CYCLES), timeout_unit="ns")
async def close_in_last_beat_stall(dut):
    """A 97-byte frame whose last beat is first valid in cycle T with the MAC not ready in T and T + 1, its
    connection closed in T + 1 by ABORT or by a peer RST, and the beat taken in T + 2: the frame keeps its mark and
    the reopened connection goes on normally."""
    stall = MacStall()
    env = Env(dut, seed=715, mac_ready=stall)
    await start_engine(env, timeout=1406, verdict_latency=12)
    tap = FrameTap(env)
    peer_end = await open_connection(env, 0)
    env.start_peer()
    lead = await write_lead(env)
    env.verdicts.hold = True
    length = 97
    frame_beats = beats(HEADER_BYTES + length)

    for kind in ("pass", "cancel", "ordinary"):
        for close in ("abort", "reset"):
            name = f"{kind} frame closed by {close}"
            env.log.info(f"closure: {name}")
            await env.quiesce()
            first = env.cycle + 40
            # Frame start of the timing model: max(4, n, VERDICT_LATENCY + 2 - fb)
            start = first + max(4, beats(length), 12 + 2 - frame_beats)
            last_offer = start + frame_beats - 1
            stall.hold(last_offer, last_offer + 2)

            verdict = None
            if kind == "pass":
                verdict = cocotb.start_soon(drive_verdict(env, first, True))
            elif kind == "cancel":
                verdict = cocotb.start_soon(drive_verdict(env, first + 8, False))
            if close == "abort":
                closing = cocotb.start_soon(command_at(env, Opcode.ABORT, 0, last_offer + 1, lead))
            else:
                reset = env.peer.segment(peer_end, peer_end.snd_nxt, flags="R", ack=0)
                closing = cocotb.start_soon(receive_at(env, reset, last_offer + 1 - APPLY_LAG - beats(len(reset)) + 1))
            await env.send_at(env.message_frame(0, env.random_payload(length), spec=kind != "ordinary"), first)
            if kind == "pass":
                assert await verdict == first + 1, f"{name}: pass verdict not transferred in the cycle after the first beat"
            elif verdict is not None:
                await verdict
            placed = await closing
            if close == "abort":
                assert placed == (Resp.OKAY, last_offer + 1), f"{name}: ABORT answered {placed}"
            else:
                assert placed == last_offer + 1 - APPLY_LAG, f"{name}: RST ended in cycle {placed}"
            await ClockCycles(dut.i_clk, max(0, last_offer + 20 - env.cycle))

            seen = [(f[0], f[1], f[2], f[4]) for f in tap.of(0, since=first)]
            want = [(start, last_offer, last_offer + 2, kind == "cancel")]
            assert seen == want, f"{name}: frames (first, last offered, taken, abort) {seen}, expected {want}"
            stall.clear()

            # The reopened connection sends and is checked as usual
            await reopen_after_close(env, 0)
            peer_end = env.peer.conns[0]
            env.send_message(0, env.random_payload(48))
            await env.quiesce()
            assert await env.check_registers(), f"{name}: registers differ from the model after the reopen"

    env.verdicts.hold = False
    await env.quiesce()
    env.finish()
