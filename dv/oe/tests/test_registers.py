import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.registers import (
    CONN_BASE,
    CONN_STRIDE,
    SETUP_REGISTERS,
    ConnReg,
    Counter,
    Irq,
    Opcode,
    Reg,
    Resp,
    command,
    conn_address,
    counter_address,
)
from tb.env import Env, budget_ns
from tb.traffic import messages

BUDGET_CYCLES = 150000


def mapped_addresses(connections):
    addresses = [int(r) for r in Reg if r != Reg.COUNTER]
    addresses += [counter_address(k) for k in Counter]
    for c in range(connections):
        addresses += [conn_address(c, r) for r in ConnReg]
    return addresses


def unmapped_addresses(connections, rng):
    # Every word of a connection's block is mapped, so only blocks above CONNECTIONS are unmapped there.
    addresses = [0x008, 0x00C, 0x038, 0x03C, 0x044, 0x0FC, counter_address(len(Counter)), 0x7FC]
    if connections < 32:
        addresses += [conn_address(connections, 0), conn_address(31, ConnReg.SND_UNA)]
    addresses += [rng.randrange(counter_address(len(Counter)), 0x800) & ~3 for _ in range(4)]
    return addresses


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def reset_values(dut):
    """Every mapped register after reset, and unmapped addresses, as the model gives them."""
    env = Env(dut, seed=21)
    rng = random.Random(21)
    await env.reset()
    before = len(env.read_log)
    for address in mapped_addresses(env.connections) + unmapped_addresses(env.connections, rng):
        await env.read(address)
    checked = len(env.read_log) - before
    assert checked == len(mapped_addresses(env.connections)) + len(unmapped_addresses(env.connections, rng)), "reads were lost"
    value, _ = await env.read(Reg.TIME)
    env.log.info("TIME read %d in cycle %d", value, env.cycle)
    # The cycle counter wraps at 16 bits
    await ClockCycles(dut.i_clk, 0x10000 - value - 8)
    for _ in range(6):
        value, _ = await env.read(Reg.TIME)
    env.log.info("TIME read %d after the wrap", value)
    env.finish(streams=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def strobes(dut):
    """Byte strobes on read-write registers, writes without strobes, and commands with partial strobes."""
    env = Env(dut, seed=22)
    rng = random.Random(22)
    await env.reset()
    targets = [Reg.LOCAL_MAC_HI, Reg.LOCAL_MAC_LO, Reg.LOCAL_IP, Reg.IP_CONFIG, Reg.VERDICT_LATENCY, Reg.IRQ_ENABLE,
               Reg.RETRANSMIT_TIMEOUT, Reg.RETRANSMIT_LIMITS]
    targets += [conn_address(c, r) for c in (0, env.connections - 1) for r in SETUP_REGISTERS]
    for address in targets:
        for strobe in (0xF, 0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0x0, 0x6):
            await env.write_strobe(address, rng.randrange(1 << 32), strobe)
            await env.read(address)
    for strobe in (0x0, 0x1, 0x7, 0xE):
        resp = await env.write_strobe(Reg.COMMAND, command(Opcode.COUNTER_CLEAR), strobe)
        assert resp == Resp.SLVERR, f"command with strobes {strobe:#x} answered {resp}"
    for address in (Reg.ID, Reg.TIME, counter_address(Counter.ACKS), conn_address(0, ConnReg.SND_NXT)):
        assert await env.write_strobe(address, 0xFFFFFFFF, 0xF) == Resp.OKAY
        await env.read(address)
    # Sub-word writes as a byte-addressed manager makes them
    csr = env.csr
    for offset in range(4):
        result = await csr.write(int(Reg.LOCAL_IP) + offset, bytes([0x11 * (offset + 1)]))
        assert int(result.resp) == Resp.OKAY
    await env.read(Reg.LOCAL_IP)
    env.finish(streams=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def slverr_rules(dut):
    """Unmapped addresses, setup writes to an open connection, OPEN rules, unknown opcodes."""
    env = Env(dut, seed=23)
    rng = random.Random(23)
    await env.start(connections=1)
    for address in unmapped_addresses(env.connections, rng):
        assert await env.write(address, rng.randrange(1 << 32)) == Resp.SLVERR, f"write {address:#x} not refused"
        await env.read(address)
    for reg in SETUP_REGISTERS:
        assert await env.write(conn_address(0, reg), rng.randrange(1 << 32)) == Resp.SLVERR
        await env.read(conn_address(0, reg))
    # Two rules meet here (no strobe answers OKAY, an open connection's setup answers SLVERR); either is taken.
    resp = await env.write_strobe(conn_address(0, ConnReg.PORTS), 0, 0)
    env.log.info("write without strobes to a setup register of an open connection answered %d", resp)
    assert await env.write(Reg.COMMAND, command(Opcode.OPEN, 0)) == Resp.SLVERR, "second OPEN not refused"
    if env.connections < 32:
        assert await env.write(Reg.COMMAND, command(Opcode.OPEN, env.connections)) == Resp.SLVERR
    for opcode in (0, 3, 7, 15):
        assert await env.write(Reg.COMMAND, command(opcode, 1)) == Resp.SLVERR, f"opcode {opcode} not refused"
    value, resp = await env.read(Reg.COMMAND)
    assert (value, resp) == (0, Resp.OKAY)
    # Bits above the fields of a command are ignored by the range check
    assert await env.write(Reg.COMMAND, command(Opcode.OPEN, 1) | 0xFFFF0000) == Resp.OKAY
    await env.read(conn_address(1, ConnReg.STATE))
    env.finish(streams=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def open_command(dut):
    """OPEN loads the sequence fields from the setup registers, counts the generation and enables traffic."""
    env = Env(dut, seed=24)
    await env.start(connections=0)
    c = env.connections - 1
    value, _ = await env.read(conn_address(c, ConnReg.STATE))
    assert value == 0, "a connection is not closed after reset"
    conf = await env.open(c, window=0x1234, scale=5)
    for reg in (ConnReg.STATE, ConnReg.SND_UNA, ConnReg.SND_NXT, ConnReg.SND_GNT, ConnReg.RCV_NXT, ConnReg.SND_WND):
        await env.read(conn_address(c, reg))
    value, _ = await env.read(conn_address(c, ConnReg.SND_WND))
    assert value == 0x1234 << 5
    value, _ = await env.read(conn_address(c, ConnReg.STATE))
    assert value & 0x37 == 0x11, f"STATE {value:#x} after OPEN"
    if env.connections > 4:
        await env.open(c - 1, window=0xFFFF, scale=14)
        value, _ = await env.read(conn_address(c - 1, ConnReg.SND_WND))
        assert value == 0xFFFF << 14, f"SND_WND {value:#x} with the largest scale"
    for _ in range(40):
        await RisingEdge(dut.i_clk)
    opened = 1 << c | (1 << (c - 1) if env.connections > 4 else 0)
    assert int(dut.o_conn_ready.value) == opened, f"o_conn_ready {int(dut.o_conn_ready.value):#x}"
    env.start_peer()
    env.send_message(c, env.random_payload(100))
    env.receive(env.peer.data_segment(env.peer.conns[c], 50))
    await env.quiesce()
    await env.check_registers()
    assert conf.snd_start == env.setups[c].snd_start

    # OPEN and a first beat for the same connection close together, one of them in the same cycle
    firsts = []
    env.subscribers.append(lambda kind, item, cycle: firsts.append(cycle) if kind in ("first_beat", "first_beat_drop") else None)
    distances = []
    for offset, c in enumerate(range(min(env.connections - (2 if env.connections > 4 else 1), 7))):
        await env.setup(c)
        write = cocotb.start_soon(env.write(Reg.COMMAND, command(Opcode.OPEN, c)))
        await env.send_at(env.message_frame(c, env.random_payload(16)), env.cycle + 2 + offset)
        assert await write == Resp.OKAY
        distances.append(firsts[-1] - env.write_log[-1][0])
        await env.quiesce()
    env.log.info("first beat minus OPEN cycle: %s, %d dropped", distances, env.model.counters[Counter.MSG_DROP_CONN])
    assert 0 in distances, "no first beat met its OPEN in one cycle"
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def counters_and_clear(dut):
    """Counters against the model after mixed traffic, COUNTER_CLEAR at a quiet point, then counting again."""
    env = Env(dut, seed=25)
    rng = random.Random(25)
    await env.start()
    env.start_peer()
    env.peer.sending = True
    env.peer.data_rate = 0.02
    env.peer.impair = dict(loss=0.05, duplicate=0.05, corrupt=0.05, fcs=0.05, old=0.05)
    env.peer.host_rate = 0.003
    await messages(env, rng, 150, spec_share=0.5)
    env.peer.sending = False
    env.peer.host_rate = 0
    await env.quiesce()
    await env.check_registers()
    assert await env.write(Reg.COMMAND, command(Opcode.COUNTER_CLEAR)) == Resp.OKAY
    env.model.settle()
    await env.check_registers()
    assert not any(env.model.counters), "the model kept counts after COUNTER_CLEAR"
    env.send_message(0, env.random_payload(64), spec=True)
    env.send_message(0, bytes(0), spec=False)
    await env.quiesce()
    await env.check_registers()
    env.finish()


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def interrupts(dut):
    """Status bits 0 to 3 from their events, o_irq under every enable, clearing by writing one."""
    env = Env(dut, seed=26)
    await env.start(connections=2, irq_enable=0)
    env.start_peer()
    peer = env.peer.conns[0]
    model = env.model

    async def irq_after(enable):
        await env.write_ok(Reg.IRQ_ENABLE, enable)
        await ClockCycles(dut.i_clk, 3)
        await ReadOnly()
        return int(dut.o_irq.value)

    env.send_message(0, b"", spec=False)
    env.verdicts.policy = lambda index: (True, 60)
    env.send_message(1, env.random_payload(64), spec=True)
    env.host_rx_sink.pause = True
    for _ in range(10):
        env.receive(env.peer.arp_request(peer.mac, peer.ip, peer.engine_ip))
    await env.mac_rx_src.wait()
    await ClockCycles(dut.i_clk, 100)
    env.host_rx_sink.pause = False
    broken = bytearray(env.peer.data_segment(peer, 20))
    broken[56] ^= 1
    env.receive(broken)
    await env.quiesce()
    await env.check_registers()
    assert model.irq_status == 0xF, f"IRQ_STATUS {model.irq_status:#x} after one event of each kind"
    raised = [bit for bit in Irq if model.irq_status >> bit & 1]
    for bit in raised:
        assert await irq_after(1 << bit) == 1, f"o_irq low with status bit {bit.name} enabled"
    assert await irq_after(0) == 0, "o_irq high with every interrupt disabled"
    assert await irq_after(0xF0) == 0, "o_irq high with only the enables of clear status bits"
    await env.write_ok(Reg.IRQ_ENABLE, 0xF)
    for bit in raised:
        await env.write_strobe(Reg.IRQ_STATUS, 1 << bit, 0x1)
        await env.read(Reg.IRQ_STATUS)
    await ClockCycles(dut.i_clk, 3)
    await ReadOnly()
    assert int(dut.o_irq.value) == 0, "o_irq high after every status bit was cleared"
    await RisingEdge(dut.i_clk)
    await env.check_registers()
    env.finish()
