import cocotb
from cocotb.triggers import ClockCycles

from model.packets import MASK32, internet_checksum
from model.registers import ConnReg, Counter, Irq, State
from tb.env import Env, budget_ns
from tb.lifecycle import (
    describe_frames,
    ALL_IRQ,
    FrameTap,
    clear_irq,
    conservation,
    irq_bits,
    irq_status,
    read_counters,
    read_fields,
    read_state,
    reopen,
    retire_peer,
)
from test_meets import HELD, receive_at, release
from test_review import answer_bound

BUDGET_CYCLES = 250000
ROW_COUNTERS = (
    Counter.RX_FRAMES,
    Counter.RX_APP_SEGMENTS,
    Counter.RX_HOST_FRAMES,
    Counter.RX_DROP_APP_ROOM,
    Counter.RX_DROP_HOST_ROOM,
    Counter.RX_BAD_CHECKSUM,
    Counter.RX_BAD_FCS,
    Counter.RX_DELIVERED,
    Counter.RX_TRUNCATED,
    Counter.RX_OVERSIZE,
)
ANSWER_COUNTERS = (
    Counter.RX_CHALLENGES,
    Counter.RX_RESETS,
    Counter.RX_FINS,
    Counter.RX_DELIVERED,
    Counter.RX_TRIMMED,
    Counter.RX_OUT_OF_ORDER,
    Counter.RX_OLD,
    Counter.RX_BAD_CHECKSUM,
    Counter.RX_BAD_FCS,
)


def patched(frame, offset, value, fix_ip=True):
    """The frame with bytes replaced from offset on, and its IP header checksum made good again."""
    data = bytearray(frame)
    data[offset : offset + len(value)] = value
    if fix_ip:
        data[24:26] = b"\0\0"
        data[24:26] = internet_checksum(bytes(data[14:34])).to_bytes(2, "big")
    return bytes(data)


class HostBeats:
    """Beats of each frame taken on the host receive stream, counted at the ports."""

    def __init__(self, env):
        self.env = env
        self.frames = []
        self.count = 0
        env.cycle_hooks.append(self.hook)

    def hook(self, t):
        d = self.env.dut
        if self.env.in_reset or not (int(d.o_host_rx_tvalid.value) and int(d.i_host_rx_tready.value)):
            return
        self.count += 1
        if int(d.o_host_rx_tlast.value):
            self.frames.append(self.count)
            self.count = 0


async def deltas(env, before, names):
    after = await read_counters(env, names)
    return {k: after[k] - before[k] for k in names}


