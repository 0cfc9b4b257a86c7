import cocotb
from cocotb.triggers import ClockCycles

from model.engine import RELEASE_LAG, RX_LAG
from model.packets import MASK32
from model.registers import ConnReg, Counter, Irq, Opcode, Reg, Resp, State, conn_address
from tb.env import Env, budget_ns
from tb.lifecycle import (
    describe_frames,
    FrameTap,
    IrqWatch,
    MacStall,
    clear_irq,
    command_at,
    conservation,
    fresh_peer,
    irq_bits,
    irq_status,
    read_counters,
    read_fields,
    read_state,
    reopen,
    retire_peer,
    send_command,
    set_timers,
    wait_state,
    write_lead,
)
from test_meets import HELD, drive_verdict, receive_at, send_messages_at

BUDGET_CYCLES = 200000


def close_tick(env, c, rise):
    """The tick of c that explains an o_irq rise, which follows the status by one or two cycles."""
    ticks = [t for t in range(rise - 3, rise) if env.model.is_tick(c, t)]
    assert ticks, f"o_irq rose in cycle {rise}, not one to three cycles after a tick of connection {c}"
    return ticks[-1]


def unsent(env, c):
    return sum(1 for m in env.model.conns[c].messages if m.end is None)


async def deltas(env, before, names):
    after = await read_counters(env, names)
    return {k: after[k] - before[k] for k in names}


