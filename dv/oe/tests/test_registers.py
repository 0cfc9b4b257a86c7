import random

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from model.registers import (
    CONN_BASE,
    CONN_STRIDE,
    SETUP_MASKS,
    SETUP_REGISTERS,
    ConnReg,
    Counter,
    Irq,
    Opcode,
    Reg,
    Resp,
    State,
    command,
    command_response,
    conn_address,
    counter_address,
    setup_response,
)
from tb.env import Env, PlacedWrite, PlacedWriter, budget_ns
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


# WRITES BEHIND A COMMAND

# First write, then the second; a ConnReg second is a write to that setup register
BEHIND_PAIRS = (
    (Opcode.OPEN, Opcode.DRAIN),
    (Opcode.OPEN, Opcode.ABORT),
    (Opcode.DRAIN, Opcode.ABORT),
    (Opcode.ABORT, Opcode.OPEN),
    (Opcode.ABORT, ConnReg.SND_START),
    (Opcode.ABORT, ConnReg.PORTS),
    (Opcode.OPEN, Opcode.OPEN),
    (Opcode.DRAIN, Opcode.DRAIN),
    (Opcode.ABORT, Opcode.ABORT),
    (Opcode.ABORT, Opcode.DRAIN),
    (Opcode.DRAIN, ConnReg.RCV_WINDOW),
)
QUIET_CYCLES = 80  # no drain tick of an involved connection this long after the first write


def action_name(action):
    return f"{action.name} write" if isinstance(action, ConnReg) else action.name


async def bring(env, c, established):
    """Leave c established, or not live, through the master; the model judges these writes."""
    conn = env.model.conns[c]
    if conn.live and not (established and conn.state == State.ESTABLISHED):
        await env.abort(c)
    if established and not conn.live:
        await env.write_ok(Reg.COMMAND, command(Opcode.OPEN, c))


def quiet_start(env, connections):
    """First cycle, four or more ahead, followed by QUIET_CYCLES without a tick of an involved connection."""
    start = env.cycle + 4
    while any(env.model.tick_after(c, start - 1) <= start + QUIET_CYCLES for c in connections):
        start += 1
    return start


async def write_timing(env, writer):
    """(cycles from presenting to the handshakes, cycles from the handshakes to BVALID) of a lone write."""
    probe = PlacedWrite(Reg.IRQ_ENABLE, env.model.regs[Reg.IRQ_ENABLE])
    await writer.take()
    probe.start = env.cycle + 3
    await writer.run([probe])
    writer.release()
    assert probe.aw_cycle == probe.w_cycle, f"AW and W of a lone write taken apart: {probe.describe()}"
    return probe.aw_cycle - probe.start, probe.b_cycle - probe.aw_cycle


class Tracked:
    """State and generation of each connection as the rules leave them, taken from the model at a case start."""

    def __init__(self, env, connections):
        self.env = env
        self.state = {c: env.model.conns[c].state for c in connections}
        self.generation = {c: env.model.conns[c].generation for c in connections}

    def write(self, c, action):
        """Expected BRESP of the action on c, whose effect is then applied."""
        state = self.state.get(c)
        if isinstance(action, ConnReg):
            return setup_response(state)
        resp, after = command_response(action, c, self.env.connections, state)
        if resp == Resp.OKAY and action == Opcode.OPEN:
            self.generation[c] = (self.generation[c] + 1) & 3
        if c in self.state:
            self.state[c] = after
        return resp


