from cocotb.triggers import ClockCycles, RisingEdge

from model.packets import MAX_MESSAGE_BYTES


def message_length(rng):
    roll = rng.random()
    if roll < 0.4:
        return 64
    if roll < 0.55:
        return rng.randint(1, 16)
    if roll < 0.7:
        return rng.choice([240, 241, 255, MAX_MESSAGE_BYTES])
    return rng.randint(1, MAX_MESSAGE_BYTES)


async def messages(env, rng, count, connections=None, spec_share=0.5, gap=(0, 12), respect_ready=True):
    """Send count messages to random connections, each only while o_conn_ready shows room for it."""
    dut = env.dut
    connections = list(range(env.connections)) if connections is None else connections
    sent = 0
    stalls = 0
    while sent < count:
        await RisingEdge(dut.i_clk)
        if env.in_reset:
            continue
        c = rng.choice(connections)
        spec = rng.random() < spec_share
        if respect_ready:
            if env.pacer.pending() >= 2:
                stalls += 1
                if stalls > 200000:
                    raise AssertionError("no connection had room for a message in 200000 cycles")
                continue
            stalls = 0
            env.send_paced(c, env.random_payload(message_length(rng)), spec)
        else:
            if env.msg_src.count() >= 1:
                continue
            env.send_message(c, env.random_payload(message_length(rng)), spec)
        sent += 1
        idle = rng.randint(*(rng.choice(gap) if isinstance(gap, list) else gap))
        if idle:
            await ClockCycles(dut.i_clk, idle)
    while env.pacer.pending():
        await RisingEdge(dut.i_clk)
    await env.msg_src.wait()


async def host_frames(env, rng, count, gap=(20, 400), oversize_share=0.05):
    for _ in range(count):
        await ClockCycles(env.dut.i_clk, rng.randint(*gap))
        if rng.random() < oversize_share:
            length = rng.choice([1521, rng.randint(1522, 2300)])
        else:
            length = rng.choice([60, 64, 1514, rng.randint(42, 1514), rng.randint(42, 1514)])
        frame = bytes([0xFF] * 6) + bytes([0x02, 0x77, 0, 0, 0, rng.randrange(256)]) + b"\x88\xb5"
        frame += bytes(rng.randrange(256) for _ in range(max(0, length - len(frame))))
        env.host_frame(frame)
    await env.host_tx_src.wait()