# DRAIN


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def drain_sends_queued_messages(dut):
    """DRAIN with messages waiting for the window: they go out and are acknowledged, and the close comes at a tick."""
    env = Env(dut, seed=201)
    await env.start(connections=2, window=450, irq_enable=irq_bits(Irq.DRAIN_ENDED))
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (40, 90)
    model = env.model
    irq = IrqWatch(env)
    acked = []
    env.subscribers.append(lambda kind, item, cycle: acked.append(cycle) if kind == "acked" and item.conn == 0 else None)
    names = (Counter.MSG_ACCEPTED, Counter.MSG_DROP_CONN, Counter.MSG_ACKED, Counter.MSG_DISCARDED_ABORT,
             Counter.MSG_DISCARDED_FAILED, Counter.RX_HOST_FRAMES)
    before = await read_counters(env, names)
    start = env.setups[0].snd_start

    # Eight messages of 200 bytes against a window of 450, so most wait when the drain starts
    for _ in range(8):
        env.send_message(0, env.random_payload(200))
    await env.msg_src.wait()
    await ClockCycles(dut.i_clk, 10)
    waiting = unsent(env, 0)
    assert waiting >= 4, f"only {waiting} messages waited for the window at the drain"
    resp = await send_command(env, Opcode.DRAIN, 0)
    assert resp == Resp.OKAY, f"DRAIN answered {resp}"
    drained = env.write_log[-1][0]
    state, generation, _ = await read_state(env, 0)
    assert state == State.DRAINING and generation == 1, f"STATE {state}, generation {generation} after DRAIN"

    # A draining connection takes no new message; the other connection carries on
    env.send_message(0, env.random_payload(64))
    env.send_message(0, env.random_payload(64), spec=True)
    env.send_message(1, env.random_payload(64))
    await env.msg_src.wait()
    await wait_state(env, 0, (State.CLOSED, State.FAILED), 40000)
    await env.quiesce()
    change = await deltas(env, before, names)
    assert change[Counter.MSG_DROP_CONN] == 2, f"{change[Counter.MSG_DROP_CONN]} messages to the draining connection dropped"
    assert change[Counter.MSG_ACCEPTED] == 9 and change[Counter.MSG_ACKED] == 9, f"accepted and acknowledged: {change}"
    assert change[Counter.MSG_DISCARDED_ABORT] == change[Counter.MSG_DISCARDED_FAILED] == 0
    state, generation, _ = await read_state(env, 0)
    assert state == State.CLOSED and generation == 1, f"STATE {state}, generation {generation} after the drain"
    assert await irq_status(env) >> Irq.DRAIN_ENDED & 1, "IRQ_STATUS bit 4 not set by the end of the drain"

    # The close comes in the first tick in which the buffer is empty, and the last release follows the last ACK
    rises = irq.since(drained)
    assert rises, "o_irq did not rise at the end of the drain"
    tick = close_tick(env, 0, rises[0])
    last = max(acked)
    latest = model.tick_after(0, last + RX_LAG + RELEASE_LAG - 1)
    env.log.info("lifecycle: drain from cycle %d, last ACK %d, closed at tick %d (latest %d)", drained, last, tick, latest)
    assert last <= tick <= latest, f"drain closed at tick {tick}, last ACK in cycle {last}, first tick with room {latest}"

    # The sequence fields keep their values, and the connection's segments now go to the host stream
    fields = await read_fields(env, 0)
    end = (start + 8 * 200) & MASK32
    assert fields[ConnReg.SND_UNA] == fields[ConnReg.SND_NXT] == fields[ConnReg.SND_GNT] == end, (
        f"sequence fields after the drain {[hex(v) for v in fields.values()]}, expected {end:#010x}"
    )
    p0 = peer.conns[0]
    frame = peer.segment(p0, p0.snd_nxt, bytes(10))
    retire_peer(env, 0)
    env.receive(frame)
    await env.quiesce()
    change = await deltas(env, before, names)
    assert change[Counter.RX_HOST_FRAMES] == 1, "a segment of the closed connection did not go to the host stream"
    await conservation(env, held=0, label="after the drain")

    # An idle connection closes in its first tick after the DRAIN takes effect
    await clear_irq(env)
    resp = await send_command(env, Opcode.DRAIN, 1)
    assert resp == Resp.OKAY
    drained = env.write_log[-1][0]
    await wait_state(env, 1, (State.CLOSED,), 2000)
    await ClockCycles(dut.i_clk, 8)
    rises = irq.since(drained)
    assert rises, "o_irq did not rise at the end of the idle drain"
    tick = close_tick(env, 1, rises[0])
    assert tick in (model.tick_after(1, drained - 1), model.tick_after(1, drained)), (
        f"idle drain from cycle {drained} closed at tick {tick}, not the first tick of connection 1"
    )
    retire_peer(env, 1)
    await env.quiesce()
    await env.check_registers()
    await conservation(env, held=0, label="after the idle drain")
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def drain_fails_at_retry_limit(dut):
    """A drain whose peer never answers ends in failure at the retry limit, and the messages are discarded."""
    env = Env(dut, seed=202)
    await env.start(connections=1, irq_enable=irq_bits(Irq.FAILED, Irq.DRAIN_ENDED))
    await set_timers(env, 1, 1, 2)
    env.start_peer()
    env.verdicts.policy = lambda index: (True, env.model.verdict_latency)
    irq = IrqWatch(env)
    model = env.model
    names = (Counter.MSG_ACCEPTED, Counter.MSG_ACKED, Counter.MSG_DISCARDED_FAILED, Counter.TX_RETRANSMIT_FRAMES,
             Counter.TIMEOUTS)
    before = await read_counters(env, names)

    # The peer is gone, so nothing is acknowledged
    retire_peer(env, 0)
    for length, spec in ((64, False), (100, False), (16, True), (256, False)):
        env.send_message(0, env.random_payload(length), spec=spec)
    await env.msg_src.wait()
    conn = model.conns[0]
    await env.wait_for(lambda: (conn.snd_nxt - conn.snd_una) & MASK32 == 436)
    resp = await send_command(env, Opcode.DRAIN, 0)
    assert resp == Resp.OKAY
    drained = env.write_log[-1][0]
    # Timeouts of 1, 2 and 2 ticks with a backoff limit of 1, and the third expiry passes the retry limit of 2
    state = await wait_state(env, 0, (State.FAILED, State.CLOSED), 12 * 256)
    assert state == State.FAILED, f"the drain ended in state {state}, not failed"
    await env.quiesce()
    change = await deltas(env, before, names)
    env.log.info("lifecycle: drain failed with %s", {k.name: v for k, v in change.items()})
    assert change[Counter.MSG_DISCARDED_FAILED] == 4 and change[Counter.MSG_ACKED] == 0, f"ends: {change}"
    assert change[Counter.TX_RETRANSMIT_FRAMES] == 8, f"{change[Counter.TX_RETRANSMIT_FRAMES]} retransmissions, not two go-backs of four"
    status = await irq_status(env)
    assert status >> Irq.FAILED & 1 and not status >> Irq.DRAIN_ENDED & 1, f"IRQ_STATUS {status:#x} after a failed drain"
    rises = irq.since(drained)
    assert rises, "o_irq did not rise at the failure"
    close_tick(env, 0, rises[0])
    await conservation(env, held=0, label="after the failed drain")

    # OPEN takes a failed connection back
    await set_timers(env, 1406, 6, 8)
    peer_conn = await reopen(env, 0)
    state, generation, _ = await read_state(env, 0)
    assert state == State.ESTABLISHED and generation == 2
    env.send_message(0, env.random_payload(80))
    await env.quiesce()
    assert bytes(peer_conn.accepted) == bytes(model.conns[0].sent_bytes) and len(peer_conn.accepted) == 80
    await env.check_registers()
    await conservation(env, held=0, label="after the reopen")
    env.finish()