async def behind_case(env, writer, timing, rng, first, second, offset, c, c2, failures):
    """The second write presented from offset cycles after the first write's BVALID, and checked by the rules."""
    await bring(env, c, first != Opcode.OPEN)
    if c2 != c and c2 < env.connections:
        # Mostly the state in which the second write is taken, sometimes the one in which it is refused
        taken_live = not (second == Opcode.OPEN or isinstance(second, ConnReg))
        await bring(env, c2, taken_live if rng.random() < 0.75 else not taken_live)
    involved = sorted({c, c2} & set(range(env.connections)))
    track = Tracked(env, involved)

    writes = [PlacedWrite(Reg.COMMAND, command(first, c))]
    if isinstance(second, ConnReg):
        setup_before = env.model.conns[c2].setup[second]
        written = rng.randrange(1 << 32)
        writes.append(PlacedWrite(conn_address(c2, second), written))
    else:
        writes.append(PlacedWrite(Reg.COMMAND, command(second, c2)))

    await writer.take()
    accept, latency = timing
    writes[0].start = quiet_start(env, involved)
    answer = writes[0].start + accept + latency
    writes[1].start = answer + offset
    await writer.run(writes)
    writer.release()

    name = f"{first.name} {c} then {action_name(second)} {c2}, offset {offset:+d}"
    placed = writes[1]
    env.log.info("%s: first BVALID %d, second AW %d W %d BVALID %d BRESP %d", name, writes[0].b_cycle, placed.aw_cycle,
                 placed.w_cycle, placed.b_cycle, placed.resp)
    assert writes[0].aw_cycle == writes[0].start + accept and writes[0].b_cycle == answer, \
        f"{name}: first write not placed as a lone write was: {writes[0].describe()}"
    # A write presented a cycle early may be held until the BVALID cycle, and is then judged as one taken there
    if offset == 0:
        assert placed.aw_cycle == placed.w_cycle == writes[0].b_cycle, \
            f"{name}: second write not taken in the first BVALID cycle: {placed.describe()}"

    # Responses by the rules
    wrong = []
    expected = track.write(c, first)
    if writes[0].resp != expected:
        wrong.append(f"{first.name} BRESP expected {expected} seen {writes[0].resp}")
    expected = track.write(c2, second)
    if placed.resp != expected:
        wrong.append(f"{action_name(second)} BRESP expected {expected} seen {placed.resp}")

    # States and the setup register
    for k in involved:
        value, _ = await env.read(conn_address(k, ConnReg.STATE))
        seen = (value & 7, value >> 4 & 3)
        wanted = (int(track.state[k]), track.generation[k])
        if seen != wanted:
            wrong.append(f"connection {k} STATE (state, generation) expected {wanted} seen {seen}")
    if isinstance(second, ConnReg):
        stored = written & SETUP_MASKS[second] if expected == Resp.OKAY else setup_before
        seen, _ = await env.read(conn_address(c2, second))
        if seen != stored:
            wrong.append(f"{second.name} reads {seen:#x}, expected {stored:#x}")

    handshake = f"second AW/W in cycle {placed.aw_cycle}/{placed.w_cycle}, first BVALID in {writes[0].b_cycle}"
    if wrong:
        failures.append(f"{name} ({handshake}): " + "; ".join(wrong))
        env.log.error("%s (%s): %s", name, handshake, "; ".join(wrong))


async def behind_pairs(dut, seed, offsets, same_connection):
    env = Env(dut, seed=seed)
    rng = random.Random(seed)
    await env.start(connections=0)
    last = env.connections - 1
    for c in range(env.connections):
        await env.setup(c)
    writer = PlacedWriter(env)
    timing = await write_timing(env, writer)
    env.log.info("lone write: handshakes %d cycles after presenting, BVALID %d cycles after them", *timing)

    failures = []
    cases = 0
    for index, (first, second) in enumerate(BEHIND_PAIRS):
        for offset in offsets:
            c = (0, last)[(index + offset) % 2]
            c2 = c if same_connection else (c + 1 + rng.randrange(last)) % env.connections
            await behind_case(env, writer, timing, rng, first, second, offset, c, c2, failures)
            cases += 1
    if not same_connection and env.connections < 32:
        for offset in offsets:
            await behind_case(env, writer, timing, rng, Opcode.ABORT, Opcode.OPEN, offset, 0, env.connections, failures)
            cases += 1

    env.log.info("%d of %d cases as the rules say", cases - len(failures), cases)
    for c in range(env.connections):
        if env.model.conns[c].state == State.DRAINING:
            await env.wait_closed(c, max_cycles=1000)
    assert not failures, f"{len(failures)} of {cases} cases break the command rules:\n" + "\n".join(failures)
    env.finish(streams=False)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def command_behind_command(dut):
    """A command or setup write presented in, or one cycle before, the BVALID cycle of a command of its connection."""
    await behind_pairs(dut, 27, (0, -1), same_connection=True)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def command_after_command(dut):
    """The same pairs with the second write presented one cycle after the first BVALID."""
    await behind_pairs(dut, 28, (1,), same_connection=True)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def command_behind_other_connection(dut):
    """The same pairs on two connections, the second write one cycle before, in and after the first BVALID cycle."""
    await behind_pairs(dut, 29, (-1, 0, 1), same_connection=False)