async def error_row(env, tap, name, frames, expected, bits, host_beats=None, hosts=None):
    """Frames that must leave connection 0 as it was: the counters, IRQ_STATUS and host frames they give."""
    await clear_irq(env)
    before = await read_counters(env, ROW_COUNTERS)
    fields = await read_fields(env, 0)
    state = await read_state(env, 0)
    apps = len(env.app_log)
    sent = len(tap.of(0))
    hosts_before = len(hosts.frames) if hosts is not None else 0
    for frame, fcs_bad in frames:
        env.receive(frame, fcs_bad)
    await env.mac_rx_src.wait()
    await env.quiesce()
    change = await deltas(env, before, ROW_COUNTERS)
    want = {k: expected.get(k, 0) for k in ROW_COUNTERS}
    want[Counter.RX_FRAMES] = len(frames)
    wrong = {k.name: (change[k], want[k]) for k in ROW_COUNTERS if change[k] != want[k]}
    assert not wrong, f"{name}: counters (seen, expected) {wrong}"
    status = await irq_status(env)
    assert status == irq_bits(*bits), f"{name}: IRQ_STATUS {status:#x}, expected {irq_bits(*bits):#x}"
    assert await read_fields(env, 0) == fields and await read_state(env, 0) == state, f"{name}: connection 0 changed"
    assert len(env.app_log) == apps, f"{name}: bytes were delivered on the app stream"
    assert len(tap.of(0)) == sent, f"{name}: the engine answered with a frame"
    if host_beats is not None:
        got = hosts.frames[hosts_before:]
        assert got == host_beats, f"{name}: host frames of {got} beats, expected {host_beats}"
    env.log.info("rxerrors: %s done", name)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def receive_error_rows(dut):
    """Each row of the receive errors table alone, with its counters and interrupt status bits."""
    env = Env(dut, seed=301)
    await env.start(connections=2, irq_enable=ALL_IRQ)
    env.start_peer()
    tap = FrameTap(env)
    hosts = HostBeats(env)
    peer = env.peer
    p0 = peer.conns[0]
    env.receive(peer.data_segment(p0, 30))
    await env.quiesce()

    payload = bytes(range(200))
    good = peer.segment(p0, p0.snd_nxt, payload)
    largest = peer.segment(p0, p0.snd_nxt, bytes(1460))
    pure = peer.segment(p0, p0.snd_nxt)
    arp = peer.arp_request(p0.mac, p0.ip, p0.engine_ip)
    bad_ip = patched(good, 22, bytes([good[22] ^ 1]), fix_ip=False)
    bad_tcp = patched(good, 100, bytes([good[100] ^ 0x40]), fix_ip=False)
    segment = {Counter.RX_APP_SEGMENTS: 1}
    host = {Counter.RX_HOST_FRAMES: 1}
    rows = [
        ("IP header checksum", [(bad_ip, False)], {**segment, Counter.RX_BAD_CHECKSUM: 1}, [Irq.RX_ERROR], None),
        ("TCP checksum", [(bad_tcp, False)], {**segment, Counter.RX_BAD_CHECKSUM: 1}, [Irq.RX_ERROR], None),
        ("FCS mark", [(good, True)], {**segment, Counter.RX_BAD_FCS: 1}, [Irq.RX_ERROR], None),
        ("FCS mark and bad checksum", [(bad_tcp, True)], {**segment, Counter.RX_BAD_FCS: 1}, [Irq.RX_ERROR], None),
        ("truncated in the payload", [(good[:154], False)],
         {**segment, Counter.RX_BAD_CHECKSUM: 1, Counter.RX_TRUNCATED: 1}, [Irq.RX_ERROR], None),
        ("truncated in the TCP header", [(pure[:50], False)],
         {**segment, Counter.RX_BAD_CHECKSUM: 1, Counter.RX_TRUNCATED: 1}, [Irq.RX_ERROR], None),
        ("segment over 95 beats", [(largest + bytes(22), False)],
         {**segment, Counter.RX_BAD_CHECKSUM: 1, Counter.RX_OVERSIZE: 1}, [Irq.RX_ERROR], None),
        ("host frame over 95 beats", [(arp[:12] + b"\x88\xb5" + bytes(1586), False)],
         {**host, Counter.RX_OVERSIZE: 1}, [Irq.RX_ERROR], [95]),
        ("host frame with the FCS mark", [(arp, True)], {**host, Counter.RX_BAD_FCS: 1}, [Irq.RX_ERROR], [4]),
        ("IHL 6", [(peer.segment(p0, p0.snd_nxt, bytes(8), ip_options=True), False)], host, [], None),
        ("more fragments", [(peer.segment(p0, p0.snd_nxt, bytes(8), fragment=True), False)], host, [], None),
        ("fragment offset", [(patched(good, 20, b"\x40\x05"), False)], host, [], None),
        ("TCP options", [(patched(good, 46, b"\x60"), False)], host, [], None),
        ("UDP", [(patched(good, 23, b"\x11"), False)], host, [], None),
        ("IP total length 39", [(patched(pure, 16, (39).to_bytes(2, "big")), False)], host, [], None),
        ("IP total length 1,501", [(patched(largest, 16, (1501).to_bytes(2, "big")) + b"\x00", False)], host, [], [95]),
    ]
    for name, frames, expected, bits, host_beats in rows:
        await error_row(env, tap, name, frames, expected, bits, host_beats, hosts)

    # No room in the app FIFO: the third largest segment is dropped while the app stream is stalled
    await clear_irq(env)
    before = await read_counters(env, ROW_COUNTERS)
    env.app_sink.pause = True
    for _ in range(3):
        env.receive(peer.data_segment(p0, 1460))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 60)
    change = await deltas(env, before, ROW_COUNTERS)
    assert change[Counter.RX_DROP_APP_ROOM] == 1 and change[Counter.RX_DROP_HOST_ROOM] == 0, f"app room: {change}"
    assert await irq_status(env) == irq_bits(Irq.RX_ROOM), "app room drop: IRQ_STATUS is not bit 2 alone"
    env.app_sink.pause = False
    await env.quiesce()

    # No room in the host FIFO: nine ARP frames fit beside room for a largest frame, the tenth does not
    await clear_irq(env)
    before = await read_counters(env, ROW_COUNTERS)
    env.host_rx_sink.pause = True
    for _ in range(10):
        env.receive(arp)
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 60)
    change = await deltas(env, before, ROW_COUNTERS)
    assert change[Counter.RX_DROP_HOST_ROOM] == 1 and change[Counter.RX_DROP_APP_ROOM] == 0, f"host room: {change}"
    assert await irq_status(env) == irq_bits(Irq.RX_ROOM), "host room drop: IRQ_STATUS is not bit 2 alone"
    env.host_rx_sink.pause = False
    await env.quiesce()
    change = await deltas(env, before, ROW_COUNTERS)
    assert change[Counter.RX_HOST_FRAMES] == 9
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def room_drop_keeps_ack_and_window(dut):
    """A good segment dropped for room still advances snd_una and sets the window; its data waits for a resend."""
    env = Env(dut, seed=302)
    await env.start(connections=1, irq_enable=ALL_IRQ)
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    model = env.model
    names = ROW_COUNTERS + (Counter.ACKS, Counter.MSG_ACKED)

    # Two largest segments fill the app FIFO while its stream is stalled
    env.app_sink.pause = True
    for _ in range(2):
        env.receive(peer.data_segment(p0, 1460))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 20)
    for length in (64, 100):
        env.send_message(0, env.random_payload(length))
    conn = model.conns[0]
    await env.wait_for(lambda: (conn.snd_nxt - conn.snd_una) & MASK32 == 164)
    await ClockCycles(dut.i_clk, 20)
    p0.ack_due = None
    await clear_irq(env)
    before = await read_counters(env, names)
    rcv_nxt = (await read_fields(env, 0))[ConnReg.RCV_NXT]

    # A third one carries the ACK of both messages and a new window, and finds no room
    p0.window = 0x3000
    last = await receive_at(env, peer.data_segment(p0, 1460), env.cycle + 10)
    await ClockCycles(dut.i_clk, 40)
    fields = await read_fields(env, 0)
    change = await deltas(env, before, names)
    assert change[Counter.RX_DROP_APP_ROOM] == 1, f"the third segment was not dropped for room: {change}"
    assert fields[ConnReg.SND_UNA] == fields[ConnReg.SND_NXT], "the ACK of a segment dropped for room was lost"
    assert fields[ConnReg.SND_WND] == 0x3000 << env.setups[0].scale, f"window {fields[ConnReg.SND_WND]:#x} not taken"
    assert fields[ConnReg.RCV_NXT] == rcv_nxt, "the data of a segment dropped for room was accepted"
    assert change[Counter.ACKS] == 1 and change[Counter.MSG_ACKED] == 2, f"{change}"
    assert await irq_status(env) == irq_bits(Irq.RX_ROOM)
    # The dropped data sets the pending ACK, answered at once with the older rcv_nxt
    answers = [f for f in tap.of(0, last) if not f[4] and f[3].payload_length == 0]
    assert answers and answers[0][3].ack == rcv_nxt, "no ACK answered the segment dropped for room"

    # A bad segment dropped for room changes nothing
    before_bad = await read_fields(env, 0)
    p0.window = 0x2000
    frame = bytearray(peer.resend_segment(p0, rcv_nxt, 600))
    frame[120] ^= 0x11
    await receive_at(env, bytes(frame), env.cycle + 10)
    await ClockCycles(dut.i_clk, 40)
    assert await read_fields(env, 0) == before_bad, "a bad segment dropped for room changed the connection"
    p0.window = 0x3000

    env.app_sink.pause = False
    await ClockCycles(dut.i_clk, 200)
    # The peer resends what was dropped when its timer runs out
    await release(env)
    await env.quiesce()
    await env.check_registers()
    await conservation(env, held=0, label="after the room drops")
    env.finish()


