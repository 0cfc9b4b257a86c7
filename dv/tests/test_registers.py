"""Register port: refusals while COMMIT_BUSY, initialisation, the register map, debug reads, counters, write
strobes, sub-word addresses and read timing."""

import itertools
import random

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from model.gate import READ_LATENCY, READ_SAMPLE_DELAY
from model.records import (
    ACCT_DATA_WORDS,
    DEBUG_LEDGER_DONE,
    DEBUG_READ_CYCLES,
    ID_VALUE,
    INST_DATA_WORDS,
    LEDGER_DATA_FIELDS,
    LEDGER_DATA_WORDS,
    MASK32,
    OOT_WAYS,
    SIDE_BUY,
    SIDE_SELL,
    STATUS_ACTIVE_BANK,
    STATUS_COMMIT_BUSY,
    Reason,
    Reg,
    ReportType,
    Resp,
)
from tb.env import Env, budget_ns, random_pauses
from tb.stimulus import Session, Tokens, order_bytes, report_bytes

BUDGET_CYCLES = 120000


async def timed_write(env, address, value):
    start = env.cycle
    resp = await env.write(address, value)
    return resp, env.cycle - start


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def commit_busy_refusals(dut):
    env = Env(dut)
    rng = random.Random(31)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    _, quiet = await timed_write(env, Reg.INST_DATA0, 7)

    results = []
    for order_beats in (1, 4):
        assert (await env.write(Reg.COMMIT, 0)) == Resp.OKAY
        committed = env.cycle
        for _ in range(3 * env.instruments // order_beats):
            env.order_src.send_nowait(order_bytes(rng, 0, 0, token=rng.getrandbits(16), beats=order_beats))
        refused = [await timed_write(env, address, 0) for address in (Reg.INST_WRITE, Reg.ACCT_WRITE, Reg.COMMIT)]
        accepted = await timed_write(env, Reg.REF_WRITE, 1)
        status, _ = await env.read(Reg.STATUS)
        await env.wait_commit_done(8 * env.instruments)
        duration = env.cycle - committed
        results.append((order_beats, refused, accepted, status, duration))
        await env.quiesce()
        assert (await env.write(Reg.INST_WRITE, 0)) == Resp.OKAY
    env.log.info("quiet write latency %d cycles", quiet)
    for order_beats, refused, accepted, status, duration in results:
        env.log.info(
            "%d-beat orders: refused writes (resp, cycles) %s, REF_WRITE %s, STATUS %#x, copy done within %d cycles",
            order_beats, refused, accepted, status, duration,
        )
    env.finish()
    for order_beats, refused, accepted, status, duration in results:
        assert all(resp == Resp.SLVERR and cycles == quiet for resp, cycles in refused), refused
        assert accepted == (Resp.OKAY, quiet), accepted
        assert duration < 4 * env.instruments, f"copy took {duration} cycles with {order_beats}-beat orders"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def table_commands_at_init_end(dut):
    env = Env(dut)
    offsets = {}
    wrong = []
    late_refusals = []
    probes = []
    # Two passes one cycle apart, because the port answers one write in two cycles.
    for phase in (0, 1):
        await env.reset()
        env.write_log.clear()
        status, _ = await env.read(Reg.STATUS)
        assert (await env.write(Reg.INST_WRITE, 0)) == Resp.SLVERR
        ident, _ = await env.read(Reg.ID)
        probes.append((status, ident))
        expected = max(env.instruments, env.accounts * env.instruments, env.sets)
        await ClockCycles(dut.i_clk, expected - 40 + phase)
        pending = []
        commands = [(Reg.REF_WRITE, 2), (Reg.INST_WRITE, 3), (Reg.ACCT_WRITE, 1), (Reg.LEDGER_READ, 0)]
        while not env.model.init_done or len(pending) < 120:
            address, value = commands[len(pending) % len(commands)]
            pending.append(cocotb.start_soon(env.write(address, value)))
            await RisingEdge(dut.i_clk)
        for task in pending:
            await task
        await ClockCycles(dut.i_clk, 20)

        # A command is judged on the cycle before its BVALID, so one whose BVALID falls in the first cycle
        # after initialisation is still refused.
        init = env.model.init_done_cycle
        for cycle, address, resp, handshakes in env.write_log:
            if address not in (Reg.REF_WRITE, Reg.INST_WRITE, Reg.ACCT_WRITE, Reg.LEDGER_READ):
                continue
            offsets.setdefault(cycle - init, set()).add(resp)
            if (resp == Resp.OKAY) != (cycle > init):
                wrong.append((phase, cycle - init, resp))
            if handshakes >= init and resp != Resp.OKAY:
                late_refusals.append((phase, handshakes - init, cycle - init))
        env.log.info("pass %d: init done in cycle %d after %d cycles; responses by BVALID cycle - init: %s", phase,
                     init, env.model.stats.init_cycles,
                     [(cycle - init, resp) for cycle, _, resp, _ in env.write_log if abs(cycle - init) <= 6])
    env.finish()
    assert all(status & 1 == 0 and ident == ID_VALUE for status, ident in probes)
    assert not wrong, f"responses on the wrong side of the end of initialisation (pass, offset, resp): {wrong}"
    assert not late_refusals, f"refused although both handshakes came after initialisation: {late_refusals}"
    assert {-1, 0, 1, 2} <= set(offsets), f"boundary not probed on every side, offsets {sorted(offsets)}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def register_map(dut):
    env = Env(dut)
    rng = random.Random(33)
    await env.start()
    env.csr_backpressure(b=random_pauses(rng, 0.4), r=random_pauses(rng, 0.4))
    await env.read_burst([Reg.ID, Reg.CONFIG, Reg.STATUS, Reg.TIME_LO, Reg.TIME_HI, Reg.WINDOW_LO, Reg.WINDOW_HI])
    read_write = [Reg.CONTROL, Reg.ACCOUNT_KILL_LO, Reg.ACCOUNT_KILL_HI, Reg.WINDOW_LENGTH, Reg.GLOBAL_RATE,
                  Reg.REF_PRICE, Reg.REF_FLAGS, Reg.LEDGER_KEY, Reg.OOT_SET]
    read_write += [Reg.INST_DATA0 + 4 * i for i in range(INST_DATA_WORDS)]
    read_write += [Reg.ACCT_DATA0 + 4 * i for i in range(ACCT_DATA_WORDS)]
    read_write += [Reg.LEDGER_DATA0 + 4 * i for i in range(LEDGER_DATA_WORDS)]
    for _ in range(3):
        responses = await env.write_burst([(address, rng.getrandbits(32)) for address in read_write])
        assert all(resp == Resp.OKAY for resp in responses), responses
        await env.read_burst(rng.sample(read_write, len(read_write)))
    await env.write_burst([(address, 0) for address in read_write] + [(Reg.WINDOW_LENGTH, 100)])

    unmapped = [0x028, 0x02C, 0x05C, 0x07C, 0x0A8, 0x0AC, 0x0B8, 0x0FC, 0x140, 0x1FC, 0x258, 0x280, 0x298,
                0x2B0, 0x300, 0xFFC]
    tasks = [cocotb.start_soon(env.write(address, rng.getrandbits(32))) for address in unmapped]
    tasks += [cocotb.start_soon(env.read(address)) for address in unmapped]
    for task in tasks:
        await task
    for _ in range(4):
        await env.read(Reg.TIME_LO)
        await env.read(Reg.TIME_HI)
        await env.read(Reg.WINDOW_LO)
        await env.read(Reg.WINDOW_HI)
        await ClockCycles(dut.i_clk, rng.randint(1, 300))

    # Command refusals on range and kill, back to back.
    await env.write_burst([
        (Reg.INST_WRITE, env.instruments),
        (Reg.ACCT_WRITE, env.accounts),
        (Reg.REF_WRITE, env.instruments),
        (Reg.LEDGER_KEY, env.accounts << 16),
        (Reg.LEDGER_READ, 0),
        (Reg.LEDGER_KEY, env.instruments),
        (Reg.LEDGER_READ, 0),
        (Reg.OOT_SET, env.sets),
        (Reg.OOT_READ, 0),
        (Reg.LEDGER_KEY, 1 << 16 | 2),
        (Reg.LEDGER_WRITE, 0),
    ])
    await env.write_ok(Reg.CONTROL, 1)
    for i in range(LEDGER_DATA_WORDS):
        await env.write_ok(Reg.LEDGER_DATA0 + 4 * i, rng.getrandbits(16))
    await env.write_burst([
        (Reg.LEDGER_KEY, env.accounts << 16 | 2),
        (Reg.LEDGER_WRITE, 0),
        (Reg.LEDGER_KEY, 1 << 16 | env.instruments),
        (Reg.LEDGER_WRITE, 0),
        (Reg.LEDGER_KEY, 1 << 16 | 2),
    ])
    await env.write_ok(Reg.LEDGER_WRITE, 0)
    await env.write_ok(Reg.CONTROL, 0)
    await env.check_ledger(1, 2)
    await env.write_ok(Reg.LEDGER_READ, 0)
    await env.write(Reg.LEDGER_READ, 0)
    await env.write_ok(Reg.OOT_SET, 3)
    await env.write_ok(Reg.OOT_READ, 0)
    await env.write(Reg.OOT_READ, 0)
    await ClockCycles(dut.i_clk, 40)
    await env.read_burst([Reg.LEDGER_DATA0 + 4 * i for i in range(LEDGER_DATA_WORDS)] + [Reg.DEBUG_STATUS])
    await env.check_counters()
    env.log.info("BREADY low %d cycles, RREADY low %d cycles", env.monitor.b_stalls, env.monitor.r_stalls)
    env.finish()
    model = env.model
    assert model.stats.reads_checked > 120
    assert env.monitor.b_stalls and env.monitor.r_stalls, "BREADY or RREADY never held low"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def debug_reads_and_counters(dut):
    env = Env(dut)
    rng = random.Random(34)
    await env.start()
    await env.configure_standard(long_limit=3000, short_limit=3000, max_quantity=500)
    session = Session(env, rng)
    tokens = Tokens(rng, session)
    for burst in range(6):
        for _ in range(60):
            fields = dict(
                account=rng.randrange(min(env.accounts, 4)),
                instrument=rng.randrange(4),
                side=rng.choice([SIDE_BUY, SIDE_SELL]),
                token=tokens.fresh() if rng.random() < 0.95 else tokens.live(),
                quantity=rng.randint(1, 600),
                price=1000,
            )
            env.order_src.send_nowait(order_bytes(rng, **fields))
            record = session.next_report(overfill=0.1, mismatch=0.1)
            if record is not None:
                env.report_src.send_nowait(record)
        env.report_src.send_nowait(report_bytes(rng, ReportType.ACK, tokens.fresh()))
        await env.quiesce()
        for account in range(min(env.accounts, 4)):
            for instrument in range(4):
                await env.check_ledger(account, instrument)
        for token in list(session.live)[:8]:
            await env.check_oot_set(token % env.sets)
        await env.check_counters()
        if burst == 2:
            await env.write_ok(Reg.COUNTER_CLEAR, 0)
            await env.check_counters()
    env.finish()
    assert env.model.counter(Reg.FORWARDED) > 0



def sub_word_responses(kind):
    """Write and read responses of a one-byte access to a register of the given kind."""
    if kind is None:
        return Resp.SLVERR, Resp.SLVERR
    return (Resp.SLVERR if kind == "WO" else Resp.OKAY), Resp.OKAY


async def unaligned_access(env, address):
    """One-byte write and read at an address that is not a multiple of four; returns both responses."""
    env.csr_outstanding += 1
    try:
        written = await env.csr.write(address, b"\x5a")
        read = await env.csr.read(address, 1)
    finally:
        env.csr_outstanding -= 1
    return int(written.resp), int(read.resp)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def access_rules(dut):
    env = Env(dut)
    rng = random.Random(35)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()

    # Writes to read-only registers answer OKAY and change nothing; write-only registers read as zero.
    read_only = [Reg.ID, Reg.CONFIG, Reg.STATUS, Reg.TIME_HI, Reg.WINDOW_HI, Reg.DEBUG_STATUS, Reg.FORWARDED,
                 Reg.MALFORMED_REPORT, Reg.OOT_DATA, Reg.OOT_DATA + 0x3C]
    ro_responses = [await env.write(address, rng.getrandbits(32)) for address in read_only]
    for address in read_only:
        await env.read(address)
    write_only = [Reg.COMMIT, Reg.COUNTER_CLEAR, Reg.INST_WRITE, Reg.ACCT_WRITE, Reg.REF_WRITE, Reg.LEDGER_READ,
                  Reg.LEDGER_WRITE, Reg.OOT_READ]
    wo_reads = [await env.read(address) for address in write_only]

    # Unaligned addresses inside the map reach their word's register, and outside it answer SLVERR.
    unaligned = [0x001, 0x00E, 0x022, 0x083, 0x0B5, 0x101, 0x203, 0x2AF, 0x02A, 0x0AD, 0x2B1, 0xFFF]
    unaligned_responses = [await unaligned_access(env, address) for address in unaligned]
    unaligned_expected = [sub_word_responses(env.model.register_kind(address)) for address in unaligned]
    await env.check_counters()

    # COUNTER_CLEAR against an output beat: the event in the cycle before BVALID is lost, later ones count.
    clear_offsets = set()
    for delay in range(8, 16):
        token = 0x900 + delay
        start = env.cycle + 6
        task = cocotb.start_soon(env.send_at(env.order_src, order_bytes(rng, 1, 3, token=token, quantity=5,
                                                                        price=1000), start))
        await env.drive_at(start + delay)
        await env.write_ok(Reg.COUNTER_CLEAR, 0)
        bvalid = env.write_log[-1][0]
        await task
        await env.quiesce()
        output = [o for o in env.forwarded if o.fields.token == token][-1].out_cycle
        clear_offsets.add(bvalid - output)
        await env.check_counters()

    # A table command right behind a COMMIT is refused once COMMIT_BUSY is set, from the cycle after BVALID.
    behind = []
    for gap in range(3):
        await env.wait_commit_done(8 * env.instruments)
        commit = cocotb.start_soon(env.write(Reg.COMMIT, 0))
        await ClockCycles(dut.i_clk, gap)
        status = cocotb.start_soon(env.read(Reg.STATUS))
        write = cocotb.start_soon(env.write(Reg.INST_WRITE, 1))
        await commit
        await write
        await status
        commit_cycle = [c for c, a, r, _ in env.write_log if a == Reg.COMMIT][-1]
        write_cycle, _, resp, _ = env.write_log[-1]
        behind.append((write_cycle - commit_cycle, resp))

    # LEDGER_WRITE is refused while a ledger debug read runs, and starting a read clears its done bit.
    await env.wait_commit_done(8 * env.instruments)
    await env.write_ok(Reg.CONTROL, 1)
    restore = []
    clears_before = env.model.stats.debug_clear_seen
    for gap in range(4):
        await env.write_ok(Reg.LEDGER_KEY, 1 << 16 | (gap % 2))
        await ClockCycles(dut.i_clk, 20)
        first, _ = await env.read(Reg.DEBUG_STATUS)
        start = cocotb.start_soon(env.write(Reg.LEDGER_READ, 0))
        await ClockCycles(dut.i_clk, gap)
        status = cocotb.start_soon(env.read(Reg.DEBUG_STATUS))
        write = cocotb.start_soon(env.write(Reg.LEDGER_WRITE, 0))
        await start
        after, _ = await status
        resp = await write
        read_cycle = [c for c, a, r, _ in env.write_log if a == Reg.LEDGER_READ][-1]
        restore.append((env.write_log[-1][0] - read_cycle, resp, first & 1, after & 1))
        await ClockCycles(dut.i_clk, 20)
        await env.check_ledger(1, gap % 2)
    await env.write_ok(Reg.CONTROL, 0)
    clears = env.model.stats.debug_clear_seen - clears_before

    env.log.info("read-only writes answered %s; write-only reads %s", ro_responses, wo_reads)
    env.log.info("unaligned (write, read) responses %s", unaligned_responses)
    env.log.info("COUNTER_CLEAR BVALID minus output cycle: %s", sorted(clear_offsets))
    env.log.info("table command behind COMMIT (BVALID distance, resp): %s", behind)
    env.log.info("LEDGER_WRITE behind LEDGER_READ (BVALID distance, resp, done bit before, done bit after): %s",
                 restore)
    env.finish()
    assert all(resp == Resp.OKAY for resp in ro_responses)
    assert all(value == (0, Resp.OKAY) for value in wo_reads), wo_reads
    assert unaligned_responses == unaligned_expected, list(zip(map(hex, unaligned), unaligned_responses))
    assert unaligned_responses[-4:] == [(Resp.SLVERR, Resp.SLVERR)] * 4, unaligned_responses
    assert {0, 1} <= clear_offsets, f"COUNTER_CLEAR did not meet an output in both cycles: {sorted(clear_offsets)}"
    assert clears > 0, "DEBUG_STATUS never read clear after a debug read started"


# WRITE STROBES

PARTIAL_STROBES = [strobe for strobe in range(16) if strobe != 0xF]


def lanes(old, new, strobe):
    mask = sum(0xFF << 8 * lane for lane in range(4) if strobe >> lane & 1)
    return (old & ~mask) | (new & mask)


async def verdict(env, rng, token, account=1, instrument=3, quantity=5):
    """Send one order and wait for it; returns its reject code, 0 when forwarded."""
    await env.send_order(order_bytes(rng, account, instrument, token=token, quantity=quantity, price=1000))
    await env.quiesce()
    return env.verdicts[token]


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def byte_lanes_of_read_write_registers(dut):
    env = Env(dut)
    rng = random.Random(36)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    tokens = iter(range(0x700, 0x800))

    # CONTROL.KILL lives in lane 0
    kill_set = []
    kill_cleared = []
    for strobe in range(16):
        await env.write_ok(Reg.CONTROL, 0)
        resp = await env.write_strobe(Reg.CONTROL, MASK32, strobe)
        value, _ = await env.read(Reg.CONTROL)
        kill_set.append((strobe, resp, value & 1, await verdict(env, rng, next(tokens))))
        await env.write_ok(Reg.CONTROL, 1)
        resp = await env.write_strobe(Reg.CONTROL, 0, strobe)
        value, _ = await env.read(Reg.CONTROL)
        kill_cleared.append((strobe, resp, value & 1, await verdict(env, rng, next(tokens))))
    await env.write_ok(Reg.CONTROL, 0)

    # Staging registers read back the merged lanes
    staged = []
    for address, field in ((Reg.INST_DATA0 + 8, MASK32), (Reg.LEDGER_KEY, 0xFFFFFF)):
        for strobe in range(16):
            old, new = rng.getrandbits(32), rng.getrandbits(32)
            await env.write_ok(address, old)
            resp = await env.write_strobe(address, new, strobe)
            value, _ = await env.read(address)
            staged.append((address, strobe, resp, value & field, lanes(old, new, strobe) & field))

    # A table write takes the merged record: maximum quantity 0x000000FF from two writes
    limits = [MASK32, 1 << 20, 1 << 40 & MASK32, 1 << 8, 1 << 40 & MASK32, 1 << 8]
    for i, word in enumerate(limits):
        await env.write_ok(Reg.INST_DATA0 + 4 * i, word)
    assert (await env.write_strobe(Reg.INST_DATA0, 0, 0xE)) == Resp.OKAY
    await env.write_ok(Reg.INST_WRITE, 3)
    await env.write_ok(Reg.COMMIT, 0)
    await env.wait_commit_done(8 * env.instruments)
    at_limit = await verdict(env, rng, next(tokens), quantity=0xFF)
    over_limit = await verdict(env, rng, next(tokens), quantity=0x100)

    env.log.info("CONTROL set (strobe, resp, KILL, verdict): %s", kill_set)
    env.log.info("CONTROL cleared (strobe, resp, KILL, verdict): %s", kill_cleared)
    env.finish()
    for strobe, resp, kill, code in kill_set:
        expected = strobe & 1
        assert (resp, kill, code) == (Resp.OKAY, expected, Reason.KILL if expected else 0), (strobe, resp, kill, code)
    for strobe, resp, kill, code in kill_cleared:
        expected = 1 - (strobe & 1)
        assert (resp, kill, code) == (Resp.OKAY, expected, Reason.KILL if expected else 0), (strobe, resp, kill, code)
    wrong = [row for row in staged if row[2] != Resp.OKAY or row[3] != row[4]]
    assert not wrong, f"(address, strobe, resp, read, expected): {wrong}"
    assert (at_limit, over_limit) == (0, Reason.MAX_QUANTITY), (at_limit, over_limit)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def command_strobes_refused(dut):
    env = Env(dut)
    rng = random.Random(37)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    token = 0x345
    tokens = iter(range(token + 1, token + 64))
    empty_set = (token + env.sets // 2) % env.sets
    responses = {}

    async def refused(name, address, data):
        responses[name] = [await env.write_strobe(address, data, strobe) for strobe in PARTIAL_STROBES]

    # One open order, so its ledger entry and open-order set hold data
    first = await verdict(env, rng, token)
    await env.write_ok(Reg.LEDGER_KEY, 1 << 16 | 3)
    await env.write_ok(Reg.LEDGER_READ, 0)
    await env.write_ok(Reg.OOT_SET, token % env.sets)
    await env.write_ok(Reg.OOT_READ, 0)
    await ClockCycles(dut.i_clk, 24)
    heads = [Reg.OOT_DATA + 16 * way for way in range(OOT_WAYS)]
    oot_before = [(await env.read(address))[0] for address in heads]

    # Table writes of records that would reject every order
    for i in range(INST_DATA_WORDS):
        await env.write_ok(Reg.INST_DATA0 + 4 * i, 0)
    await refused("INST_WRITE", Reg.INST_WRITE, 3)
    for i in range(ACCT_DATA_WORDS):
        await env.write_ok(Reg.ACCT_DATA0 + 4 * i, 0)
    await refused("ACCT_WRITE", Reg.ACCT_WRITE, 1)
    await env.write_ok(Reg.REF_PRICE, 5000)
    await env.write_ok(Reg.REF_FLAGS, 0)
    await refused("REF_WRITE", Reg.REF_WRITE, 3)

    # COMMIT and COUNTER_CLEAR
    status_before, _ = await env.read(Reg.STATUS)
    await refused("COMMIT", Reg.COMMIT, 0)
    status_after, _ = await env.read(Reg.STATUS)
    forwarded_before, _ = await env.read(Reg.FORWARDED)
    await refused("COUNTER_CLEAR", Reg.COUNTER_CLEAR, 0)
    await ClockCycles(dut.i_clk, 4)
    forwarded_after, _ = await env.read(Reg.FORWARDED)

    # Debug reads: a started read would clear its done bit and reload its data registers
    pattern = 0x5A5A5A5A
    await env.write_ok(Reg.LEDGER_DATA0, pattern)
    await env.write_ok(Reg.LEDGER_DATA0 + 8, pattern)
    await env.write_ok(Reg.OOT_SET, empty_set)
    await refused("LEDGER_READ", Reg.LEDGER_READ, 0)
    await refused("OOT_READ", Reg.OOT_READ, 0)
    await ClockCycles(dut.i_clk, 24)
    debug_status, _ = await env.read(Reg.DEBUG_STATUS)
    ledger_data = [(await env.read(Reg.LEDGER_DATA0 + 4 * i))[0] for i in (0, 2)]
    oot_after = [(await env.read(address))[0] for address in heads]

    # LEDGER_WRITE with the kill bit set, so that only the strobe refuses it
    await env.write_ok(Reg.CONTROL, 1)
    await env.write_ok(Reg.LEDGER_KEY, 1 << 16 | 3)
    for i, word in enumerate([77, 0, 0, 0, 0, 0]):
        await env.write_ok(Reg.LEDGER_DATA0 + 4 * i, word)
    await refused("LEDGER_WRITE", Reg.LEDGER_WRITE, 0)
    await env.write_ok(Reg.CONTROL, 0)
    ledger_kept = await env.check_ledger(1, 3)
    position, _ = await env.read(Reg.LEDGER_DATA0)
    open_buy, _ = await env.read(Reg.LEDGER_DATA0 + 8)

    # The old limits and reference price still hold after a full COMMIT
    await env.write_ok(Reg.COMMIT, 0)
    await env.wait_commit_done(8 * env.instruments)
    last = await verdict(env, rng, next(tokens))
    await env.check_counters()

    env.log.info("STATUS %#x then %#x, FORWARDED %d then %d, DEBUG_STATUS %#x", status_before, status_after,
                 forwarded_before, forwarded_after, debug_status)
    env.finish()
    wrong = {name: resps for name, resps in responses.items() if any(resp != Resp.SLVERR for resp in resps)}
    assert not wrong, f"commands answered other than SLVERR, by strobe {PARTIAL_STROBES}: {wrong}"
    assert len(responses) == 8
    assert first == 0 and last == 0, (first, last)
    bank_and_busy = STATUS_ACTIVE_BANK | STATUS_COMMIT_BUSY
    assert status_after & bank_and_busy == status_before & bank_and_busy, (status_before, status_after)
    assert forwarded_after == forwarded_before > 0, (forwarded_before, forwarded_after)
    assert debug_status & 3 == 3, f"DEBUG_STATUS {debug_status:#x}"
    assert ledger_data == [pattern, pattern], ledger_data
    assert oot_after == oot_before and any(word >> 31 for word in oot_before), (oot_before, oot_after)
    assert ledger_kept and (position, open_buy) == (0, 5), (ledger_kept, position, open_buy)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def zero_and_read_only_strobes(dut):
    env = Env(dut)
    rng = random.Random(38)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    await verdict(env, rng, 0x123)

    # A zero strobe on a read-write register changes nothing
    read_write = [Reg.CONTROL, Reg.ACCOUNT_KILL_LO, Reg.ACCOUNT_KILL_HI, Reg.WINDOW_LENGTH, Reg.GLOBAL_RATE,
                  Reg.REF_PRICE, Reg.REF_FLAGS, Reg.LEDGER_KEY, Reg.OOT_SET]
    read_write += [Reg.INST_DATA0 + 4 * i for i in range(INST_DATA_WORDS)]
    read_write += [Reg.ACCT_DATA0 + 4 * i for i in range(ACCT_DATA_WORDS)]
    read_write += [Reg.LEDGER_DATA0 + 4 * i for i in range(LEDGER_DATA_WORDS)]
    await env.write_burst([(address, rng.getrandbits(32)) for address in read_write])
    held = [(await env.read(address))[0] for address in read_write]
    zero = [await env.write_strobe(address, rng.getrandbits(32), 0) for address in read_write]
    kept = [(await env.read(address))[0] for address in read_write]
    await env.write_burst([(address, 0) for address in read_write] + [(Reg.WINDOW_LENGTH, 100)])

    # Partial strobes on read-only registers answer OKAY and change nothing
    read_only = [Reg.ID, Reg.CONFIG, Reg.STATUS, Reg.DEBUG_STATUS, Reg.FORWARDED, Reg.MALFORMED_REPORT,
                 Reg.OOT_DATA, Reg.OOT_DATA + 0x3C]
    before = [(await env.read(address))[0] for address in read_only]
    ro_responses = [await env.write_strobe(address, rng.getrandbits(32), strobe)
                    for address in read_only for strobe in (0x0, 0x1, 0x6, 0xA, 0x7)]
    after = [(await env.read(address))[0] for address in read_only]
    await env.check_counters()

    env.finish()
    assert all(resp == Resp.OKAY for resp in zero), zero
    changed = [(hex(address), hex(a), hex(b)) for address, a, b in zip(read_write, held, kept) if a != b]
    assert not changed, f"zero strobe changed (address, before, after): {changed}"
    assert all(resp == Resp.OKAY for resp in ro_responses), ro_responses
    assert after == before and before[0] == ID_VALUE, [hex(value) for value in before + after]


# SUB-WORD ADDRESSES AND STORED BITS

READ_WRITE = (
    [Reg.CONTROL, Reg.ACCOUNT_KILL_LO, Reg.ACCOUNT_KILL_HI, Reg.WINDOW_LENGTH, Reg.GLOBAL_RATE]
    + [Reg.INST_DATA0 + 4 * i for i in range(INST_DATA_WORDS)]
    + [Reg.ACCT_DATA0 + 4 * i for i in range(ACCT_DATA_WORDS)]
    + [Reg.REF_PRICE, Reg.REF_FLAGS, Reg.LEDGER_KEY, Reg.OOT_SET]
    + [Reg.LEDGER_DATA0 + 4 * i for i in range(LEDGER_DATA_WORDS)]
)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def sub_word_stores(dut):
    env = Env(dut)
    rng = random.Random(39)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    tokens = iter(range(0xA00, 0xB00))

    # Bytes and halfwords at their own addresses, as cocotbext-axi puts them on AWADDR and WSTRB
    stores = [
        (Reg.CONTROL, 0x00F, b"\xff"),
        (Reg.CONTROL, 0x00E, b"\x05"),
        (Reg.CONTROL, 0x00C, b"\x01"),
        (Reg.CONTROL, 0x00D, b"\xff\xff"),
        (Reg.CONTROL, 0x00C, b"\x00\xff"),
        (Reg.CONTROL, 0x00E, b"\xff\xff"),
        (Reg.GLOBAL_RATE, 0x01F, b"\x12"),
        (Reg.GLOBAL_RATE, 0x01C, b"\x34\x56"),
        (Reg.GLOBAL_RATE, 0x01E, b"\xff\xff"),
        (Reg.GLOBAL_RATE, 0x01D, b"\x00"),
        (Reg.LEDGER_KEY, 0x082, b"\x02"),
        (Reg.LEDGER_KEY, 0x080, b"\x03\x00"),
        (Reg.LEDGER_KEY, 0x083, b"\xa5"),
        (Reg.LEDGER_KEY, 0x081, b"\x01\x07"),
        (Reg.ACCOUNT_KILL_LO, 0x010, b"\x02"),
        (Reg.ACCOUNT_KILL_LO, 0x013, b"\xff"),
        (Reg.ACCOUNT_KILL_LO, 0x011, b"\xff\xff"),
        (Reg.ACCOUNT_KILL_LO, 0x012, b"\x00\x00"),
        (Reg.INST_DATA0 + 8, 0x04B, b"\x11"),
        (Reg.INST_DATA0 + 8, 0x048, b"\x44\x33"),
        (Reg.INST_DATA0 + 8, 0x04A, b"\x22"),
        (Reg.INST_DATA0 + 8, 0x049, b"\xcc\xbb"),
    ]
    await env.write_burst([(register, rng.getrandbits(32)) for register in sorted({row[0] for row in stores})])
    rows = []
    for register, address, data in stores:
        resp = await env.sub_word_write(address, data)
        expected = env.model.stored_value(register)
        value, _ = await env.read(register)
        rows.append((hex(address), data.hex(), resp, hex(value), hex(expected)))

    # The kill bit written by a byte store rejects the next order, and a store to its other bytes does not
    await env.write_burst([(Reg.CONTROL, 0), (Reg.ACCOUNT_KILL_LO, 0), (Reg.GLOBAL_RATE, MASK32)])
    kills = []
    for address, data in ((0x00C, b"\x01"), (0x00D, b"\x00"), (0x00E, b"\x00\x00"), (0x00C, b"\x00"),
                          (0x00F, b"\x01"), (0x00C, b"\xfe\x01")):
        await env.sub_word_write(address, data)
        killed = env.model.stored_value(Reg.CONTROL) & 1
        kills.append((hex(address), data.hex(), killed, await verdict(env, rng, next(tokens))))

    # An account kill bit written by a byte store
    account_kills = []
    for data in (b"\x02", b"\x00"):
        await env.sub_word_write(0x010, data)
        killed = env.model.account_killed(1)
        account_kills.append((data.hex(), killed, await verdict(env, rng, next(tokens))))
    await env.write_ok(Reg.CONTROL, 0)
    await env.check_counters()

    env.log.info("sub-word stores (address, data, resp, read, model): %s", rows)
    env.log.info("kill by byte store (address, data, model KILL, verdict): %s", kills)
    env.finish()
    wrong = [row for row in rows if row[2] != Resp.OKAY or row[3] != row[4]]
    assert not wrong, f"(address, data, resp, read, model): {wrong}"
    assert [kill for _, _, kill, _ in kills] == [1, 1, 1, 0, 0, 0], kills
    assert all(code == (Reason.KILL if kill else 0) for _, _, kill, code in kills), kills
    assert account_kills == [("02", True, Reason.ACCOUNT_KILL), ("00", False, 0)], account_kills


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def sub_word_reads_return_the_word(dut):
    env = Env(dut)
    await env.start()
    await env.write_ok(Reg.CONTROL, 1)
    await env.write_ok(Reg.INST_DATA0 + 8, 0x11223344)
    reads = []
    for address, length in ((0x00D, 1), (0x00C, 1), (0x00E, 2), (0x049, 1), (0x04B, 1), (0x04A, 2), (0x003, 1)):
        before = len(env.read_log)
        env.csr_outstanding += 1
        try:
            result = await env.csr.read(address, length)
        finally:
            env.csr_outstanding -= 1
        word = env.model.stored_value(address)
        if word is None:
            word = ID_VALUE
        beat = env.read_log[before:]
        reads.append((hex(address), result.data.hex(), [(hex(d), r) for d, r in beat], hex(word)))
    await env.write_ok(Reg.CONTROL, 0)
    env.log.info("sub-word reads (address, bytes, RDATA and RRESP, model word): %s", reads)
    env.finish()
    wrong = [row for row in reads if row[2] != [(row[3], Resp.OKAY)]]
    assert not wrong, f"(address, bytes, beats, model word): {wrong}"


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def stored_bits(dut):
    env = Env(dut)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    await env.write_burst([(address, MASK32) for address in READ_WRITE])
    expected = [env.model.stored_value(address) for address in READ_WRITE]
    values = [(await env.read(address))[0] for address in READ_WRITE]
    kill_high, _ = await env.read(Reg.ACCOUNT_KILL_HI)

    # Range checks of the commands see the fields only
    oot_all_ones = await env.write(Reg.OOT_READ, 0)
    await env.write_ok(Reg.OOT_SET, env.sets)
    oot_beyond = await env.write(Reg.OOT_READ, 0)
    await env.write_ok(Reg.OOT_SET, 0xFFFF0000 | env.sets - 1)
    oot_high = await env.write(Reg.OOT_READ, 0)
    await env.write_ok(Reg.OOT_SET, env.sets - 1)
    oot_last = await env.write(Reg.OOT_READ, 0)
    await env.write_ok(Reg.LEDGER_KEY, 0xFF000000 | 1 << 16 | 3)
    ledger_key = await env.write(Reg.LEDGER_READ, 0)
    await ClockCycles(dut.i_clk, 24)
    await env.write_burst([(address, 0) for address in READ_WRITE] + [(Reg.WINDOW_LENGTH, 100)])
    await env.check_counters()

    rows = [(hex(address), hex(value), hex(model)) for address, value, model in zip(READ_WRITE, values, expected)]
    env.log.info("all ones read back (address, read, model): %s", rows)
    env.finish()
    wrong = [row for row in rows if row[1] != row[2]]
    assert not wrong, f"(address, read, model): {wrong}"
    if env.accounts <= 32:
        assert kill_high == 0, f"ACCOUNT_KILL_HI {kill_high:#x} with {env.accounts} accounts"
    responses = (oot_all_ones, oot_beyond, oot_high, oot_last, ledger_key)
    assert responses == (Resp.SLVERR, Resp.SLVERR, Resp.SLVERR, Resp.OKAY, Resp.OKAY), responses


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def debug_read_keeps_its_key(dut):
    env = Env(dut)
    rng = random.Random(40)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    token = 0x155
    other_set = (token + env.sets // 2) % env.sets
    await verdict(env, rng, token, account=1, instrument=3, quantity=9)
    await ClockCycles(dut.i_clk, 24)

    # Ledger: the key changes two cycles after the read's BVALID, while the read runs
    ledger_rows = []
    for account, instrument in ((1, 3), (2, 5)):
        other = (3 - account, 8 - instrument)
        await env.write_ok(Reg.LEDGER_KEY, account << 16 | instrument)
        await env.write_burst([(Reg.LEDGER_READ, 0), (Reg.LEDGER_KEY, other[0] << 16 | other[1])])
        distance = env.write_log[-1][0] - env.write_log[-2][0]
        await ClockCycles(dut.i_clk, 24)
        words = [(await env.read(Reg.LEDGER_DATA0 + 4 * i))[0] for i in range(LEDGER_DATA_WORDS)]
        expected = env.model.encode_ledger(env.model.ledger_entry(account, instrument))
        later = env.model.encode_ledger(env.model.ledger_entry(*other))
        ledger_rows.append((distance, words, expected, later))

    # Open-order table: the same with OOT_SET and OOT_READ
    oot_rows = []
    for index, other in ((token % env.sets, other_set), (other_set, token % env.sets)):
        await env.write_ok(Reg.OOT_SET, index)
        await env.write_burst([(Reg.OOT_READ, 0), (Reg.OOT_SET, other)])
        distance = env.write_log[-1][0] - env.write_log[-2][0]
        await ClockCycles(dut.i_clk, 24)
        words = [(await env.read(Reg.OOT_DATA + 4 * i))[0] for i in range(OOT_WAYS * 4)]
        expected = [w for way in env.model.oot_ways(index) for w in (way.words() if way else [0, 0, 0, 0])]
        later = [w for way in env.model.oot_ways(other) for w in (way.words() if way else [0, 0, 0, 0])]
        oot_rows.append((distance, words, expected, later))

    env.log.info("ledger (BVALID distance, read, model for the read's key, model for the later key): %s",
                 ledger_rows)
    env.log.info("open-order set (BVALID distance, read, model for the read's set, model for the later set): %s",
                 oot_rows)
    env.finish()
    for distance, words, expected, later in ledger_rows + oot_rows:
        assert distance < DEBUG_READ_CYCLES, f"key written {distance} cycles after the read"
        assert expected != later, "the two keys hold the same data, so the test shows nothing"
        assert words == expected, ([hex(w) for w in words], [hex(w) for w in expected])


# LEDGER_DATA WRITE AGAINST THE DEBUG READ LOAD

LOAD_ENTRY = [0x1A2B3C4D, 0x80004E5F, 0x61728394, 0xA5B6, 0xC7D8E9FA, 0x0B1C]
LOAD_STROBES = (0x1, 0x6, 0x9, 0xE)
LOAD_LEAD = 10  # cycles from the start of the traffic to the LEDGER_READ


async def busy_ledger_read(env, rng, delay, probe):
    """LEDGER_READ in busy traffic, then probe() started delay cycles later.

    Returns the read's BVALID cycle, what the probe returned and the slot cycles around the read.
    """
    # Killed orders and unknown-token reports keep the ledger port busy without changing an entry. The load
    # then falls late enough for a write to reach the cycles before it, since writes are two cycles apart.
    slots = []

    def on_event(kind, item, cycle):
        if kind == "slot":
            slots.append(cycle)

    env.subscribers.append(on_event)
    for i in range(10):
        env.order_src.send_nowait(order_bytes(rng, 2, 5, token=0x100 + i, quantity=1, price=1000))
    for i in range(20):
        env.report_src.send_nowait(report_bytes(rng, ReportType.ACK, 0x7000 + i))
    await ClockCycles(env.dut.i_clk, LOAD_LEAD)
    start = cocotb.start_soon(env.write(Reg.LEDGER_READ, 0))
    await ClockCycles(env.dut.i_clk, delay)
    result = await probe()
    assert (await start) == Resp.OKAY, "LEDGER_READ refused"
    await env.quiesce()
    env.subscribers.remove(on_event)
    read_cycle = [cycle for cycle, a, _, _ in env.write_log if a == Reg.LEDGER_READ][-1]
    pattern = tuple(cycle - read_cycle for cycle in slots if -8 <= cycle - read_cycle <= DEBUG_READ_CYCLES)
    return read_cycle, result, pattern


async def ledger_load_trial(env, rng, word, strobe, delay, background, data):
    """LEDGER_READ in busy traffic, then a strobed LEDGER_DATA write delay cycles later.

    Returns the write offset from the read's BVALID, the word read back, the load offsets that the model
    still allows, and the slot cycles around the read.
    """
    address = Reg.LEDGER_DATA0 + 4 * word
    await env.write_ok(address, background)
    await env.quiesce()
    await ClockCycles(env.dut.i_clk, 3)

    async def probe():
        resp = await env.write_strobe(address, data, strobe)
        assert resp == Resp.OKAY, "LEDGER_DATA write refused"

    read_cycle, _, pattern = await busy_ledger_read(env, rng, delay, probe)
    write_cycle = [cycle for cycle, a, _, _ in env.write_log if a == address][-1]

    # The model drops every load cycle that does not explain the word read back
    words = [value for value, _ in await env.read_burst(
        [Reg.LEDGER_DATA0 + 4 * ((word + i) % LEDGER_DATA_WORDS) for i in range(LEDGER_DATA_WORDS)])]
    loads = {load - read_cycle for load in env.model.ledger_load_cycles()}
    return write_cycle - read_cycle, words[0], loads, pattern


async def start_with_restored_entry(env, account, instrument):
    """Start the gate, restore LOAD_ENTRY into one ledger entry and return that entry's LEDGER_DATA words."""
    await env.start()
    env.outputs_ready()
    await env.write_ok(Reg.CONTROL, 1)
    await env.write_ok(Reg.LEDGER_KEY, account << 16 | instrument)
    for i, value in enumerate(LOAD_ENTRY):
        await env.write_ok(Reg.LEDGER_DATA0 + 4 * i, value)
    await env.write_ok(Reg.LEDGER_WRITE, 0)
    return env.model.encode_ledger(env.model.ledger_entry(account, instrument))


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def ledger_data_write_meets_the_load(dut):
    env = Env(dut)
    rng = random.Random(41)
    account, instrument = 1, 3
    loaded = await start_with_restored_entry(env, account, instrument)

    # Sweep the write across the load, one trial per offset from the read's BVALID
    trials = []
    for word in range(LEDGER_DATA_WORDS):
        field = LEDGER_DATA_FIELDS[word]
        background = (loaded[word] ^ 0xA5A5A5A5) & MASK32
        data = ~loaded[word] & MASK32
        for strobe in LOAD_STROBES:
            for delay in range(1, 40):
                offset, seen, loads, pattern = await ledger_load_trial(env, rng, word, strobe, delay, background,
                                                                       data)
                trials.append((word, strobe, offset, seen, loads, pattern, background, data, field))
                if offset > DEBUG_READ_CYCLES + 2:
                    break

    # Exactly one load cycle explains every trial. The model allows none past the bound, so a later load fails
    # its read checks.
    common = set(range(DEBUG_READ_CYCLES + 1))
    sweeps = {}
    for word, strobe, offset, seen, loads, *_ in trials:
        common &= loads
        kind = "M" if max(loads) <= offset else "L" if min(loads) > offset else "?"
        sweeps.setdefault((word, strobe), []).append((offset, kind))
    for (word, strobe), row in sweeps.items():
        env.log.info("word %d strobe %#x (offset, merged or loaded): %s", word, strobe,
                     " ".join(f"{offset}{kind}" for offset, kind in row))
    patterns = {trial[5] for trial in trials}
    env.log.info("slot cycles from the read's BVALID: %s", sorted(patterns))
    env.log.info("load offsets that explain every trial: %s", sorted(common))
    env.finish()

    assert len(patterns) == 1, f"the traffic around the read differed between trials: {sorted(patterns)}"
    assert len(common) == 1, f"load offsets that explain every trial: {sorted(common)}"
    load = common.pop()
    uncovered = []
    for (word, strobe), row in sweeps.items():
        offsets = sorted({offset for offset, _ in row})
        if offsets[0] >= load or offsets[-1] <= DEBUG_READ_CYCLES or len(offsets) != offsets[-1] - offsets[0] + 1:
            uncovered.append((word, strobe, offsets))
    assert not uncovered, f"sweeps with a gap or not across the load: {uncovered}"

    # The write in the load cycle keeps its strobed bytes and takes the loaded value in the rest
    wrong = []
    for word, strobe, offset, seen, _, _, background, data, field in trials:
        if offset != load:
            continue
        merged = lanes(loaded[word], data, strobe) & field
        if seen != merged or merged in (loaded[word], lanes(background, data, strobe) & field):
            wrong.append((word, hex(strobe), hex(seen), hex(merged)))
    assert not wrong, f"write in the load cycle (word, strobe, read, expected): {wrong}"


# LOAD CYCLE SEEN BY READS

READ_SHIFTS = range(-3, 4)  # cycle a read samples, relative to its AR handshake


def sweep_row(trials):
    return " ".join(f"{offset}{'+' if seen else '-'}" for offset, seen in sorted(set(trials)))


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def ledger_load_cycle_seen_by_reads(dut):
    env = Env(dut)
    rng = random.Random(42)
    account, instrument = 1, 3
    loaded = await start_with_restored_entry(env, account, instrument)
    issues = []
    env.sample_hooks.append(
        lambda s: s.csr_read_issue is None or issues.append((env.cycle, s.csr_read_issue & ~3)))

    def issue_cycle(address):
        return [cycle for cycle, a in issues if a == address][-1]

    address = Reg.LEDGER_DATA0
    background = loaded[0] ^ 0xA5A5A5A5
    other = loaded[0] ^ 0x5A5A5A5A
    wrong = []

    # Read sampling against a plain write, with no debug read near
    plain = []
    for delay in range(8):
        await env.write_ok(address, background)
        await env.quiesce()
        task = cocotb.start_soon(env.write(address, other))
        await ClockCycles(dut.i_clk, delay)
        value, _ = await env.read(address)
        assert (await task) == Resp.OKAY, "LEDGER_DATA0 write refused"
        write_cycle = [cycle for cycle, a, _, _ in env.write_log if a == address][-1]
        plain.append((write_cycle, issue_cycle(address), value == other))
        if value not in (background, other):
            wrong.append(("plain", delay, hex(value)))

    # LEDGER_DATA0 read swept across the load
    data_reads = []
    patterns = set()
    for delay in range(40):
        await env.write_ok(address, background)
        await env.quiesce()
        await ClockCycles(dut.i_clk, 3)
        read_cycle, (value, _), pattern = await busy_ledger_read(env, rng, delay, lambda: env.read(address))
        patterns.add(pattern)
        data_reads.append((read_cycle, issue_cycle(address), value == loaded[0]))
        if value not in (background, loaded[0]):
            wrong.append(("data", delay, hex(value)))
        if data_reads[-1][1] - read_cycle > DEBUG_READ_CYCLES + 2:
            break

    # DEBUG_STATUS read swept across the start and the end of the read
    status_reads = []
    for delay in range(40):
        await env.quiesce()
        await ClockCycles(dut.i_clk, 3)
        read_cycle, (value, _), pattern = await busy_ledger_read(env, rng, delay,
                                                                 lambda: env.read(Reg.DEBUG_STATUS))
        patterns.add(pattern)
        status_reads.append((read_cycle, issue_cycle(Reg.DEBUG_STATUS), bool(value & DEBUG_LEDGER_DONE)))
        if status_reads[-1][1] - read_cycle > DEBUG_READ_CYCLES + 2:
            break

    # Strobed LEDGER_DATA2 writes swept across the load, judged by the model
    word = 2
    writes = []
    for strobe in (0x6, 0x9):
        for delay in range(1, 40):
            offset, seen, loads, pattern = await ledger_load_trial(env, rng, word, strobe, delay,
                                                                   loaded[word] ^ 0xA5A5A5A5, ~loaded[word] & MASK32)
            patterns.add(pattern)
            writes.append((offset, loads))
            if offset > DEBUG_READ_CYCLES + 2:
                break

    # A load one cycle early or late against its DEBUG_STATUS bit moves the data reads off the status reads, and a
    # load that keeps the loaded value in the written bytes puts the writes one cycle past the data reads.
    explained = []
    for load in range(DEBUG_READ_CYCLES + 1):
        if not all(load in loads for _, loads in writes):
            continue
        for data_shift in READ_SHIFTS:
            if any(seen != (write_cycle <= issue + data_shift) for write_cycle, issue, seen in plain):
                continue
            if any(seen != (read_cycle + load <= issue + data_shift) for read_cycle, issue, seen in data_reads):
                continue
            for status_shift in READ_SHIFTS:
                if all(done == (not read_cycle <= issue + status_shift < read_cycle + load)
                       for read_cycle, issue, done in status_reads):
                    explained.append((load, data_shift, status_shift))

    env.log.info("LEDGER_DATA0 read against a write (AR minus BVALID, new value seen): %s",
                 sweep_row((issue - write_cycle, seen) for write_cycle, issue, seen in plain))
    env.log.info("LEDGER_DATA0 read (AR minus the read's BVALID, loaded value seen): %s",
                 sweep_row((issue - read_cycle, seen) for read_cycle, issue, seen in data_reads))
    env.log.info("DEBUG_STATUS read (AR minus the read's BVALID, done seen): %s",
                 sweep_row((issue - read_cycle, done) for read_cycle, issue, done in status_reads))
    env.log.info("LEDGER_DATA2 write (offset, load offsets the model allows): %s",
                 " ".join(f"{offset}:{','.join(map(str, sorted(loads)))}" for offset, loads in writes))
    env.log.info("(load offset, data read shift, status read shift) that explain every trial: %s", explained)
    env.finish()

    assert not wrong, f"reads that are neither the old nor the loaded value: {wrong}"
    assert len(patterns) == 1, f"the traffic around the read differed between trials: {sorted(patterns)}"
    assert len(explained) == 1, f"(load offset, read shifts) that explain every trial: {explained}"


# READ TIMING

class ReadProbe:
    """Offers reads by hand in chosen cycles, and records the read handshakes and the model's answer to each read."""

    def __init__(self, env):
        self.env = env
        self.ar = []  # AR handshake cycles
        self.rvalid = []  # first RVALID cycle of each read
        self.r = []  # R handshake cycles
        self.answers = []  # per read: (pending read, RDATA, RRESP, (values, mask, responses) or None)
        self.valid = False
        env.sample_hooks.append(self._sample)
        env.subscribers.append(self._on_event)

    def _sample(self, s):
        if not s.rst_n:
            self.valid = False
            return
        cycle = self.env.cycle
        if s.csr_read_issue is not None:
            self.ar.append(cycle)
        if s.csr_read_valid and not self.valid:
            self.rvalid.append(cycle)
        if s.csr_read_done is not None:
            self.r.append(cycle)
        self.valid = bool(s.csr_read_valid) and s.csr_read_done is None

    def _on_event(self, kind, item, cycle):
        if kind == "csr_read":
            self.answers.append(item)

    def clear(self):
        self.ar.clear()
        self.rvalid.clear()
        self.r.clear()
        self.answers.clear()

    async def offer(self, cycle, address):
        """ARVALID high in exactly the given cycle, which must take the handshake; returns the model's answer."""
        env, dut = self.env, self.env.dut
        await env.drive_at(cycle)
        env.csr_outstanding += 1
        dut.i_csr_araddr.value = int(address)
        dut.i_csr_arvalid.value = 1
        await RisingEdge(dut.i_clk)
        dut.i_csr_arvalid.value = 0
        count = len(self.answers)
        await env.wait_for(lambda: len(self.answers) > count)
        env.csr_outstanding -= 1
        # The register master took the R beat into its sink, where a later read of its own would find it.
        await ClockCycles(dut.i_clk, 2)
        env.csr.read_if.r_channel.clear()
        return self.answers[count]


def exact(answer):
    """RDATA and the one value the model allows for it, or None when the model left the read unchecked."""
    pending, data, resp, rule = answer
    if rule is None or len(rule[0]) != 1 or rule[1] != MASK32 or resp not in rule[2]:
        return data, None
    return data, rule[0][0]


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def read_in_first_cycle_after_reset(dut):
    env = Env(dut)
    rng = random.Random(43)
    probe = ReadProbe(env)
    await env.start()
    env.outputs_ready()
    rows = []
    for address in (Reg.TIME_LO, Reg.FORWARDED, Reg.WINDOW_LENGTH, Reg.CONTROL, Reg.ID, Reg.STATUS):
        # State that the reset must clear: counters, a changed register and a running time base
        await env.configure_standard()
        for token in range(3):
            env.order_src.send_nowait(order_bytes(rng, 1, 3, token=0x600 + token, quantity=5, price=1000))
        await env.quiesce()
        await env.write_ok(Reg.WINDOW_LENGTH, 77)
        await env.write_ok(Reg.CONTROL, 1)

        dut.i_rst_n.value = 0
        await ClockCycles(dut.i_clk, 3)
        dut.i_rst_n.value = 1
        first = env.cycle + 1
        probe.clear()
        data, expected = exact(await probe.offer(first, address))
        rows.append((hex(address), probe.ar[0] - first, probe.rvalid[0] - first, data, expected))
        await env.wait_init()
    await env.check_counters()

    env.log.info("(address, AR and first RVALID from the first cycle after reset, read, model): %s", rows)
    env.finish()
    wrong = [row for row in rows if row[1:] != (0, READ_LATENCY, row[4], row[4]) or row[4] is None]
    assert not wrong, f"(address, AR offset, RVALID offset, read, model): {wrong}"


async def timed_burst(env, probe, addresses):
    """Back-to-back reads through the register master; returns the handshake cycles and the model's answers."""
    probe.clear()
    await env.read_burst(addresses)
    return list(zip(probe.ar, probe.rvalid, probe.r, probe.answers))


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def back_to_back_reads(dut):
    env = Env(dut)
    rng = random.Random(44)
    probe = ReadProbe(env)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()
    for token in range(4):
        env.order_src.send_nowait(order_bytes(rng, 1, 3, token=0x640 + token, quantity=5, price=1000))
    await env.quiesce()
    await env.write_burst([(Reg.INST_DATA0 + 4 * i, rng.getrandbits(32)) for i in range(INST_DATA_WORDS)])
    addresses = [Reg.TIME_LO, Reg.TIME_HI, Reg.ID, Reg.CONFIG, Reg.FORWARDED, Reg.WINDOW_LENGTH, Reg.TIME_LO,
                 Reg.CONTROL, Reg.TIME_HI]
    addresses += [Reg.INST_DATA0 + 4 * i for i in range(INST_DATA_WORDS)]

    # RREADY high: a read every READ_LATENCY + 1 cycles
    held_high = await timed_burst(env, probe, addresses)

    # RREADY low for a few cycles in front of every beat
    pattern = [True] * 4 + [False]
    env.csr_backpressure(r=itertools.cycle(pattern))
    held_low = await timed_burst(env, probe, addresses)
    env.csr.read_if.r_channel.clear_pause_generator()

    def gaps(rows):
        return [later[0] - earlier[2] for earlier, later in zip(rows, rows[1:])]

    env.log.info("RREADY high: AR, first RVALID and R cycles %s", [row[:3] for row in held_high])
    env.log.info("RREADY low in front of each beat: AR, first RVALID and R cycles %s", [row[:3] for row in held_low])
    env.finish()
    for rows in (held_high, held_low):
        assert len(rows) == len(addresses), f"{len(rows)} reads recorded for {len(addresses)}"
        assert all(rvalid - ar == READ_LATENCY for ar, rvalid, _, _ in rows), rows
        assert set(gaps(rows)) == {1}, f"cycles from an R handshake to the next AR handshake: {gaps(rows)}"
        answers = [exact(answer) for *_, answer in rows]
        wrong = [(hex(a), data, model) for a, (data, model) in zip(addresses, answers) if data != model]
        assert not wrong, f"(address, read, model): {wrong}"
    assert all(r == rvalid for _, rvalid, r, _ in held_high), held_high
    assert all(r > rvalid for _, rvalid, r, _ in held_low), held_low


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def counter_read_as_it_increments(dut):
    env = Env(dut)
    rng = random.Random(45)
    probe = ReadProbe(env)
    await env.start()
    await env.configure_standard()
    env.outputs_ready()

    # One order alone gives the cycles from its first beat to its output beat
    start = env.cycle + 8
    await env.send_at(env.order_src, order_bytes(rng, 1, 3, token=0x680, quantity=5, price=1000), start)
    await env.quiesce()
    latency = env.forwarded[-1].out_cycle - start

    trials = []
    for shift in range(-3, 4):
        token = 0x681 + shift + 3
        start = env.cycle + 8
        task = cocotb.start_soon(env.send_at(env.order_src, order_bytes(rng, 1, 3, token=token, quantity=5,
                                                                        price=1000), start))
        answer = await probe.offer(start + latency + shift - READ_SAMPLE_DELAY, Reg.FORWARDED)
        await task
        await env.quiesce()
        output = [order for order in env.forwarded if order.fields.token == token][-1].out_cycle
        data, expected = exact(answer)
        trials.append((answer[0].sample_cycle - output, data, expected, env.model.counter(Reg.FORWARDED)))
    await env.check_counters()

    env.log.info("FORWARDED read (sample cycle minus output cycle, read, model, count after the order): %s", trials)
    env.finish()
    assert all(data == expected for _, data, expected, _ in trials), trials
    assert {offset for offset, *_ in trials} == set(range(-3, 4)), trials
    # The count includes an order from the cycle after its output beat is transferred.
    assert all(data == (after if offset > 0 else after - 1) for offset, data, _, after in trials), trials


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def read_meets_write(dut):
    env = Env(dut)
    rng = random.Random(46)
    probe = ReadProbe(env)
    await env.start()

    # BVALID of a write on the idle port, counted from the cycle the write is started
    start = env.cycle + 4
    await env.drive_at(start)
    await env.write_ok(Reg.INST_DATA0 + 4, 0)
    response = env.write_log[-1][0] - start

    rows = []
    for address in (Reg.INST_DATA0 + 4, Reg.LEDGER_DATA0):
        for shift in range(-3, 4):
            old, new = rng.getrandbits(32), rng.getrandbits(32)
            await env.write_ok(address, old)
            start = env.cycle + 8
            await env.drive_at(start)
            write = cocotb.start_soon(env.write(address, new))
            answer = await probe.offer(start + response - shift, address)
            assert (await write) == Resp.OKAY
            bvalid = [cycle for cycle, a, _, _ in env.write_log if a == address][-1]
            data, expected = exact(answer)
            rows.append((hex(address), bvalid - probe.ar[-1], data == new, data, expected))

    env.log.info("read against a write (address, BVALID minus AR, new value read, read, model): %s", rows)
    env.finish()
    assert all(data == expected for *_, data, expected in rows), rows
    assert {offset for _, offset, *_ in rows} >= {-1, 0, 1, 2}, rows
    # A read returns the written value when the write's BVALID rises no later than the read's sample cycle.
    assert all(seen == (offset <= READ_SAMPLE_DELAY) for _, offset, seen, _, _ in rows), rows


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def time_read_across_carry(dut):
    env = Env(dut)
    probe = ReadProbe(env)
    await env.start()

    # The cycle counter is loaded through the testbench a few cycles short of a carry of its low half, because
    # simulation cannot run 2^32 cycles. The model is given the same value.
    rows = []
    for shift in range(-3, 4):
        high = 0x12345 + shift + 3
        await RisingEdge(dut.i_clk)
        preset = env.cycle + 1
        dut.u_rate.time_r.value = high << 32 | (MASK32 - 15)
        env.model.preset_time(preset, high << 32 | (MASK32 - 15))
        carry = preset + 16
        low = await probe.offer(carry + shift - READ_SAMPLE_DELAY, Reg.TIME_LO)
        later = await probe.offer(env.cycle + 4, Reg.TIME_HI)
        rows.append((low[0].sample_cycle - carry, high, low[0].time, exact(low), exact(later)))

    env.log.info("(TIME_LO sample minus carry cycle, preset high half, model time, TIME_LO (read, model), "
                 "TIME_HI (read, model)): %s", rows)
    env.finish()
    for offset, high, time, (low, low_model), (upper, upper_model) in rows:
        assert (low, upper) == (low_model, upper_model), rows
        assert upper << 32 | low == time, rows
        assert upper == (high + 1 if offset >= 0 else high), rows
