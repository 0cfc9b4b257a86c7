import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.engine import PENDING_SET
from model.packets import HEADER_BYTES, beats, seq_diff
from model.registers import STATE_ACK_OWED, STATE_PENDING_ACK, ConnReg, Counter, Opcode, Resp, conn_address
from tb.env import Env, StallWindow, budget_ns
from tb.lifecycle import fresh_peer, send_command
from test_meets import HELD, receive_at, send_messages_at
from test_recovery import frames, open_connection, start_engine, wait_or_fail
from test_review import answer_bound

BUDGET_CYCLES = 200000
RX_VISIBLE = 5  # cycles from a segment's last beat until the scheduler sees its pending ACK, at most
OWED_BITS = STATE_PENDING_ACK | STATE_ACK_OWED


# CANCELS AND FRAMES ON THE WIRE


class CancelOnWire:
    """Cancels the oldest speculative message at the second beat of each message frame, so every such frame is
    granted before its verdict and ends with the abort mark. Only connection 0 sends speculative messages."""

    def __init__(self, env, on_frame=None):
        self.env = env
        self.on_frame = on_frame
        self.due = 0
        self.given = 0
        self.frames = []  # (first beat, expected end, payload bytes) of each message frame seen
        env.verdicts.hold = True
        env.cycle_hooks.append(self.hook)
        cocotb.start_soon(self.run())

    def hook(self, t):
        env = self.env
        model = env.model
        if model.verdicts_in > self.given:
            self.due -= model.verdicts_in - self.given
            self.given = model.verdicts_in
        dut = env.dut
        watch = env.monitor.mac_tx
        if not (int(dut.o_mac_tx_tvalid.value) and int(dut.i_mac_tx_tready.value)):
            return
        if watch.data is None or len(watch.data) != 32:
            return
        # The destination MAC tells connection 0, and the IP total length in the second beat tells a message frame
        # from a header-only one.
        total = int.from_bytes(watch.data[16:18], "big")
        if total <= 40 or int.from_bytes(watch.data[0:6], "big") != env.setups[0].remote_mac:
            return
        first = watch.first
        end = first + beats(HEADER_BYTES + total - 40) - 1
        self.frames.append((first, end, total - 40))
        self.due += 1
        if self.on_frame is not None:
            self.on_frame(t, first, end)

    async def run(self):
        dut = self.env.dut
        model = self.env.model
        while True:
            await RisingEdge(dut.i_clk)
            if model.in_reset:
                self.due = 0
                self.given = 0
                dut.i_verdict_valid.value = 0
                continue
            want = self.due > 0 and model.verdicts_in < len(model.spec_entries)
            dut.i_verdict_pass.value = 0
            dut.i_verdict_valid.value = int(want)


class FrameLog:
    """Every frame of the engine with its kind, abort mark and acknowledgement number, and every segment that sets
    a pending ACK with rcv_nxt after it."""

    def __init__(self, env):
        self.frames = []  # (end, kind, connection, abort, ack)
        self.segments = []  # (last beat, connection, rcv_nxt)
        self.env = env
        env.subscribers.append(self.event)

    def event(self, kind, item, cycle):
        if kind == "tx_ack":
            self.frames.append((cycle, "ack", item[0], False, item[1].ack))
        elif kind == "tx_message":
            m, segment, abort = item[0], item[1], item[2]
            self.frames.append((cycle, "message", m.conn, abort, segment.ack))
        elif kind == "tx_retransmit":
            m, segment, abort = item[0], item[1], item[2]
            self.frames.append((cycle, "retransmit", m.conn, abort, segment.ack))
        elif kind == "tx_probe":
            self.frames.append((cycle, "probe", item[0], False, item[1].ack))
        elif kind == "tx_old":
            self.frames.append((cycle, "old", item[0], item[2], item[1].ack))
        elif kind == "pending_set":
            self.segments.append((cycle, item, self.env.model.conns[item].rcv_nxt))

    def of(self, c):
        return [f for f in self.frames if f[2] == c]

    def owed_after_aborts(self, c):
        """For each aborted frame of c that ended with a segment unanswered since at least RX_VISIBLE cycles, the
        frame that follows it: (aborted end, rcv_nxt owed, next frame or None)."""
        result = []
        own = self.of(c)
        for index, (end, kind, _, abort, _) in enumerate(own):
            if not abort:
                continue
            owed = None
            for last, conn, rcv_nxt in self.segments:
                if conn != c or last + RX_VISIBLE > end:
                    continue
                answered = any(
                    last < e <= end and not a and seq_diff(ack, rcv_nxt) >= 0 for e, _, _, a, ack in own[:index]
                )
                if not answered:
                    owed = rcv_nxt if owed is None or seq_diff(rcv_nxt, owed) > 0 else owed
            if owed is not None:
                result.append((end, owed, own[index + 1] if index + 1 < len(own) else None))
        return result


