"""Random mixed traffic: valid and malformed orders, reports, side-port writes and kills under backpressure."""

import os
import random

import cocotb
from cocotb.triggers import ClockCycles

from model.records import MASK16, SIDE_BUY, SIDE_SELL, Reason, Reg, ReportType
from tb.env import AcctLimits, Env, InstLimits, budget_ns, phased_pauses, random_pauses
from tb.stimulus import Session, Tokens, order_bytes, report_bytes

ORDERS = int(os.environ.get("PRG_RANDOM_ORDERS", 3000))
FULL_RUN = 3000
BUDGET_CYCLES = 200000

OUTPUT_PHASES = [
    ((100, 400), 0.0),
    ((20, 200), 0.3),
    ((20, 100), 0.8),
    ((150, 400), 1.0),
]


class Traffic:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.session = Session(env, rng)
        self.tokens = Tokens(rng, self.session)
        # Spread the accounts over the table, so the top entries and the upper kill register are used too.
        count = env.accounts
        picked = [0, 1, 2, count // 2 - 1, count // 2, count - 3, count - 2, count - 1]
        self.accounts = sorted({a for a in picked if 0 <= a < count}) if count > 8 else list(range(count))
        self.instruments = {}
        self.refs = {}
        self.account_limits = {}
        self.done = False

    def tables(self):
        rng = self.rng
        for k in range(12):
            instrument = k * (self.env.instruments // 12)
            base = rng.choice([1000, 2500, 4000, -3000, 50])
            self.instruments[instrument] = InstLimits(
                max_quantity=rng.choice([200, 400, 1000]),
                collar=rng.choice([10, 40, 200]),
                long_limit=rng.choice([300, 1000, 1 << 40]),
                short_limit=rng.choice([300, 1000, 1 << 40]),
            )
            self.refs[instrument] = (base, k != 11, k == 10)
        self.base_refs = dict(self.refs)
        for account in self.accounts:
            self.account_limits[account] = AcctLimits(
                max_notional=rng.choice([200_000, 800_000, 1 << 63]),
                depth=2 if account == 0 else 8,
                refill=1 if account == 0 else 4,
            )

    def order(self):
        rng = self.rng
        env = self.env
        instrument = rng.choice(list(self.instruments))
        limits = self.instruments[instrument]
        price = self.refs[instrument][0] + rng.randint(-limits.collar * 13 // 10, limits.collar * 13 // 10)
        fields = dict(
            account=0 if rng.random() < 0.25 else rng.choice(self.accounts),
            instrument=instrument,
            side=rng.choice([SIDE_BUY, SIDE_SELL]),
            token=self.tokens.fresh() if rng.random() > 0.03 else self.tokens.live(),
            quantity=rng.choice([rng.randint(1, 60), rng.randint(1, limits.max_quantity * 6 // 5)]),
            price=price,
        )
        roll = rng.random()
        if roll < 0.015:
            fields["version"] = rng.choice([0, 2, 0xFF])
        elif roll < 0.03:
            fields["length"] = rng.choice([0, 32, 63, 65, 0xFF])
        elif roll < 0.045:
            fields["account"] = rng.randint(env.accounts, 0xFF)
        elif roll < 0.06:
            fields["instrument"] = rng.randint(env.instruments, MASK16)
        elif roll < 0.075:
            fields["side"] = rng.randint(2, 0xFF)
        elif roll < 0.09:
            fields["quantity"] = 0
        elif roll < 0.11:
            fields["beats"] = rng.randint(1, 3)
        elif roll < 0.13:
            fields["beats"] = rng.randint(5, 7)
        elif roll < 0.14:
            fields["price"] = -price
        return order_bytes(rng, **fields)

    def report(self):
        rng = self.rng
        roll = rng.random()
        if roll < 0.04:
            kind = rng.choice([0, 6, 0xFF])
            return report_bytes(rng, kind, self.tokens.live())
        if roll < 0.06:
            return report_bytes(rng, ReportType.ACK, self.tokens.live(), beats=rng.choice([1, 3, 4]))
        if roll < 0.08:
            return report_bytes(rng, ReportType.CANCEL, self.tokens.live(), version=2)
        if roll < 0.11:
            return report_bytes(rng, rng.choice(list(ReportType)), self.tokens.fresh(), rng.randint(0, 50))
        return self.session.next_report()

    async def orders(self, count):
        for _ in range(count):
            while self.env.order_src.count() > 2:
                await ClockCycles(self.env.dut.i_clk, 1)
            await self.env.send_order(self.order())
            if self.rng.random() < 0.2:
                await ClockCycles(self.env.dut.i_clk, self.rng.randint(1, 12))
        self.done = True

    async def reports(self):
        while not self.done:
            while self.env.report_src.count() > 1:
                await ClockCycles(self.env.dut.i_clk, 1)
            record = self.report()
            if record is not None:
                await self.env.send_report(record)
            await ClockCycles(self.env.dut.i_clk, self.rng.randint(0, 8))

    async def side_port(self):
        while not self.done:
            await ClockCycles(self.env.dut.i_clk, self.rng.randint(5, 40))
            instrument = self.rng.choice(list(self.instruments))
            base, valid, halt = self.base_refs[instrument]
            price = base + self.rng.randint(-5, 5)
            if self.rng.random() < 0.04:
                valid = not valid
            if self.rng.random() < 0.04:
                halt = not halt
            if self.rng.random() < 0.5:
                await self.env.refp_write(instrument, price, valid, halt)
            else:
                await self.env.ref_write(instrument, price, valid, halt)
            self.refs[instrument] = (price, valid, halt)

    async def kills(self):
        env = self.env
        while not self.done:
            await ClockCycles(env.dut.i_clk, self.rng.randint(200, 800))
            roll = self.rng.random()
            if roll < 0.3:
                await env.write_ok(Reg.CONTROL, 1)
                await ClockCycles(env.dut.i_clk, self.rng.randint(1, 30))
                await env.write_ok(Reg.CONTROL, 0)
            elif roll < 0.6:
                env.dut.i_kill.value = 1
                await ClockCycles(env.dut.i_clk, self.rng.randint(1, 30))
                env.dut.i_kill.value = 0
            elif roll < 0.9:
                account = self.rng.choice(self.accounts)
                register = Reg.ACCOUNT_KILL_LO if account < 32 else Reg.ACCOUNT_KILL_HI
                await env.write_ok(register, 1 << (account % 32))
                await ClockCycles(env.dut.i_clk, self.rng.randint(1, 60))
                await env.write_ok(register, 0)
            else:
                await env.read(Reg.TIME_LO)
                await env.read(Reg.TIME_HI)
                await env.read(Reg.WINDOW_LO)
                await env.read(Reg.STATUS)


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def random_mixed_traffic(dut):
    env = Env(dut)
    rng = random.Random(0x5EED)
    await env.start()
    traffic = Traffic(env, rng)
    traffic.tables()
    await env.configure(traffic.instruments, traffic.account_limits, traffic.refs, window_length=40,
                        global_rate=(4, 2))

    env.backpressure(fwd=phased_pauses(rng, OUTPUT_PHASES), rej=phased_pauses(rng, OUTPUT_PHASES))
    env.order_src.set_pause_generator(random_pauses(rng, 0.01))
    env.report_src.set_pause_generator(random_pauses(rng, 0.2))
    tasks = [
        cocotb.start_soon(traffic.reports()),
        cocotb.start_soon(traffic.side_port()),
        cocotb.start_soon(traffic.kills()),
    ]
    await traffic.orders(ORDERS)
    for task in tasks:
        await task
    env.order_src.clear_pause_generator()
    env.order_src.pause = False
    env.outputs_ready()
    await env.quiesce()

    for account in traffic.accounts:
        for instrument in traffic.instruments:
            await env.check_ledger(account, instrument)
    for token in list(traffic.session.live)[:32]:
        await env.check_oot_set(token % env.sets)
    await env.check_counters()

    codes = sorted({order.code for order in env.rejected})
    env.log.info("reject reasons seen: %s", [Reason(c).name for c in codes])
    env.log.info("session: %d live, %d closed", len(traffic.session.live), traffic.session.closed)
    missing = set(range(Reason.FRAMING, Reason.GLOBAL_RATE + 1)) - set(codes) - {Reason.OOT_FULL, Reason.LEDGER_SATURATED}
    env.finish()
    assert len(env.forwarded) > ORDERS // 10, "too few orders passed for the traffic to mean much"
    if ORDERS >= FULL_RUN:
        assert not missing, f"reasons never produced: {[Reason(c).name for c in sorted(missing)]}"
    else:
        assert len(codes) >= 12, f"short run produced only {[Reason(c).name for c in codes]}"
