import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.packets import MASK32, beats
from model.registers import ConnReg, Counter, Opcode, Reg, Resp, State, command, conn_address
from tb.env import Env, budget_ns
from tb.lifecycle import (
    ALL_IRQ,
    FrameTap,
    conservation,
    read_counters,
    read_fields,
    retire_peer,
    send_command,
    set_timers,
)
from tb.traffic import messages
from test_meets import HELD, drive_verdict, peer_ack, receive_at, release

BUDGET_CYCLES = 250000


async def ready_bit(env, c):
    """o_conn_ready[c] in the settled phase of the next cycle."""
    await RisingEdge(env.dut.i_clk)
    await ReadOnly()
    bit = int(env.dut.o_conn_ready.value) >> c & 1
    await RisingEdge(env.dut.i_clk)
    return bit


# A CANCEL AND THE ACK OF THE MESSAGE BEFORE IT


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def cancel_meets_previous_ack(dut):
    """A cancel of B placed around the cycle in which the ACK of A, the message before it, is applied: both act."""
    env = Env(dut, seed=401)
    await env.start(connections=1, verdict_latency=12)
    env.start_peer()
    tap = FrameTap(env)
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    p0 = peer.conns[0]
    model = env.model
    conn = model.conns[0]
    env.verdicts.hold = True
    names = (Counter.MSG_CANCELLED, Counter.MSG_ACKED, Counter.ACKS, Counter.VERDICT_CANCEL)
    for verdict_at, granted in ((2, None), (8, True)):
        for offset in range(-8, 3):
            name = f"cancel {verdict_at} cycles after B's first beat, ACK of A ending {offset} cycles from it"
            before = await read_counters(env, names)
            env.send_message(0, env.random_payload(64))
            await env.wait_for(lambda: (conn.snd_nxt - conn.snd_una) & MASK32 == 64)
            await ClockCycles(dut.i_clk, 4)
            a_end = conn.snd_nxt
            p0.ack_due = None

            # B is speculative, so its frame starts 6 cycles after its first beat and is granted by cycle 3
            first = env.cycle + 30
            cancel = first + verdict_at
            ack = peer_ack(peer, p0, a_end, p0.window)
            arrival = cocotb.start_soon(receive_at(env, ack, cancel + offset - beats(len(ack)) + 1))
            verdict = cocotb.start_soon(drive_verdict(env, cancel, False))
            await env.send_at(env.message_frame(0, env.random_payload(64), spec=True), first)
            b = model.messages[-1]
            assert await verdict == cancel, f"{name}: cancel not transferred in its cycle"
            await arrival
            await ClockCycles(dut.i_clk, 40)
            frames = [f for f in tap.frames[-4:] if f[3] is not None and f[3].payload_length == 64 and f[0] > first]
            assert not any(not f[4] for f in frames), f"{name}: B ended good"
            if granted:
                assert len(frames) == 1 and frames[0][4], f"{name}: B granted before its cancel left no aborted frame"

            # C takes the sequence number B had, which is A's end
            since = env.cycle
            env.send_message(0, env.random_payload(32))
            await env.wait_for(lambda: conn.snd_nxt == (a_end + 32) & MASK32)
            sent = [f for f in tap.of(0, since) if not f[4] and f[3].payload_length == 32]
            assert len(sent) == 1 and sent[0][3].seq == a_end, f"{name}: C carries the wrong sequence number"
            await receive_at(env, peer_ack(peer, p0, conn.snd_nxt, p0.window), env.cycle + 10)
            p0.ack_due = None
            await ClockCycles(dut.i_clk, 40)
            change = {k: v - before[k] for k, v in (await read_counters(env, names)).items()}
            assert change[Counter.MSG_CANCELLED] == 1 and change[Counter.VERDICT_CANCEL] == 1, f"{name}: {change}"
            assert change[Counter.MSG_ACKED] == 2 and change[Counter.ACKS] == 2, f"{name}: {change}"
            assert b.verdict is False
            fields = await read_fields(env, 0)
            assert fields[ConnReg.SND_UNA] == fields[ConnReg.SND_NXT] == fields[ConnReg.SND_GNT] == (a_end + 32) & MASK32
    env.verdicts.hold = False
    await env.quiesce()
    await env.check_registers()
    await conservation(env, held=0, label="after the cancels")
    env.finish()


