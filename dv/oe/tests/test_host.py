import random

import cocotb
from cocotb.triggers import ClockCycles

from model.packets import BEAT_BYTES, beats
from model.registers import HOST_RX_BAD_FCS, HOST_RX_CUT, HOST_TX_BEATS, Counter
from tb.env import Env, budget_ns, random_pauses

BUDGET_CYCLES = 150000
CUT_BEATS = 95


class HostLog:
    """The mark the model expects on each host receive frame, in order of delivery."""

    def __init__(self, env):
        self.marks = []
        env.subscribers.append(self.event)

    def event(self, kind, item, cycle):
        if kind == "host_rx":
            self.marks.append((len(item.data), item.mark))


def host_frame_of(env, rng, size):
    """A TCP frame to a port no connection uses, of exactly size bytes, so it goes to the host stream."""
    conn = env.peer.conns[0]
    frame = env.peer.foreign_tcp(conn, max(0, size - 54))
    return bytes(frame[:size]) if len(frame) >= size else bytes(frame) + bytes(rng.randrange(256) for _ in range(size - len(frame)))


async def delivered(env):
    """Wait until every host frame the model expects has left on the host stream."""
    await env.wait_for(lambda: not env.model.host_expected and env.mac_rx_src.idle())
    await ClockCycles(env.dut.i_clk, 2)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def receive_marks(dut):
    """Host frames with and without the FCS mark, up to and past 95 beats, back to back and with the host stream
    stalled: the mark is on the last beat only, bit 1 on a cut frame with bit 0 clear."""
    env = Env(dut, seed=401)
    rng = random.Random(401)
    await env.start(connections=1)
    model = env.model
    log = HostLog(env)
    peer = env.peer
    p0 = peer.conns[0]

    sent_cut = 0

    def receive(frame, fcs_bad):
        nonlocal sent_cut
        sent_cut += beats(len(frame)) > CUT_BEATS
        env.receive(frame, fcs_bad=fcs_bad)

    # Single frames of each size class, with and without the FCS mark, host stream ready
    sizes = [60, 64, 200, 1514, CUT_BEATS * BEAT_BYTES, CUT_BEATS * BEAT_BYTES + 1, 1600, 2000]
    for size in sizes:
        for fcs_bad in (False, True):
            receive(host_frame_of(env, rng, size), fcs_bad)
            await delivered(env)

    # Bursts of short frames back to back, marks mixed, with the host stream stalled at random. A burst stays
    # within the room that a frame of the largest size leaves in the host FIFO.
    env.backpressure(host=random_pauses(random.Random(402), 0.6))
    for burst in range(16):
        for k in range(3):
            frame = peer.arp_request(p0.mac, p0.ip, p0.engine_ip) if k != 1 else host_frame_of(env, rng, rng.randint(61, 80))
            receive(frame, (burst + k) % 2 == 1)
        await delivered(env)

    # Long frames one at a time under the stall, then a cut frame followed at once by a short one
    for size, fcs_bad in ((1200, True), (1520, False), (1700, True)):
        receive(host_frame_of(env, rng, size), fcs_bad)
        await delivered(env)
    env.outputs_ready()
    for fcs_bad in (True, False):
        receive(host_frame_of(env, rng, 1800), fcs_bad)
        receive(peer.arp_request(p0.mac, p0.ip, p0.engine_ip), not fcs_bad)
        await delivered(env)

    await env.quiesce()
    await env.check_registers()
    marks = [mark for _, mark in log.marks]
    cut = [length for length, mark in log.marks if mark & HOST_RX_CUT]
    env.log.info(
        "host receive marks: %d frames, %d with the FCS mark, %d cut, %d plain",
        len(marks), marks.count(HOST_RX_BAD_FCS), len(cut), marks.count(0),
    )
    assert marks.count(HOST_RX_BAD_FCS) >= 15 and marks.count(0) >= 15 and len(cut) >= 8, "too few frames of a kind"
    assert model.counters[Counter.RX_DROP_HOST_ROOM] == 0, "a host frame was dropped for room"
    oversize = await env.read_counter(Counter.RX_OVERSIZE)
    assert oversize == sent_cut, f"RX_OVERSIZE reads {oversize}, {sent_cut} frames were over 95 beats"
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def transmit_discards(dut):
    """Host transmit frames over 95 beats are discarded and counted in TX_HOST_DISCARDS, back to back with other
    host frames and messages, with and without gaps from the host and stalls on the MAC: the others go out whole."""
    env = Env(dut, seed=403)
    rng = random.Random(403)
    await env.start(connections=1)
    env.start_peer()
    limit = HOST_TX_BEATS * BEAT_BYTES
    lengths = [60, limit + 1, limit, limit + 1, 17, 3000, 1514, limit + 16, limit + 17, 64, limit - 1, 2500, 42]
    discarded = 0
    for phase in range(3):
        if phase == 1:
            env.host_tx_src.set_pause_generator(random_pauses(random.Random(404), 0.4))
        if phase == 2:
            env.backpressure(mac=random_pauses(random.Random(405), 0.3))
        for length in lengths:
            env.host_frame(bytes([0xFF] * 6) + bytes(rng.randrange(256) for _ in range(length - 6)))
            discarded += beats(length) > HOST_TX_BEATS
            if rng.random() < 0.4:
                env.send_message(0, env.random_payload(rng.randint(1, 256)))
        await env.host_tx_src.wait()
        await env.quiesce()
    await env.check_registers()
    read = await env.read_counter(Counter.TX_HOST_DISCARDS)
    sent = 3 * len(lengths) - discarded
    assert read == discarded, f"TX_HOST_DISCARDS reads {read}, {discarded} frames were over 95 beats"
    assert env.model.counters[Counter.TX_HOST_FRAMES] == sent, f"{env.model.counters[Counter.TX_HOST_FRAMES]} host frames sent, expected {sent}"
    env.finish()
