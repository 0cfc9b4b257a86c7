import random

import cocotb
from cocotb.triggers import ClockCycles

from model.packets import MASK32
from model.registers import VERDICTS, Counter, Irq
from tb.env import Env, budget_ns, random_pauses

BUDGET_CYCLES = 120000


async def settle(env):
    await env.quiesce()
    await env.check_registers()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def message_drops(dut):
    """Every message check, each followed by a good message that must still go out."""
    env = Env(dut, seed=11)
    await env.start(connections=min(env.connections, 4) - 1)
    env.verdicts.policy = lambda index: (True, 14)
    env.start_peer()
    closed = min(env.connections, 4) - 1
    counters = env.model.counters
    cases = [
        ("length 0", env.message_frame(0, b"", length=0, beats_sent=1), Counter.MSG_DROP_LENGTH),
        ("length 0 over three beats", env.message_frame(0, bytes(40), length=0), Counter.MSG_DROP_LENGTH),
        ("length 257", env.message_frame(0, bytes(257)), Counter.MSG_DROP_LENGTH),
        ("length 511", env.message_frame(0, bytes(32), length=511), Counter.MSG_DROP_LENGTH),
        ("closed connection", env.message_frame(closed, bytes(20)), Counter.MSG_DROP_CONN),
        ("short", env.message_frame(0, bytes(64), length=80), Counter.MSG_DROP_SHORT),
        ("long", env.message_frame(0, bytes(64), length=40), Counter.MSG_DROP_LONG),
        ("long by one beat", env.message_frame(1, bytes(64), length=48), Counter.MSG_DROP_LONG),
        ("one-beat long", env.message_frame(1, bytes(32), length=16), Counter.MSG_DROP_LONG),
        ("speculative short", env.message_frame(2 % closed, bytes(32), spec=True, length=100), Counter.MSG_DROP_SHORT),
        ("speculative closed", env.message_frame(closed, bytes(32), spec=True), Counter.MSG_DROP_CONN),
    ]
    if env.connections < 32:
        cases.append(("connection above the table", env.message_frame(31, bytes(20)), Counter.MSG_DROP_CONN))
    for name, frame, counter in cases:
        before = list(counters)
        await env.msg_src.send(frame)
        env.send_message(0, env.random_payload(64))
        await settle(env)
        if counters[counter] != before[counter] + 1:
            raise AssertionError(f"{name}: {counter.name} did not count the drop")
        if counters[Counter.MSG_ACCEPTED] != before[Counter.MSG_ACCEPTED] + 1:
            raise AssertionError(f"{name}: the message after the drop was not accepted")
        env.log.info("drop case %s done", name)

    # Gaps, placed before every beat of a long message and after the first beat of a speculative one
    for gap_beat in (1, 2, 8, 15):
        start = env.cycle + 5
        aborted = counters[Counter.TX_ABORTED_FRAMES]
        await env.send_at(env.message_frame(1, env.random_payload(256)), start, gaps={gap_beat: 1})
        env.send_message(1, env.random_payload(64))
        await settle(env)
        if gap_beat == 15:
            # On an idle engine the frame starts in cycle 16, so it was granted before the gap in cycle 15.
            assert counters[Counter.TX_ABORTED_FRAMES] == aborted + 1, "a message dropped after its grant left no aborted frame"
    await env.send_at(env.message_frame(0, env.random_payload(200), spec=True), env.cycle + 5, gaps={1: 3})
    await settle(env)
    assert counters[Counter.MSG_DROP_GAP] == 5, "gaps were not all counted"
    assert env.model.irq_status >> Irq.MSG_DROPPED & 1

    # Room: fill one connection while the peer holds back its acknowledgements
    env.peer.ack_delay = (3000, 3000)
    rng = random.Random(12)
    sent = 0
    while not counters[Counter.MSG_DROP_ROOM] and sent < 2 * env.send_buffer // 16:
        env.send_message(2 % closed, env.random_payload(rng.choice([256, 200, 64])))
        await env.msg_src.wait()
        await ClockCycles(dut.i_clk, 2)
        sent += 1
    assert counters[Counter.MSG_DROP_ROOM], "no room drop with the acknowledgements held back"
    env.peer.ack_delay = (0, 20)
    await settle(env)
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def verdict_queue_full(dut):
    """VERDICTS speculative messages without verdicts stop the message input until a verdict arrives."""
    env = Env(dut, seed=13)
    await env.start()
    env.start_peer()
    env.verdicts.policy = lambda index: (index % 3 != 0, 1 << 30)
    for k in range(VERDICTS + 4):
        env.send_message(k % env.connections, env.random_payload(16), spec=True)
    await ClockCycles(dut.i_clk, 40 * VERDICTS)
    held = env.model.spec_held_low()
    assert held == VERDICTS, f"{held} speculative messages taken without verdicts, not {VERDICTS}"
    assert not env.msg_src.idle() and int(dut.o_msg_tready.value) == 0, "the message input is not stopped"
    env.verdicts.policy = lambda index: (index % 3 != 0, 1)
    env.verdicts.forget()
    await env.quiesce()
    await env.check_registers()
    assert env.model.counters[Counter.MSG_ACCEPTED] == VERDICTS + 4
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def receive_room_drops(dut):
    """The app FIFO holds 32 segments or two largest ones, the host FIFO nine short frames, with the streams stalled."""
    env = Env(dut, seed=14)
    await env.start(connections=2)
    env.start_peer()
    peer = env.peer
    p0, p1 = peer.conns[0], peer.conns[1]
    counters = env.model.counters

    env.app_sink.pause = True
    for _ in range(40):
        env.receive(peer.data_segment(p0, 1))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 200)
    assert counters[Counter.RX_DROP_APP_ROOM] == 8, f"{counters[Counter.RX_DROP_APP_ROOM]} segments dropped, not 8"
    env.app_sink.pause = False
    await env.quiesce()

    env.app_sink.pause = True
    for _ in range(4):
        env.receive(peer.data_segment(p1, 1460))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 200)
    assert counters[Counter.RX_DROP_APP_ROOM] == 10, "the third and fourth largest segments were not dropped"
    env.app_sink.pause = False
    await env.quiesce()

    env.host_rx_sink.pause = True
    for _ in range(11):
        env.receive(peer.arp_request(p0.mac, p0.ip, p0.engine_ip))
    # Exchange traffic still flows while the host stream is stalled.
    for _ in range(6):
        env.receive(peer.data_segment(p0, 700))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 300)
    assert counters[Counter.RX_DROP_HOST_ROOM] == 2, f"{counters[Counter.RX_DROP_HOST_ROOM]} host frames dropped, not 2"
    assert counters[Counter.RX_DROP_APP_ROOM] == 10, "segments were dropped while the host stream was stalled"
    env.host_rx_sink.pause = False
    await env.quiesce()
    await env.check_registers()
    assert env.model.irq_status >> Irq.RX_ROOM & 1
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def receive_errors(dut):
    """Bad checksums, the FCS mark, challenged SYN and RST, frames for the host, an ACK above snd_nxt, and a FIN."""
    env = Env(dut, seed=15)
    await env.start(connections=2)
    env.start_peer()
    peer = env.peer
    p0 = peer.conns[0]
    counters = env.model.counters

    def good(size):
        payload = bytes(random.Random(size).randrange(256) for _ in range(size))
        return peer.segment(p0, p0.snd_nxt, payload), payload

    frame, _ = good(30)
    broken = bytearray(frame)
    broken[60] ^= 1
    env.receive(broken)
    broken = bytearray(frame)
    broken[22] ^= 1
    env.receive(broken)
    env.receive(frame, fcs_bad=True)
    # An RST past rcv_nxt inside the receive window and a SYN are challenged; neither moves the connection.
    env.receive(peer.segment(p0, p0.snd_nxt + 1, bytes(30), flags="R"))
    env.receive(peer.segment(p0, p0.snd_nxt, bytes(30), flags="SA"))
    env.receive(peer.segment(p0, p0.snd_nxt, bytes(30), ip_options=True))
    env.receive(peer.segment(p0, p0.snd_nxt, bytes(30), fragment=True))
    env.receive(peer.foreign_tcp(p0, 100))
    wrong_mac = bytearray(frame)
    wrong_mac[0] ^= 0x80
    env.receive(wrong_mac)
    env.receive(peer.segment(p0, p0.snd_nxt, bytes(30), ack=(p0.rcv_nxt + 5000) & MASK32))
    await env.quiesce()

    # The window follows the newest segment only (SND.WL1 and SND.WL2)
    env.receive(peer.segment(p0, p0.snd_nxt, b"", window=1000))
    env.receive(peer.segment(p0, (p0.snd_nxt - 5) & MASK32, b"", window=2000))
    await env.quiesce()
    assert env.model.conns[0].snd_wnd == 1000 << env.setups[0].scale
    await env.check_registers()
    assert counters[Counter.RX_BAD_CHECKSUM] == 2
    assert counters[Counter.RX_BAD_FCS] == 1
    assert counters[Counter.RX_CHALLENGES] == 2
    assert counters[Counter.RX_DELIVERED] == 0, "a bad or ignored segment delivered bytes"
    assert counters[Counter.RX_HOST_FRAMES] == 4
    env.receive(peer.data_segment(p0, 30))
    await env.quiesce()
    await env.check_registers()
    assert counters[Counter.RX_DELIVERED] == 1

    # A FIN with data in order delivers the data and takes one more sequence number, which the engine
    # acknowledges; the data of a later segment is not delivered.
    fin = bytes(range(40))
    seq = p0.snd_nxt
    p0.stream += fin
    p0.snd_nxt = (p0.snd_nxt + len(fin) + 1) & MASK32
    env.receive(peer.segment(p0, seq, fin, flags="FPA"))
    await env.quiesce()
    assert env.app_bytes.get(0, b"")[-len(fin):] == fin, "the data of a FIN segment was not delivered"
    assert env.model.conns[0].rcv_nxt == p0.snd_nxt, "the FIN took no sequence number"
    env.receive(peer.segment(p0, p0.snd_nxt, bytes(20)))
    await env.quiesce()
    await env.check_registers()
    assert counters[Counter.RX_FINS] == 1
    assert counters[Counter.RX_DELIVERED] == 2
    assert env.model.irq_status >> Irq.PEER_FIN & 1
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def host_stall_keeps_segments_flowing(dut):
    """With the host stream stalled for long, host frames are dropped for room while segments at full rate are not."""
    env = Env(dut, seed=16)
    rng = random.Random(16)
    await env.start(connections=2)
    env.start_peer()
    peer = env.peer
    peer.back_to_back = True
    env.host_rx_sink.pause = True
    p0, p1 = peer.conns[0], peer.conns[1]
    for k in range(200):
        if k % 10 == 0:
            peer.queue("host", peer.arp_request(p0.mac, p0.ip, p0.engine_ip))
        conn = p0 if k % 2 else p1
        peer.queue("app", peer.data_segment(conn, rng.choice([6, 1460, rng.randint(6, 1460)])))
    await env.wait_for(lambda: not peer.outbox and env.mac_rx_src.idle())
    await ClockCycles(dut.i_clk, 200)
    counters = env.model.counters
    assert counters[Counter.RX_DROP_APP_ROOM] == 0, "segments were dropped while the host stream was stalled"
    assert counters[Counter.RX_DROP_HOST_ROOM] == 20 - 9, "host frames were not dropped for room"
    env.host_rx_sink.pause = False
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def host_transmit(dut):
    """Host frames go out byte for byte and gapless whatever the host's gaps; those over 95 beats are discarded."""
    env = Env(dut, seed=17)
    rng = random.Random(17)
    await env.start(connections=1)
    env.start_peer()
    env.host_tx_src.set_pause_generator(random_pauses(random.Random(18), 0.5))
    lengths = [60, 1520, 1521, 42, 1514, 2300, 17, 64, 2048]
    for length in lengths:
        env.host_frame(bytes([0xFF] * 6) + bytes(rng.randrange(256) for _ in range(length - 6)))
        if rng.random() < 0.5:
            env.send_message(0, env.random_payload(rng.randint(1, 256)))
    await env.host_tx_src.wait()
    await env.quiesce()
    await env.check_registers()
    sent = sum(1 for length in lengths if length <= 1520)
    assert env.model.counters[Counter.TX_HOST_FRAMES] == sent, "host frames over 95 beats were not discarded alone"
    env.finish()