# A SEND BUFFER FILLED EXACTLY


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def send_buffer_filled_exactly(dut):
    """o_conn_ready with exactly 16 free words, none, 15, and with one descriptor left and none."""
    env = Env(dut, seed=402)
    await env.start(connections=2)
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (HELD, HELD)
    model = env.model
    words = env.send_buffer // 16
    start = env.setups[0].snd_start
    p0, p1 = peer.conns[0], peer.conns[1]
    drops = (await read_counters(env, (Counter.MSG_DROP_ROOM,)))[Counter.MSG_DROP_ROOM]

    async def fill(c, length, count):
        for _ in range(count):
            env.send_message(c, env.random_payload(length))
        await env.msg_src.wait()
        await ClockCycles(dut.i_clk, 30)

    async def dropped(c, expected):
        env.send_message(c, env.random_payload(1))
        await env.msg_src.wait()
        await ClockCycles(dut.i_clk, 10)
        count = (await read_counters(env, (Counter.MSG_DROP_ROOM,)))[Counter.MSG_DROP_ROOM]
        assert count == expected, f"MSG_DROP_ROOM {count}, expected {expected}"

    async def acknowledge(conn, ack):
        await receive_at(env, peer_ack(peer, conn, ack, conn.window), env.cycle + 10)
        conn.ack_due = None
        await ClockCycles(dut.i_clk, 60)

    # Words: 256-byte messages up to 16 free words, then the last one
    await fill(0, 256, words // 16 - 1)
    assert await ready_bit(env, 0) == 1, f"o_conn_ready[0] low with exactly 16 free words of {words}"
    await fill(0, 256, 1)
    assert await ready_bit(env, 0) == 0, "o_conn_ready[0] high with the send buffer full"
    await dropped(0, drops + 1)

    # The ACK of the first message frees 16 words; a one-word message leaves 15
    await acknowledge(p0, (start + 256) & MASK32)
    assert await ready_bit(env, 0) == 1, "o_conn_ready[0] low after 16 words were released"
    await fill(0, 16, 1)
    assert await ready_bit(env, 0) == 0, "o_conn_ready[0] high with 15 free words"
    await dropped(0, drops + 2)
    await acknowledge(p0, (start + 512) & MASK32)
    assert await ready_bit(env, 0) == 1, "o_conn_ready[0] low with 31 free words"

    # Descriptors: one-byte messages up to one free descriptor, then the last one
    await fill(1, 1, 63)
    assert await ready_bit(env, 1) == 1, "o_conn_ready[1] low with one free descriptor"
    await fill(1, 1, 1)
    assert await ready_bit(env, 1) == 0, "o_conn_ready[1] high with every descriptor held"
    await dropped(1, drops + 3)
    await acknowledge(p1, (env.setups[1].snd_start + 1) & MASK32)
    assert await ready_bit(env, 1) == 1, "o_conn_ready[1] low after a descriptor was released"

    for conn in (p0, p1):
        await receive_at(env, peer_ack(peer, conn, conn.rcv_nxt, conn.window), env.cycle + 10)
        conn.ack_due = None
    await release(env)
    await env.quiesce()
    await env.check_registers()
    assert model.counters[Counter.MSG_DROP_ROOM] == drops + 3
    await conservation(env, held=0, label="after the buffer fills")
    env.finish()


# RESET WITH RETRANSMISSIONS AND CLOSES IN PROGRESS


def stalls(rng):
    """MAC ready pattern: mostly ready, with stretches of stall long enough to hold a frame on the wire."""

    state = {"until": -1}

    def ready(cycle):
        if cycle < state["until"]:
            return False
        if rng.random() < 0.01:
            state["until"] = cycle + rng.randint(10, 60)
        return rng.random() > 0.1

    return ready


async def busy_lifecycle(env, rng):
    """Connection 0 retransmitting to a lost peer, 1 draining behind a small window, 2 aborted, 3 in traffic."""
    env.start_peer()
    peer = env.peer
    peer.ack_delay = (0, 60)
    retire_peer(env, 0)
    for _ in range(5):
        env.send_message(0, env.random_payload(rng.randint(1, 256)))
    for _ in range(min(14, env.send_buffer // 256 - 1)):
        env.send_message(1, env.random_payload(rng.randint(200, 256)))
    for _ in range(6):
        env.send_message(2, env.random_payload(rng.randint(1, 256)), spec=rng.random() < 0.5)
    work = cocotb.start_soon(messages(env, rng, 10_000, connections=[3], spec_share=0.4, gap=(0, 20), respect_ready=False))
    await env.msg_src.wait()
    await ClockCycles(env.dut.i_clk, rng.randint(300, 600))
    retire_peer(env, 2)
    assert await send_command(env, Opcode.ABORT, 2) == Resp.OKAY
    assert await send_command(env, Opcode.DRAIN, 1) == Resp.OKAY
    env.log.info("corners: ABORT of connection 2 and DRAIN of 1 took effect in cycles %d and %d",
                 env.write_log[-2][0], env.write_log[-1][0])
    return work


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_with_lifecycle_in_progress(dut):
    """Reset during go-back retransmissions, a drain and an abort; then every port is used in the first cycle after it."""
    rng = random.Random(403)
    env = Env(dut, seed=403, mac_ready=stalls(random.Random(404)))
    connections = 4
    seen = []
    for round_ in range(3):
        await env.start(connections=0, irq_enable=ALL_IRQ)
        await set_timers(env, 1, 2, 6)
        for c in range(connections):
            await env.open(c, window=300 if c == 1 else 0xFFFF)
        work = await busy_lifecycle(env, rng)
        await ClockCycles(dut.i_clk, rng.randint(20, 300))
        await ReadOnly()
        model = env.model
        going = {
            "go-back": model.conns[0].go_back_active or model.counters[Counter.TX_RETRANSMIT_FRAMES] > 0,
            "draining": model.conns[1].state == State.DRAINING,
            "frame on the wire": env.monitor.mac_tx.data is not None,
        }
        seen.append(going)
        await RisingEdge(dut.i_clk)
        work.cancel()
        # The inputs go quiet first, because test_reset covers frames cut by reset and this test counts drops.
        await env.msg_src.wait()
        while True:
            env.peer.outbox.clear()
            if env.mac_rx_src.idle() and env.host_tx_src.idle():
                break
            await RisingEdge(dut.i_clk)
        env.log.info("corners: reset %d in cycle %d with %s", round_, env.cycle + 1, going)
        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, rng.randint(1, 6))
        await first_cycle_accesses(env)

    for kind in ("go-back", "draining"):
        assert any(going[kind] for going in seen), f"no reset came with a {kind} in progress"
    await env.start(connections=2, irq_enable=ALL_IRQ)
    env.peer.ack_delay = (0, 40)
    for _ in range(20):
        env.send_message(rng.randrange(2), env.random_payload(rng.randint(1, 256)))
    await env.quiesce()
    await env.check_registers()
    await conservation(env, held=0, label="after the resets")
    env.finish()


async def first_cycle_accesses(env):
    """With reset low, put a transfer on every input; all but the verdict must go in the first cycle after it."""
    dut = env.dut
    env.verdicts.hold = True
    env.send_message(0, env.random_payload(40), spec=True)
    arp = env.peer.arp_request(0x02_33_44_55_66_77, 0x0A000002, 0x0A000001)
    # The MAC receive input has no ready, so its frame is held back until the edge that ends reset.
    env.mac_rx_src.pause = True
    env.receive(arp)
    env.host_frame(arp)
    env.outputs_ready()
    read = cocotb.start_soon(env.read(conn_address(1, ConnReg.STATE)))
    write = cocotb.start_soon(env.write(Reg.COMMAND, command(Opcode.ABORT, 1)))
    await ClockCycles(dut.i_clk, 2)
    env.mac_rx_src.pause = False
    await RisingEdge(dut.i_clk)
    dut.i_rst_n.value = 1
    await ReadOnly()
    taken = dict(
        message=int(dut.i_msg_tvalid.value) and int(dut.o_msg_tready.value),
        host=int(dut.i_host_tx_tvalid.value) and int(dut.o_host_tx_tready.value),
        mac=int(dut.i_mac_rx_tvalid.value),
        read=int(dut.i_csr_arvalid.value) and int(dut.o_csr_arready.value),
        write=int(dut.i_csr_awvalid.value) and int(dut.o_csr_awready.value),
        data=int(dut.i_csr_wvalid.value) and int(dut.o_csr_wready.value),
    )
    missed = [name for name, ok in taken.items() if not ok]
    assert not missed, f"not taken in the first cycle after reset: {missed}"
    assert int(dut.o_verdict_ready.value) == 0, "o_verdict_ready high before any speculative first beat"
    # The message's first beat was speculative, so its verdict is taken from the second cycle on.
    await RisingEdge(dut.i_clk)
    dut.i_verdict_valid.value = 1
    dut.i_verdict_pass.value = 1
    await ReadOnly()
    assert int(dut.o_verdict_ready.value) == 1, "o_verdict_ready low after a speculative first beat"
    await RisingEdge(dut.i_clk)
    dut.i_verdict_valid.value = 0
    env.verdicts.hold = False
    state, resp = await read
    assert resp == Resp.OKAY and state == 0, f"STATE of connection 1 after reset: {state:#x} ({resp})"
    assert await write == Resp.SLVERR, "ABORT of a connection closed by reset was not refused"
    await env.host_tx_src.wait()
    await ClockCycles(dut.i_clk, 300)
    counters = env.model.counters
    assert counters[Counter.MSG_DROP_CONN] == 1, "the message after reset was not dropped for its closed connection"
    assert counters[Counter.VERDICT_PASS] == 1
    assert counters[Counter.RX_HOST_FRAMES] == 1 and counters[Counter.TX_HOST_FRAMES] == 1
    await env.check_registers()