# ABORT


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def abort_in_flight(dut):
    """ABORT with a frame on the wire, messages queued, a message arriving and verdicts outstanding."""
    stall = MacStall()
    env = Env(dut, seed=203, mac_ready=stall)
    await env.start(connections=2)
    env.start_peer()
    tap = FrameTap(env)
    model = env.model
    env.verdicts.hold = True
    lead = await write_lead(env)
    names = (Counter.MSG_ACCEPTED, Counter.MSG_DROP_CONN, Counter.MSG_DISCARDED_ABORT, Counter.MSG_CANCELLED,
             Counter.MSG_ACKED, Counter.VERDICT_PASS, Counter.VERDICT_CANCEL, Counter.TX_ABORTED_FRAMES)
    before = await read_counters(env, names)

    # A 256-byte frame starts 16 cycles after its first beat; the MAC stalls it after four beats
    first = env.cycle + 30
    stall.hold(first + 20, first + 400)
    placed = [
        (env.message_frame(0, env.random_payload(256)), first),
        (env.message_frame(0, env.random_payload(64)), first + 20),
        (env.message_frame(0, env.random_payload(64)), first + 24),
        (env.message_frame(0, env.random_payload(64), spec=True), first + 28),
        (env.message_frame(0, env.random_payload(64), spec=True), first + 32),
    ]
    await send_messages_at(env, placed)
    arriving = first + 60
    abort = cocotb.start_soon(command_at(env, Opcode.ABORT, 0, arriving + 6, lead))
    await env.send_at(env.message_frame(0, env.random_payload(256), spec=True), arriving)
    resp, aborted = await abort
    assert resp == Resp.OKAY, f"ABORT answered {resp}"
    assert arriving < aborted < arriving + 16, f"ABORT took effect in cycle {aborted}, outside the message from {arriving}"
    on_wire = [f for f in tap.of(0) if f[0] < aborted]
    assert not on_wire, "the first frame ended before the abort"
    assert env.monitor.mac_tx.data is not None, "no frame on the MAC stream at the abort"
    state, generation, _ = await read_state(env, 0)
    assert state == State.CLOSED and generation == 1

    # The verdicts of the three speculative messages are still taken, and the next one binds to connection 1
    stall.clear()
    for _ in range(3):
        await drive_verdict(env, env.cycle + 2, True)
    env.send_message(1, env.random_payload(64), spec=True)
    await env.msg_src.wait()
    await drive_verdict(env, env.cycle + 2, False)
    env.send_message(1, env.random_payload(64))
    env.verdicts.hold = False
    await env.quiesce()
    change = await deltas(env, before, names)
    env.log.info("lifecycle: abort %s", {k.name: v for k, v in change.items()})
    frames = tap.of(0, aborted - 1)
    assert frames and all(f[4] for f in frames) and len(frames) <= 2, (
        f"frames of the aborted connection after the abort: {[(f[0], f[2], f[4]) for f in frames]}"
    )
    assert change[Counter.MSG_DISCARDED_ABORT] == 5, f"{change[Counter.MSG_DISCARDED_ABORT]} messages discarded, not 5"
    assert change[Counter.MSG_DROP_CONN] == 1, "the message in progress was not dropped"
    assert change[Counter.MSG_ACCEPTED] == 7 and change[Counter.MSG_ACKED] == 1 and change[Counter.MSG_CANCELLED] == 1
    assert change[Counter.VERDICT_PASS] == 3 and change[Counter.VERDICT_CANCEL] == 1
    aborted_frames = sum(f[4] for f in tap.frames)
    assert change[Counter.TX_ABORTED_FRAMES] == aborted_frames, f"TX_ABORTED_FRAMES counted {change[Counter.TX_ABORTED_FRAMES]}, {aborted_frames} seen"
    good = [f for f in tap.of(1, aborted) if not f[4] and f[3].payload_length]
    assert len(good) == 1, f"connection 1 sent {len(good)} good message frames, expected only the ordinary one"
    await conservation(env, held=0, label="after the abort")

    # Reopened with the same setup, the next message takes SND_START
    retire_peer(env, 0)
    since = env.cycle
    peer_conn = await reopen(env, 0)
    env.send_message(0, env.random_payload(100))
    await env.quiesce()
    sent = [f for f in tap.of(0, since) if not f[4] and f[3].payload_length]
    assert sent and sent[0][3].seq == env.setups[0].snd_start, "the first message after the reopen does not carry SND_START"
    assert len(peer_conn.accepted) == 100
    await env.check_registers()
    await conservation(env, held=0, label="after the reopen")
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def peer_reset_with_frame_on_wire(dut):
    """A RST at rcv_nxt while a frame of its connection is on the wire: the frame aborts and the messages are discarded."""
    stall = MacStall()
    env = Env(dut, seed=204, mac_ready=stall)
    await env.start(connections=2, irq_enable=irq_bits(Irq.PEER_RESET))
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    model = env.model
    names = (Counter.MSG_ACCEPTED, Counter.MSG_DISCARDED_RESET, Counter.RX_RESETS, Counter.MSG_ACKED,
             Counter.MSG_DROP_CONN, Counter.RX_HOST_FRAMES, Counter.VERDICT_PASS)
    env.send_message(0, env.random_payload(64))
    await env.quiesce()
    before = await read_counters(env, names)
    env.verdicts.hold = True

    first = env.cycle + 30
    stall.hold(first + 19, first + 500)
    placed = [
        (env.message_frame(0, env.random_payload(256)), first),
        (env.message_frame(0, env.random_payload(64)), first + 20),
        (env.message_frame(0, env.random_payload(64), spec=True), first + 24),
    ]
    await send_messages_at(env, placed)
    p0 = peer.conns[0]
    rst = peer.segment(p0, p0.snd_nxt, flags="R", ack=0)
    last = await receive_at(env, rst, first + 40)
    await ClockCycles(dut.i_clk, 10)
    assert env.monitor.mac_tx.data is not None, "no frame on the MAC stream at the reset"
    state, generation, _ = await read_state(env, 0)
    assert state == State.RESET and generation == 1, f"STATE {state} after the RST"
    retire_peer(env, 0)
    stall.clear()
    await drive_verdict(env, env.cycle + 2, True)
    env.verdicts.hold = False

    # After the reset, messages are dropped and segments go to the host stream
    env.send_message(0, env.random_payload(64))
    env.receive(peer.segment(p0, p0.snd_nxt, bytes(20)))
    await env.quiesce()
    change = await deltas(env, before, names)
    env.log.info("lifecycle: peer reset %s", {k.name: v for k, v in change.items()})
    frames = tap.of(0, last)
    assert frames and all(f[4] for f in frames), f"frames of the reset connection: {[(f[0], f[2], f[4]) for f in frames]}"
    assert change[Counter.RX_RESETS] == 1 and change[Counter.MSG_DISCARDED_RESET] == 3, f"{change}"
    assert change[Counter.MSG_ACKED] == 0 and change[Counter.VERDICT_PASS] == 1
    assert change[Counter.MSG_DROP_CONN] == 1 and change[Counter.RX_HOST_FRAMES] == 1
    assert await irq_status(env) >> Irq.PEER_RESET & 1, "IRQ_STATUS bit 5 not set by the peer's reset"
    await conservation(env, held=0, label="after the peer reset")

    # OPEN takes a reset connection back
    peer_conn = await reopen(env, 0)
    env.send_message(0, env.random_payload(30))
    await env.quiesce()
    assert len(peer_conn.accepted) == 30 and model.conns[0].generation == 2
    await env.check_registers()
    await conservation(env, held=0, label="after the reopen")
    env.finish()