def check_aborts_before_answers(log, c):
    """At most one aborted frame of c ends from RX_VISIBLE cycles after a segment's last beat to the good frame that
    carries its acknowledgement; returns the largest count."""
    own = log.of(c)
    largest = 0
    for last, conn, rcv_nxt in log.segments:
        if conn != c:
            continue
        aborted = 0
        for end, kind, _, abort, ack in own:
            if end <= last:
                continue
            if not abort and seq_diff(ack, rcv_nxt) >= 0:
                break
            aborted += abort and end >= last + RX_VISIBLE
        largest = max(largest, aborted)
        assert aborted <= 1, (
            f"connection {c}: {aborted} aborted frames between the segment ending in cycle {last} and its acknowledgement"
        )
    return largest


def check_owed_answers(log, c):
    """Each aborted frame that ended while an ACK was owed is followed by a good frame that carries it."""
    cases = log.owed_after_aborts(c)
    for end, owed, following in cases:
        assert following is not None, f"connection {c}: no frame after the aborted frame ending in cycle {end}"
        f_end, kind, _, abort, ack = following
        assert not abort and seq_diff(ack, owed) >= 0, (
            f"connection {c}: the aborted frame ending in cycle {end} owed ack {owed:#010x}, and the next frame "
            f"({kind} ending in cycle {f_end}, abort {int(abort)}) carries {ack:#010x}"
        )
    return cases


async def read_owed(env, c):
    """STATE bits 8 and 14 of c as read, and as the model holds them."""
    value, _ = await env.read(conn_address(c, ConnReg.STATE))
    conn = env.model.conns[c]
    return value & OWED_BITS, conn.state_word() & OWED_BITS


# TESTS