# RST, SYN AND FIN


async def answered_once(env, tap, c, frame, name, bound, answer, fcs_bad=False):
    """One segment to an idle connection; answer is the ACK number of the single pure ACK expected, or None."""
    start = env.cycle
    await env.mac_rx_src.wait()
    env.receive(frame, fcs_bad)
    await env.mac_rx_src.wait()
    await ClockCycles(env.dut.i_clk, 4)
    last = env.rx_log[-1][1]
    await ClockCycles(env.dut.i_clk, bound + 40)
    frames = tap.of(c, start)
    if answer is None:
        assert not frames, f"{name}: {len(frames)} frames answer a segment that needs none"
        return None
    assert len(frames) == 1, f"{name}: frames {describe_frames(frames)} after the segment's last beat in cycle {last}, expected one pure ACK"
    first, _, end, segment, abort = frames[0]
    assert not abort and segment.payload_length == 0 and segment.ack == answer, (
        f"{name}: frame with ack {segment.ack:#010x} and {segment.payload_length} bytes, expected a pure ACK of {answer:#010x}"
    )
    assert first > last and end - last <= bound, f"{name}: answer from cycle {first} to {end}, segment ended {last}"
    return first - last


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def rst_and_syn(dut):
    """RST at and around rcv_nxt and at the window's edges, SYN anywhere, and a RST that fails its checks."""
    window = 0x2000
    env = Env(dut, seed=303)
    await env.start(connections=2, irq_enable=ALL_IRQ, rcv_window=window)
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    p0 = peer.conns[0]
    model = env.model
    bound = answer_bound(env)
    env.receive(peer.data_segment(p0, 50))
    await env.quiesce()
    rcv = model.conns[0].rcv_nxt

    def rst(offset, flags="R", payload=b""):
        return peer.segment(p0, (rcv + offset) & MASK32, payload, flags=flags, ack=0 if "A" not in flags else None)

    rows = [
        ("RST at rcv_nxt + 1", rst(1), rcv, 1),
        ("RST at rcv_nxt + W - 1", rst(window - 1), rcv, 1),
        ("RST at rcv_nxt + W", rst(window), None, 0),
        ("RST at rcv_nxt - 1", rst(-1), None, 0),
        ("RST at rcv_nxt + 2^31", rst(1 << 31), None, 0),
        ("RST and ACK at rcv_nxt + 100", rst(100, "RA"), rcv, 1),
        ("SYN at rcv_nxt", rst(0, "S"), rcv, 1),
        ("SYN and ACK far ahead", rst(0x40000000, "SA"), rcv, 1),
        ("SYN with data at rcv_nxt", rst(0, "SA", bytes(20)), rcv, 1),
        ("SYN behind rcv_nxt", rst(-5000, "S"), rcv, 1),
    ]
    for name, frame, answer, challenges in rows:
        before = await read_counters(env, ANSWER_COUNTERS)
        await answered_once(env, tap, 0, frame, name, bound, answer)
        change = await deltas(env, before, ANSWER_COUNTERS)
        assert change[Counter.RX_CHALLENGES] == challenges and change[Counter.RX_RESETS] == 0, f"{name}: {change}"
        assert change[Counter.RX_DELIVERED] == 0
        state, _, _ = await read_state(env, 0)
        fields = await read_fields(env, 0)
        assert state == State.ESTABLISHED and fields[ConnReg.RCV_NXT] == rcv, f"{name}: STATE {state}"

    # A RST at rcv_nxt that fails its checksum or carries the FCS mark is discarded
    broken = bytearray(rst(0))
    broken[50] ^= 0x08
    for name, frame, fcs_bad in (("RST with a bad checksum", bytes(broken), False), ("RST with the FCS mark", rst(0), True)):
        before = await read_counters(env, ANSWER_COUNTERS)
        await answered_once(env, tap, 0, frame, name, bound, None, fcs_bad)
        change = await deltas(env, before, ANSWER_COUNTERS)
        assert change[Counter.RX_RESETS] == 0 and change[Counter.RX_BAD_CHECKSUM] + change[Counter.RX_BAD_FCS] == 1
        assert (await read_state(env, 0))[0] == State.ESTABLISHED, f"{name}: the connection was reset"
    await env.check_registers()

    # The RST exactly at rcv_nxt resets the connection and discards the message it holds
    peer.ack_delay = (HELD, HELD)
    env.send_message(0, env.random_payload(64))
    conn = model.conns[0]
    await env.wait_for(lambda: conn.snd_nxt != conn.snd_una)
    await clear_irq(env)
    before = await read_counters(env, ANSWER_COUNTERS + (Counter.MSG_DISCARDED_RESET,))
    await receive_at(env, rst(0), env.cycle + 10)
    await ClockCycles(dut.i_clk, 20)
    retire_peer(env, 0)
    change = await deltas(env, before, ANSWER_COUNTERS + (Counter.MSG_DISCARDED_RESET,))
    assert change[Counter.RX_RESETS] == 1 and change[Counter.MSG_DISCARDED_RESET] == 1, f"{change}"
    state, generation, _ = await read_state(env, 0)
    assert state == State.RESET and generation == 1
    assert await irq_status(env) == irq_bits(Irq.PEER_RESET), "IRQ_STATUS is not bit 5 alone after the reset"
    peer.ack_delay = (0, 20)
    await env.quiesce()
    await reopen(env, 0)
    env.send_message(0, env.random_payload(10))
    await env.quiesce()
    await env.check_registers()
    await conservation(env, held=0, label="after the RST")
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def fin_rows(dut):
    """FIN in order with and without data, retransmitted, out of order, and data after a FIN."""
    env = Env(dut, seed=304)
    await env.start(connections=3, irq_enable=ALL_IRQ)
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    model = env.model
    bound = answer_bound(env)
    p0, p1, p2 = (peer.conns[c] for c in range(3))
    for p in (p0, p1, p2):
        env.receive(peer.data_segment(p, 20))
    await env.quiesce()

    # FIN without data at rcv_nxt on connection 1
    await clear_irq(env)
    before = await read_counters(env, ANSWER_COUNTERS)
    rcv = model.conns[1].rcv_nxt
    fin = peer.fin_segment(p1)
    await answered_once(env, tap, 1, fin, "FIN at rcv_nxt", bound, (rcv + 1) & MASK32)
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_FINS] == 1, f"FIN: {change}"
    state, _, word = await read_state(env, 1)
    assert state == State.ESTABLISHED and word >> 9 & 1, f"STATE {word:#x} after a FIN, FIN received not set"
    assert (await read_fields(env, 1))[ConnReg.RCV_NXT] == (rcv + 1) & MASK32
    assert await irq_status(env) == irq_bits(Irq.PEER_FIN), "IRQ_STATUS is not bit 7 alone after a FIN"

    # The FIN again, then data after it: each answered with the same ACK, nothing delivered
    before = await read_counters(env, ANSWER_COUNTERS)
    await answered_once(env, tap, 1, fin, "FIN retransmitted", bound, (rcv + 1) & MASK32)
    late = peer.segment(p1, p1.snd_nxt, bytes(30))
    await answered_once(env, tap, 1, late, "data after the FIN", bound, (rcv + 1) & MASK32)
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_FINS] == 0 and change[Counter.RX_DELIVERED] == 0, f"after the FIN: {change}"
    assert change[Counter.RX_OUT_OF_ORDER] == 0, f"in-order data after the FIN counted as out of order: {change}"
    assert (await read_fields(env, 1))[ConnReg.RCV_NXT] == (rcv + 1) & MASK32

    # The engine still sends on a connection whose peer has closed
    env.send_message(1, env.random_payload(90))
    await env.quiesce()
    assert len(p1.accepted) == 90, "a message after the peer's FIN was not sent"

    # FIN with data in order on connection 2
    before = await read_counters(env, ANSWER_COUNTERS)
    rcv = model.conns[2].rcv_nxt
    data = bytes(range(40))
    frame = peer.fin_segment(p2, data)
    await answered_once(env, tap, 2, frame, "FIN with data", bound, (rcv + 41) & MASK32)
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_FINS] == 1 and change[Counter.RX_DELIVERED] == 1, f"FIN with data: {change}"
    assert env.app_log[-1][2] == 2 and env.app_log[-1][3] == data, "the data of a FIN segment was not delivered"

    # FIN out of order on connection 0: a duplicate ACK and no FIN received
    before = await read_counters(env, ANSWER_COUNTERS)
    rcv = model.conns[0].rcv_nxt
    ahead = peer.segment(p0, (p0.snd_nxt + 100) & MASK32, bytes(10), flags="FPA")
    await answered_once(env, tap, 0, ahead, "FIN out of order", bound, rcv)
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_FINS] == 0 and change[Counter.RX_OUT_OF_ORDER] == 1, f"FIN out of order: {change}"
    assert not (await read_state(env, 0))[2] >> 9 & 1
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def out_of_order_and_old(dut):
    """An out-of-order segment gets a duplicate ACK at once; a partly old one is trimmed; a wholly old one is answered."""
    env = Env(dut, seed=305)
    await env.start(connections=1, irq_enable=ALL_IRQ)
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    peer.retransmit_timeout = 1 << 30
    p0 = peer.conns[0]
    model = env.model
    env.receive(peer.data_segment(p0, 200))
    await env.quiesce()
    rcv = model.conns[0].rcv_nxt

    # Out of order: the segment's effect is seen within five cycles and an idle engine's grant needs three
    before = await read_counters(env, ANSWER_COUNTERS)
    ahead = peer.segment(p0, (p0.snd_nxt + 300) & MASK32, bytes(50))
    delay = await answered_once(env, tap, 0, ahead, "out of order", 5 + 3 + 20, rcv)
    env.log.info("rxerrors: duplicate ACK starts %d cycles after the out-of-order segment", delay)
    assert delay <= 8, f"the duplicate ACK started {delay} cycles after the segment's last beat, not at once"
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_OUT_OF_ORDER] == 1 and change[Counter.RX_DELIVERED] == 0

    # Partly old: 30 old bytes, then 100 new ones
    before = await read_counters(env, ANSWER_COUNTERS)
    start = (p0.snd_nxt - 30) & MASK32
    peer.data_segment(p0, 100)
    frame = peer.resend_segment(p0, start, 130)
    env.receive(frame)
    await env.quiesce()
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_TRIMMED] == 1 and change[Counter.RX_DELIVERED] == 1, f"trimmed: {change}"
    assert env.app_log[-1][3] == bytes(p0.stream[-100:]), "the trimmed segment did not deliver its new bytes alone"
    rcv = model.conns[0].rcv_nxt
    assert (await read_fields(env, 0))[ConnReg.RCV_NXT] == rcv == p0.snd_nxt

    # Wholly old: one pure ACK of rcv_nxt (test_review.e3_old_segments_answered covers the rest)
    before = await read_counters(env, ANSWER_COUNTERS)
    await answered_once(env, tap, 0, peer.resend_segment(p0, (rcv - 50) & MASK32, 50), "wholly old", answer_bound(env), rcv)
    change = await deltas(env, before, ANSWER_COUNTERS)
    assert change[Counter.RX_OLD] == 1 and change[Counter.RX_DELIVERED] == 0
    await env.quiesce()
    await env.check_registers()
    env.finish()