# REOPEN


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reopen_ignores_old_generation(dut):
    """ABORT and OPEN while an old frame, an old segment with an ACK and an old verdict are in flight."""
    stall = MacStall()
    env = Env(dut, seed=205, mac_ready=stall)
    await env.start(connections=2)
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    model = env.model
    lead = await write_lead(env)
    conf = env.setups[0]
    names = (Counter.MSG_ACCEPTED, Counter.MSG_DISCARDED_ABORT, Counter.MSG_CANCELLED, Counter.MSG_ACKED,
             Counter.RX_DELIVERED, Counter.VERDICT_PASS, Counter.VERDICT_CANCEL)

    for offset in (-3, 0, 2, 30):
        before = await read_counters(env, names)
        generation = model.conns[0].generation
        env.verdicts.hold = True
        p0 = peer.conns[0]

        # A message sent good and not acknowledged
        env.send_message(0, env.random_payload(64))
        conn = model.conns[0]
        await env.wait_for(lambda: (conn.snd_nxt - conn.snd_una) & MASK32 == 64)

        # A 256-byte message whose frame the MAC holds on the wire, and a speculative one behind it
        first = env.cycle + 30
        stall.hold(first + 18, first + 1000)
        await send_messages_at(env, [
            (env.message_frame(0, env.random_payload(256)), first),
            (env.message_frame(0, env.random_payload(64), spec=True), first + 16),
        ])

        # A 1,400-byte segment that acknowledges the first message with a new window, classified before the abort
        p0.window = 0x1234
        segment = peer.data_segment(p0, 1400)
        segment_beats = -(-len(segment) // 16)
        aborted = first + 140
        opened = aborted + lead + 4
        arrival = cocotb.start_soon(receive_at(env, segment, opened + offset - segment_beats + 1))
        resp, aborted = await command_at(env, Opcode.ABORT, 0, aborted, lead)
        assert resp == Resp.OKAY
        resp = await send_command(env, Opcode.OPEN, 0)
        assert resp == Resp.OKAY
        opened = env.write_log[-1][0]
        peer_conn = fresh_peer(env, 0)
        last = await arrival
        assert last - segment_beats + 3 < aborted, "the old segment was not classified before the abort"
        env.log.info("lifecycle: reopen, old segment last beat %d cycles from OPEN, ABORT %d before", last - opened, opened - aborted)

        # The old frame ends after the reopen, and the old verdict comes after it too
        await ClockCycles(dut.i_clk, 10)
        stall.clear()
        await drive_verdict(env, env.cycle + 2, True)
        await ClockCycles(dut.i_clk, 60)
        old = [f for f in tap.of(0, opened) if f[0] < opened]
        assert old and all(f[4] for f in old), f"old frames ending after the reopen: {[(f[0], f[2], f[4]) for f in old]}"
        fields = await read_fields(env, 0)
        expected = {
            ConnReg.SND_UNA: conf.snd_start,
            ConnReg.SND_NXT: conf.snd_start,
            ConnReg.SND_GNT: conf.snd_start,
            ConnReg.RCV_NXT: conf.rcv_start,
            ConnReg.SND_WND: conf.window << conf.scale,
        }
        wrong = {reg.name: hex(fields[reg]) for reg in expected if fields[reg] != expected[reg]}
        assert not wrong, f"offset {offset}: the reopened connection took old events: {wrong}"
        stray = [f for f in tap.of(0, opened) if f[0] > opened and not f[4]]
        assert not stray, f"offset {offset}: the reopened connection sent frames with nothing to send: {describe_frames(stray)}"

        # The new generation: a cancelled speculative message, then an ordinary one that takes SND_START
        since = env.cycle
        env.send_message(0, env.random_payload(64), spec=True)
        await env.msg_src.wait()
        await drive_verdict(env, env.cycle + 2, False)
        env.verdicts.hold = False
        env.send_message(0, env.random_payload(48))
        env.receive(peer.data_segment(peer_conn, 120))
        await env.wait_for(lambda: model.conns[0].snd_nxt == (conf.snd_start + 48) & MASK32)
        await ClockCycles(dut.i_clk, 10)
        env.receive(peer.ack_segment(peer_conn))
        await env.quiesce()
        sent = [f for f in tap.of(0, since) if not f[4] and f[3].payload_length]
        assert sent and sent[0][3].seq == conf.snd_start, f"offset {offset}: first new message not at SND_START"
        change = await deltas(env, before, names)
        env.log.info("lifecycle: reopen round %d: %s", offset, {k.name: v for k, v in change.items()})
        assert change[Counter.MSG_DISCARDED_ABORT] == 3, f"offset {offset}: {change}"
        assert change[Counter.MSG_CANCELLED] == 1 and change[Counter.MSG_ACCEPTED] == 5
        assert change[Counter.RX_DELIVERED] == 1, f"offset {offset}: the old segment's data was delivered"
        assert model.conns[0].generation == (generation + 1) & 3
        state, shown, _ = await read_state(env, 0)
        assert state == State.ESTABLISHED and shown == (generation + 1) & 3
        await conservation(env, held=0, label=f"after reopen round {offset}")
    await env.check_registers()
    env.finish()


# COMMANDS IN THE WRONG STATE


async def refused(env, opcode, c, name):
    state_before = await read_state(env, c) if c < env.connections else None
    resp = await send_command(env, opcode, c)
    assert resp == Resp.SLVERR, f"{name}: {opcode.name} of connection {c} answered {resp}, not SLVERR"
    if state_before is not None:
        state_after = await read_state(env, c)
        assert state_after[:2] == state_before[:2], f"{name}: a refused {opcode.name} changed STATE"


async def accepted(env, opcode, c, name):
    resp = await send_command(env, opcode, c)
    assert resp == Resp.OKAY, f"{name}: {opcode.name} of connection {c} answered {resp}, not OKAY"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def commands_in_wrong_states(dut):
    """DRAIN, ABORT and OPEN in each state, with partial strobes and above CONNECTIONS."""
    env = Env(dut, seed=206)
    await env.start(connections=3)
    env.start_peer()
    peer = env.peer
    model = env.model
    never = 3

    # Never opened
    await refused(env, Opcode.DRAIN, never, "closed")
    await refused(env, Opcode.ABORT, never, "closed")
    if env.connections < 32:
        for opcode in (Opcode.OPEN, Opcode.DRAIN, Opcode.ABORT):
            await refused(env, opcode, env.connections, "above CONNECTIONS")

    # Established, then draining with a message outstanding
    peer.ack_delay = (HELD, HELD)
    env.send_message(0, env.random_payload(64))
    await env.wait_for(lambda: model.conns[0].snd_nxt != model.conns[0].snd_una)
    for strobe in (0x7, 0xE, 0x0):
        resp = await env.write_strobe(Reg.COMMAND, Opcode.DRAIN | 0 << 8, strobe)
        assert resp == Resp.SLVERR, f"DRAIN with strobe {strobe:#x} answered {resp}"
    state, _, _ = await read_state(env, 0)
    assert state == State.ESTABLISHED, "a DRAIN without all strobes took effect"
    await accepted(env, Opcode.DRAIN, 0, "established")
    await refused(env, Opcode.DRAIN, 0, "draining")
    await refused(env, Opcode.OPEN, 0, "draining")
    resp = await env.write(conn_address(0, ConnReg.REMOTE_IP), 0x0A0B0C0D)
    assert resp == Resp.SLVERR, f"setup write to a draining connection answered {resp}"
    resp = await env.write_strobe(Reg.COMMAND, Opcode.ABORT | 0 << 8, 0x3)
    assert resp == Resp.SLVERR
    assert (await read_state(env, 0))[0] == State.DRAINING
    await accepted(env, Opcode.ABORT, 0, "draining")

    # Closed by an abort
    await refused(env, Opcode.DRAIN, 0, "closed after ABORT")
    await refused(env, Opcode.ABORT, 0, "closed after ABORT")
    retire_peer(env, 0)
    await env.quiesce()
    peer.ack_delay = (0, 20)
    await reopen(env, 0)

    # Reset by the peer
    p1 = peer.conns[1]
    await receive_at(env, peer.segment(p1, p1.snd_nxt, flags="R", ack=0), env.cycle + 10)
    await ClockCycles(dut.i_clk, 20)
    assert (await read_state(env, 1))[0] == State.RESET
    retire_peer(env, 1)
    await refused(env, Opcode.DRAIN, 1, "reset")
    await refused(env, Opcode.ABORT, 1, "reset")
    await reopen(env, 1)

    # Failed at the retry limit
    await set_timers(env, 1, 0, 0)
    retire_peer(env, 2)
    env.send_message(2, env.random_payload(20))
    await wait_state(env, 2, (State.FAILED,), 4 * 256)
    await refused(env, Opcode.DRAIN, 2, "failed")
    await refused(env, Opcode.ABORT, 2, "failed")
    await set_timers(env, 1406, 6, 8)
    await reopen(env, 2)
    for c in range(3):
        state, generation, _ = await read_state(env, c)
        assert state == State.ESTABLISHED and generation == 2, f"connection {c}: STATE {state}, generation {generation}"
        env.send_message(c, env.random_payload(40))
    await env.quiesce()
    await env.check_registers()
    counters = await conservation(env, held=0, label="after the commands")
    assert counters[Counter.MSG_DISCARDED_ABORT] == 1
    env.finish()