async def cancelled_frames(dut, seed, others):
    """Speculative messages of connection 0, each cancelled once its frame is on the wire, with peer data placed
    around the aborted frames' ends. With others, connections 1 to 3 send ordinary messages beside them, host
    frames wait to take turns with connection frames, and the MAC stalls for a few cycles after some of the aborted
    frames, so the next grant of connection 0 comes later and finds its next message eligible."""
    stall = StallWindow()
    env = Env(dut, seed=seed, mac_ready=stall if others else None)
    rng = random.Random(seed)
    count = min(4, env.connections) if others else 1
    await env.start(connections=count, verdict_latency=12)
    model = env.model
    peer = env.peer
    p0 = peer.conns[0]
    env.acks.bound = answer_bound(env)
    log = FrameLog(env)
    offsets = [-14, -9, -6, -5, -4, -3, -2, -1, 0, 1, 2, 4, None]
    placed = []  # (offset asked, last beat minus the aborted frame's end)
    state = dict(sent=0, next_offset=0)

    async def place(end, offset):
        # Placed only on an idle input and only while the first beat is still ahead, so no other frame moves it.
        first = end + offset - 3
        if not env.mac_rx_src.idle() or first - 1 <= env.cycle:
            return
        last = await receive_at(env, peer.data_segment(p0, rng.randint(1, 10)), first)
        placed.append((offset, last - end))

    def on_frame(t, first, end):
        feasible = [o for o in offsets if o is None or end + o - 3 >= t + 3]
        offset = feasible[state["next_offset"] % len(feasible)]
        state["next_offset"] += 1
        if offset is not None:
            cocotb.start_soon(place(end, offset))
        if others:
            stall.start = end + 1
            stall.cycles = rng.choice([0, 0, 2, 5, 9, 14])

    cancels = CancelOnWire(env, on_frame)
    rounds = 160
    lengths = [64, 256, 100, 16, 200]
    for k in range(rounds):
        # The next message arrives while the previous frame is on the wire, so it is eligible when that frame ends.
        await env.wait_for(lambda: len(cancels.frames) >= state["sent"] and env.msg_src.idle())
        if others:
            c = 1 + k % (count - 1)
            env.send_paced(c, env.random_payload(64))
            env.host_frame(bytes([0xFF] * 6) + env.random_payload(rng.randint(60, 300)))
            if k % 8 == 7 and env.mac_rx_src.idle():
                for c in range(1, count):
                    env.receive(peer.ack_segment(peer.conns[c]))
        env.send_message(0, env.random_payload(lengths[k % len(lengths)]), spec=True)
        state["sent"] += 1
        await ClockCycles(dut.i_clk, 1)
    await env.wait_for(lambda: len(cancels.frames) >= rounds)
    stall.start = None
    env.start_peer()
    peer.ack_delay = (0, 10)
    await env.quiesce()

    cases = check_owed_answers(log, 0)
    check_aborts_before_answers(log, 0)
    same_cycle = [p for p in placed if -1 <= p[1] <= 1]
    own = log.of(0)
    after_abort = [b for a, b in zip(own, own[1:]) if a[3] and b[1] == "ack"]
    env.log.info(
        "owed ACK: %d aborted frames, %d owed an ACK, %d pure ACKs right after an aborted frame, %d segments placed, "
        "%d within a cycle of an aborted frame's end, longest answer %d cycles",
        rounds, len(cases), len(after_abort), len(placed), len(same_cycle), max(env.acks.delays),
    )
    env.results["targets"] = [f"owed ACK answer delay: {max(env.acks.delays)} cycles (bound {env.acks.bound})"]
    assert model.counters[Counter.MSG_CANCELLED] == rounds, "every message must be cancelled"
    assert model.counters[Counter.TX_ABORTED_FRAMES] == rounds, "every message must leave one aborted frame"
    assert model.counters[Counter.LATE_VERDICT] == 0, "a cancel came too late for its frame"
    assert len(cases) >= rounds // 8, f"only {len(cases)} aborted frames owed an ACK"
    assert len(same_cycle) >= 10, f"only {len(same_cycle)} segments ended within a cycle of an aborted frame's end"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def cancelled_frames_with_peer_data(dut):
    """Connection 0 alone: each aborted frame that owes an ACK is followed by a frame carrying it."""
    await cancelled_frames(dut, 301, others=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def cancelled_frames_beside_other_traffic(dut):
    """As above, with other connections sending and MAC stalls after the aborted frames."""
    await cancelled_frames(dut, 304, others=True)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def owed_ack_in_state_and_after_close(dut):
    """An owed ACK held behind a stalled MAC shows in STATE bit 14, is not sent after an ABORT, and nothing is owed
    after the next OPEN: the first frame of the new generation is its message."""
    stall = StallWindow()
    env = Env(dut, seed=302, mac_ready=stall)
    await env.start(connections=1, verdict_latency=12)
    model = env.model
    p0 = env.peer.conns[0]
    log = FrameLog(env)
    placed = {}

    def on_frame(t, first, end):
        # The MAC stalls right after the aborted frame, so the owed ACK waits on the wire.
        if "end" not in placed:
            stall.start = end + 1
            stall.cycles = 2000
            placed["end"] = end

    cancels = CancelOnWire(env, on_frame)
    # A 256-byte message starts its frame 16 cycles after its first beat. The segment ends after the grant, so no
    # pure ACK goes ahead of the frame, and long enough before its end that the ACK is surely owed.
    first = env.cycle + 20
    segment = cocotb.start_soon(receive_at(env, env.peer.data_segment(p0, 8), first + 15))
    await send_messages_at(env, [(env.message_frame(0, env.random_payload(256), spec=True), first)])
    await segment
    await env.wait_for(lambda: "end" in placed and env.cycle > placed["end"] + 20)
    assert model.conns[0].owed == PENDING_SET, "the model does not owe an ACK after the aborted frame"
    seen, expected = await read_owed(env, 0)
    assert expected == OWED_BITS, f"model STATE bits {expected:#x}"
    assert seen == expected, f"STATE pending and owed bits {seen:#x} with the ACK owed, model {expected:#x}"

    # ABORT with the owed ACK held: it ends with the abort mark, and STATE shows nothing owed.
    await env.abort(0)
    seen, expected = await read_owed(env, 0)
    assert seen == expected == 0, f"STATE pending and owed bits {seen:#x} after ABORT, model {expected:#x}"
    # The OPEN reuses the setup registers, so the held frame of the old generation is still known by its ports.
    assert await send_command(env, Opcode.OPEN, 0) == Resp.OKAY
    opened = env.write_log[-1][0]
    fresh_peer(env, 0)
    seen, expected = await read_owed(env, 0)
    assert seen == expected == 0, f"STATE pending and owed bits {seen:#x} after OPEN, model {expected:#x}"
    stall.start = None
    await ClockCycles(dut.i_clk, 40)
    env.send_message(0, env.random_payload(48))
    env.start_peer()
    env.peer.ack_delay = (0, 10)
    await env.quiesce()

    # The held ACK, if it was granted before the ABORT, ends with the abort mark; the new generation sends its
    # message and no pure ACK.
    later = [f for f in log.of(0) if f[0] > opened]
    kinds = [(kind, abort) for _, kind, _, abort, _ in later]
    new = [k for k in kinds if k[0] != "old"]
    assert all(k == ("old", True) for k in kinds if k[0] == "old"), f"frames of connection 0 after the OPEN {kinds}"
    assert new == [("message", False)], f"frames of the new generation {new}, expected its message alone"
    assert len(cancels.frames) == 2, f"{len(cancels.frames)} message frames"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def retransmission_ahead_of_owed_ack(dut):
    """A speculative frame granted before an expiry and aborted after it, with a segment on the wire meanwhile: the
    go-back goes first, its frame carries the acknowledgement and clears the owed ACK, and the new message follows."""
    timeout = 2
    env = Env(dut, seed=303)
    await start_engine(env, timeout, verdict_latency=12)
    p0 = await open_connection(env, 0)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    model = env.model
    conn = model.conns[0]
    log = FrameLog(env)
    lost = env.random_payload(100)
    peer.engine_filter = lambda c, kind, seq, payload: kind == "new" and payload == lost
    env.send_message(0, lost)
    await wait_or_fail(env, lambda: len(frames(env, p0, ("new",))) == 1, 200, "the first message was not sent")
    await ClockCycles(dut.i_clk, 8)
    expiry = conn.timer.expire_low
    assert conn.timer.running and conn.timer.expire_high == expiry, (
        f"the timer's expiry is not known to one cycle ({conn.timer.expire_low} to {conn.timer.expire_high})"
    )

    # A 256-byte speculative frame is granted by expiry - 2 and ends 20 cycles after the expiry tick, so the
    # go-back is eligible at its end. The segment ends after the grant and well before the end.
    cancels = CancelOnWire(env)
    first = expiry - 15
    fresh = env.random_payload(32)
    spec = env.message_frame(0, env.random_payload(256), spec=True)
    segment = cocotb.start_soon(receive_at(env, peer.data_segment(p0, 6), first + 16))
    await send_messages_at(env, [(spec, first), (env.message_frame(0, fresh), first + 16)])
    await segment
    await wait_or_fail(env, lambda: fresh in p0.wire.values(), 400, "the new message was not sent")

    aborted = [f for f in log.of(0) if f[3]]
    assert len(aborted) == 1 and len(cancels.frames) >= 1, f"{len(aborted)} aborted frames"
    end = aborted[0][0]
    assert end >= expiry + 20, f"the speculative frame ended in cycle {end}, expiry tick {expiry}"
    owed = check_owed_answers(log, 0)
    assert owed, "the aborted frame owed no ACK"
    following = [(kind, abort) for e, kind, _, abort, _ in log.of(0) if e > end]
    assert following[:2] == [("retransmit", False), ("message", False)], (
        f"frames after the aborted one {following[:3]}, expected the retransmission and then the new message"
    )
    assert conn.owed != PENDING_SET, "the model still owes an ACK after the retransmission"

    peer.ack_delay = (0, 10)
    p0.ack_due = env.cycle + 1
    await env.quiesce()
    assert not any(kind == "ack" and e > end for e, kind, c, _, _ in log.frames if c == 0), (
        "a pure ACK was sent though the retransmission carried the acknowledgement"
    )
    assert await env.read_counter(Counter.TIMEOUTS) == 1
    await env.check_registers()
    env.finish()
