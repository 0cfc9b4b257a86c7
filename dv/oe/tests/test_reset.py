import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.registers import ID_VALUE, Counter, Reg, Resp
from tb.env import Env, budget_ns, random_pauses
from tb.traffic import host_frames, messages

BUDGET_CYCLES = 200000


async def traffic(env, rng, count):
    env.peer.sending = True
    env.peer.data_rate = 0.04
    env.peer.host_rate = 0.004
    await messages(env, rng, count, spec_share=0.5, gap=(0, 4), respect_ready=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_in_mid_traffic(dut):
    """Reset at random points of full traffic on every port; the engine then starts clean and works."""
    env = Env(dut, seed=31)
    rng = random.Random(31)
    env.start_peer()
    for round_ in range(4):
        await env.start()
        env.backpressure(mac=random_pauses(random.Random(round_), 0.2), app=random_pauses(random.Random(round_ + 9), 0.2))
        work = cocotb.start_soon(traffic(env, rng, 10_000))
        host = cocotb.start_soon(host_frames(env, rng, 1000, gap=(5, 60)))
        await ClockCycles(dut.i_clk, rng.randint(300, 3000))
        await ReadOnly()
        busy = [name for name in ("i_msg_tvalid", "i_mac_rx_tvalid", "o_mac_tx_tvalid", "o_app_tvalid") if int(getattr(dut, name).value)]
        await RisingEdge(dut.i_clk)
        env.log.info("reset %d in cycle %d with %s valid", round_, env.cycle, ", ".join(busy) or "nothing")
        work.cancel()
        host.cancel()
        env.peer.sending = False
        env.peer.host_rate = 0
        # The frames in flight on the inputs run on through reset, and their rest is taken as new frames after it.
        dut.i_rst_n.value = 0
        env.msg_src.clear()
        env.host_tx_src.clear()
        env.mac_rx_src.clear()
        await ClockCycles(dut.i_clk, rng.randint(1, 6))
    await env.start()
    await traffic(env, rng, 80)
    env.peer.sending = False
    env.peer.host_rate = 0
    await env.quiesce()
    await env.check_registers()
    assert env.model.counters[Counter.MSG_ACCEPTED] > 0
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def access_in_first_cycle_after_reset(dut):
    """Release reset with a beat waiting on every input; each is taken in the first cycle after reset."""
    env = Env(dut, seed=32)
    await env.start(connections=1)
    env.start_peer()
    env.send_message(0, env.random_payload(64), spec=True)
    await env.msg_src.wait()
    await ClockCycles(dut.i_clk, 3)

    dut.i_rst_n.value = 0
    await ClockCycles(dut.i_clk, 4)
    env.send_message(0, env.random_payload(40))
    frame = env.peer.arp_request(0x02_33_44_55_66_77, 0x0A000002, 0x0A000001)
    env.receive(frame)
    env.host_frame(frame)
    read = cocotb.start_soon(env.read(Reg.ID))
    write = cocotb.start_soon(env.write(Reg.VERDICT_LATENCY, 20))
    await ClockCycles(dut.i_clk, 3)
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
    verdict_ready = int(dut.o_verdict_ready.value)
    missed = [name for name, ok in taken.items() if not ok]
    assert not missed, f"not taken in the first cycle after reset: {missed}"
    assert verdict_ready == 0, "o_verdict_ready high with no speculative first beat since reset"
    ident, resp = await read
    assert (ident, resp) == (ID_VALUE, Resp.OKAY)
    assert await write == Resp.OKAY
    await env.host_tx_src.wait()
    await ClockCycles(dut.i_clk, 400)
    counters = env.model.counters
    assert counters[Counter.MSG_DROP_CONN] == 1, "the message after reset was not dropped for its closed connection"
    assert counters[Counter.RX_HOST_FRAMES] == 1 and counters[Counter.TX_HOST_FRAMES] == 1
    await env.check_registers()
    env.finish(streams=False)
