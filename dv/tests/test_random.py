"""Random mixed traffic: valid and malformed orders, reports, side-port writes, kills, limit commits and register
accesses, under backpressure on both output streams and on the register responses."""

import itertools
import os
import random
from collections import Counter, deque

import cocotb
from cocotb.triggers import ClockCycles, Lock

from model.gate import Order, refill_level
from model.records import (
    ACCT_DATA_WORDS,
    BEAT_BYTES,
    INST_DATA_WORDS,
    LEDGER_DATA_WORDS,
    MASK16,
    MASK32,
    MASK48,
    OOT_WAYS,
    OOT_WORDS_PER_WAY,
    ORDER_BEATS,
    SIDE_BUY,
    SIDE_SELL,
    STATUS_COMMIT_BUSY,
    Reason,
    Reg,
    ReportType,
    Resp,
)
from tb.env import AcctLimits, Env, InstLimits, budget_ns, phased_pauses, random_pauses
from tb.interactions import DISTANCES, GROUPS, pair_bin, reason_bin
from tb.stimulus import QUEUED_REPORTS, REPORT_NAMES, PairPlan, Session, Tokens, order_bytes, report_bytes

ORDERS = int(os.environ.get("PRG_RANDOM_ORDERS", 3000))
FULL_RUN = 3000
BUDGET_CYCLES = 200000
IDLE_SHARE = 0.06  # share of orders sent to unloaded accounts or instruments
HOT_SHARE = 0.5  # orders of the hot phase, as a share of the main phase
HOT_MINIMUM = 600  # so the short runs add to the interaction bins too
HOT_WINDOW_LENGTH = 20
HOT_GLOBAL_RATE = (64, 64)
HOT_PAUSES = (0.6, 0.1)  # output pause probability in the two halves of the hot phase
HOT_GAPS = 0.45  # share of hot orders followed by a gap
SATURATED_ORDERS = 24
PAIR_SHARE = 0.1  # cycles of the pair phase, as a share of those the test has run before it
PAIR_QUOTA = 6  # hits per pair bin in this run that the pair phase aims at
RATE_STALL_TRIES = 4  # bounded rounds that aim ACCOUNT_RATE rejects at a stalled reject stream
SINGLE_QUOTA = 3  # the same for the corner-case and reject bins it forms on purpose
PAIR_IDLE_ROUNDS = 8  # bursts in a row that aim at nothing end the phase
PAIR_SETS = 2  # open-order sets of the pair key
CLOSING_TYPES = (ReportType.FILL, ReportType.CANCEL, ReportType.REJECT)
COMMIT_LEAD = 8  # cycles from queueing a train that carries a COMMIT to its first beat
COMMIT_STAGE = 7  # ready cycles from an order's first beat to its commit
STALL_WAIT = 64  # cycles to wait for a stall or for queued reports before going on without
RATE_LEAD = 16  # fewest cycles from planning timed rate orders to the window rollover they aim at
TRAIN_BEATS = 12  # order beats ahead of a burst, so the first output beat stalls the gate behind the last
PAIR_QUANTITY = (8, 30)  # small enough that the key stays clear of its exposure limits

OUTPUT_PHASES = [
    ((100, 400), 0.0),
    ((20, 200), 0.3),
    ((20, 100), 0.8),
    ((150, 400), 1.0),
]
CSR_PHASES = [
    ((40, 200), 0.0),
    ((10, 80), 0.4),
    ((2, 12), 1.0),
]

STAGING = (
    [Reg.INST_DATA0 + 4 * i for i in range(INST_DATA_WORDS)]
    + [Reg.ACCT_DATA0 + 4 * i for i in range(ACCT_DATA_WORDS)]
    + [Reg.REF_PRICE, Reg.REF_FLAGS, Reg.LEDGER_KEY, Reg.OOT_SET]
    + [Reg.LEDGER_DATA0 + 4 * i for i in range(LEDGER_DATA_WORDS)]
)
SETTINGS = (Reg.CONTROL, Reg.ACCOUNT_KILL_LO, Reg.ACCOUNT_KILL_HI, Reg.WINDOW_LENGTH, Reg.GLOBAL_RATE)
UNMAPPED = (0x028, 0x02C, 0x05C, 0x07C, 0x0A8, 0x0AC, 0x0B8, 0x0FC, 0x140, 0x1FC, 0x258, 0x280, 0x298, 0x2B0,
            0x300, 0xFFC)
UNALIGNED = (0x001, 0x00D, 0x01E, 0x022, 0x043, 0x059, 0x06E, 0x071, 0x07A, 0x086, 0x0B5, 0x102, 0x203, 0x2AF)
READ_ONLY = (Reg.ID, Reg.CONFIG, Reg.STATUS, Reg.TIME_LO, Reg.TIME_HI, Reg.WINDOW_LO, Reg.WINDOW_HI,
             Reg.DEBUG_STATUS, Reg.FORWARDED, Reg.FORWARDED + 4 * Reason.COLLAR, Reg.REPORTS0 + 4 * ReportType.FILL,
             Reg.UNKNOWN_TOKEN, Reg.MALFORMED_REPORT, Reg.OOT_DATA, Reg.OOT_DATA + 0x24)
WRITE_ONLY = (Reg.COMMIT, Reg.COUNTER_CLEAR, Reg.INST_WRITE, Reg.ACCT_WRITE, Reg.REF_WRITE, Reg.LEDGER_READ,
              Reg.LEDGER_WRITE, Reg.OOT_READ)


class Traffic:
    def __init__(self, env, rng):
        self.env = env
        self.rng = rng
        self.session = Session(env, rng)
        self.tokens = Tokens(rng, self.session)
        # Spread the accounts over the table, so the top entries and the upper kill register are used too.
        count = env.accounts
        picked = [0, 1, 2, count // 2 - 1, count // 2, count - 3, count - 2, count - 1]
        loaded = sorted({a for a in picked if 0 <= a < count}) if count > 8 else list(range(count))
        self.idle_account = count - 2 if count <= 8 else count // 2 + 1
        size = env.instruments
        self.idle_instruments = [1, size // 2 + 3, size - 2]
        # The top entries start empty and are loaded by the first commit, so both the cleared tables and a bank
        # copy that stops one entry short change what orders see.
        self.late_account = count - 1
        self.late_instrument = size - 1
        self.accounts = [a for a in loaded if a not in (self.idle_account, self.late_account)]
        self.instruments = {}
        self.refs = {}
        self.account_limits = {}
        self.unloaded_accounts = {self.idle_account, self.late_account}
        self.unloaded_instruments = set(self.idle_instruments) | {self.late_instrument}
        self.loading = (set(), set())  # accounts and instruments that the next COMMIT loads
        self.staging = Lock()  # staging registers and the table commands that use them
        self.done = False
        self.hot = False
        self.hot_account = None
        self.hot_instrument = None
        self.hot_set = None
        self.hot_tokens = deque(maxlen=4)
        self.hot_codes = Counter()
        self.saturated_codes = Counter()
        self.saturating = False
        self.pair_rng = random.Random(0x9A1E)
        self.pair_tokens = set()
        self.pair_orders = {}  # beat 0 of each order of the pair phase -> the kind it is expected to commit as
        self.pair_rounds = Counter()
        self.commit_latency = 3  # cycles from starting a COMMIT write to its BVALID, corrected after each one

        self.epoch = 0
        self.epochs = {}
        self.unloaded_orders = set()
        self.epoch_orders = Counter()
        self.epoch_passes = Counter()
        self.passed_accounts = Counter()
        self.passed_instruments = Counter()
        self.idle_verdicts = Counter()
        self.commit_kinds = []
        self.register_rounds = Counter()
        self.strobe_rng = random.Random(0x57B)
        env.subscribers.append(self._on_event)

    def _on_event(self, kind, item, cycle):
        if kind == "csr_write":
            address, _, resp = item
            if address == Reg.COMMIT and resp == Resp.OKAY:
                self.epoch += 1
                self.unloaded_accounts -= self.loading[0]
                self.unloaded_instruments -= self.loading[1]
                self.loading = (set(), set())
        elif kind == "first_beat" and not self.saturating:
            self.epochs[item.seq] = self.epoch
            f = item.fields
            if f.account in self.unloaded_accounts or f.instrument in self.unloaded_instruments:
                self.unloaded_orders.add(item.seq)
        elif kind == "output":
            epoch = self.epochs.pop(item.seq, None)
            f = item.fields
            if (f.account, f.instrument) == (self.hot_account, self.hot_instrument):
                (self.saturated_codes if self.saturating else self.hot_codes)[item.code] += 1
            if epoch is not None:
                self.epoch_orders[epoch] += 1
            if item.seq in self.unloaded_orders:
                self.unloaded_orders.discard(item.seq)
                self.idle_verdicts[item.code] += 1
            if item.code == 0:
                if epoch is not None:
                    self.epoch_passes[epoch] += 1
                self.passed_accounts[f.account] += 1
                self.passed_instruments[f.instrument] += 1

    # LIMITS

    def instrument_limits(self):
        rng = self.rng
        return InstLimits(
            max_quantity=rng.choice([200, 400, 1000]),
            collar=rng.choice([10, 40, 200]),
            long_limit=rng.choice([300, 1000, 1 << 40]),
            short_limit=rng.choice([300, 1000, 1 << 40]),
        )

    def account_record(self, account):
        return AcctLimits(
            max_notional=self.rng.choice([200_000, 800_000, 1 << 63]),
            depth=2 if account == 0 else 8,
            refill=1 if account == 0 else 4,
        )

    def tables(self):
        rng = self.rng
        for k in range(12):
            instrument = k * (self.env.instruments // 12)
            base = rng.choice([1000, 2500, 4000, -3000, 50])
            self.instruments[instrument] = self.instrument_limits()
            self.refs[instrument] = (base, k != 11, k == 10)
        self.base_refs = dict(self.refs)
        for account in self.accounts:
            self.account_limits[account] = self.account_record(account)
        assert not self.unloaded_instruments & set(self.instruments)

    # STIMULUS

    def order(self):
        rng = self.rng
        env = self.env
        unloaded = sorted(self.unloaded_instruments)
        if unloaded and rng.random() < IDLE_SHARE:
            late = self.late_instrument in self.unloaded_instruments and rng.random() < 0.5
            instrument = self.late_instrument if late else rng.choice(unloaded)
            if instrument in self.refs:
                price = self.refs[instrument][0] + rng.choice([0, 0, rng.randint(-3, 3)])
            else:
                price = rng.randint(-2000, 5000)
            quantity_max = 400
        else:
            instrument = rng.choice(list(self.instruments))
            limits = self.instruments[instrument]
            price = self.refs[instrument][0] + rng.randint(-limits.collar * 13 // 10, limits.collar * 13 // 10)
            quantity_max = limits.max_quantity * 6 // 5
        roll = rng.random()
        if roll < IDLE_SHARE:
            account = rng.choice(sorted(self.unloaded_accounts))
        elif roll < 0.25:
            account = 0
        else:
            account = rng.choice(self.accounts)
        fields = dict(
            account=account,
            instrument=instrument,
            side=rng.choice([SIDE_BUY, SIDE_SELL]),
            token=self.tokens.fresh() if rng.random() > 0.03 else self.tokens.live(),
            quantity=rng.choice([rng.randint(1, 60), rng.randint(1, quantity_max)]),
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

    async def reports(self):
        while not self.done:
            while self.env.report_src.count() > 1:
                await ClockCycles(self.env.dut.i_clk, 1)
            record = self.hot_report() if self.hot else self.report()
            if record is not None:
                await self.env.send_report(record)
            await ClockCycles(self.env.dut.i_clk, self.rng.randint(0, 1 if self.hot else 8))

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
                valid, halt = self.hot_flags(instrument, valid, halt)
                await self.env.refp_write(instrument, price, valid, halt)
            else:
                async with self.staging:
                    valid, halt = self.hot_flags(instrument, valid, halt)
                    await self.env.ref_write(instrument, price, valid, halt)
            self.refs[instrument] = (price, valid, halt)

    def hot_flags(self, instrument, valid, halt):
        """The hot instrument keeps a valid, unhalted reference, so every bank epoch of the hot phase can pass."""
        if self.hot and instrument == self.hot_instrument:
            return True, False
        return valid, halt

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
                account = self.rng.choice(self.accounts + [self.idle_account])
                register = Reg.ACCOUNT_KILL_LO if account < 32 else Reg.ACCOUNT_KILL_HI
                await env.write_ok(register, 1 << (account % 32))
                await ClockCycles(env.dut.i_clk, self.rng.randint(1, 60))
                await env.write_ok(register, 0)
            else:
                await env.read(Reg.TIME_LO)
                await env.read(Reg.TIME_HI)
                await env.read(Reg.WINDOW_LO)
                await env.read(Reg.STATUS)

    # HOT KEY AND SET

    async def hot_phase(self, count):
        """Orders on one ledger key with their tokens in one open-order set, and dense reports on that set."""
        env = self.env
        rng = self.rng
        usable = [i for i in self.instruments if self.base_refs[i][1] and not self.base_refs[i][2]]
        self.hot_instrument = rng.choice(usable)
        self.hot_account = rng.choice([a for a in self.accounts if a != 0] or self.accounts)
        self.hot_set = rng.randrange(env.sets)
        self.hot = True
        price = self.base_refs[self.hot_instrument][0]
        async with self.staging:
            await env.ref_write(self.hot_instrument, price)
        self.refs[self.hot_instrument] = (price, True, False)
        await env.write_ok(Reg.WINDOW_LENGTH, HOT_WINDOW_LENGTH)
        await env.write_ok(Reg.GLOBAL_RATE, HOT_GLOBAL_RATE[0] | HOT_GLOBAL_RATE[1] << 16)
        env.report_src.set_pause_generator(random_pauses(rng, 0.05))
        # Frequent short stalls in the first half and rare ones in the second, for the stalled and unstalled bins.
        for pause in HOT_PAUSES:
            env.backpressure(fwd=random_pauses(rng, pause), rej=random_pauses(rng, pause))
            for _ in range(count // len(HOT_PAUSES)):
                while env.order_src.count() > 2:
                    await ClockCycles(env.dut.i_clk, 1)
                await env.send_order(self.hot_order())
                # A gap needs an empty source queue, or the source sends the next order back to back anyway.
                if rng.random() < HOT_GAPS:
                    while not env.order_src.idle():
                        await ClockCycles(env.dut.i_clk, 1)
                    await ClockCycles(env.dut.i_clk, rng.randint(1, 5))
        self.hot = False

    def hot_token(self):
        live = [t for t in self.session.live if t % self.env.sets == self.hot_set]
        if live and self.rng.random() < 0.04:
            return self.rng.choice(live)
        while True:
            token = self.hot_set + self.rng.randrange(self.tokens.space // self.env.sets) * self.env.sets
            if token not in self.session.live and token not in self.hot_tokens:
                return token

    def hot_order(self):
        rng = self.rng
        limits = self.instruments[self.hot_instrument]
        price = self.refs[self.hot_instrument][0]
        if rng.random() < 0.25:
            price += rng.choice([-1, 1]) * (limits.collar + rng.randint(1, 20))
        else:
            price += rng.randint(-limits.collar, limits.collar)
        token = self.hot_token()
        self.hot_tokens.append(token)
        side = rng.choice([SIDE_BUY, SIDE_SELL])
        return order_bytes(rng, self.hot_account, self.hot_instrument, side, token, rng.randint(1, 30), price)

    def hot_report(self):
        """Report types in even shares on the live tokens of the hot set, and some that the gate drops as unknown."""
        rng = self.rng
        live = [t for t in self.session.live if t % self.env.sets == self.hot_set]
        # Hold back while fewer than two orders are live, so a closing report is often followed by another.
        if len(live) < 2 and rng.random() < 0.7:
            return None
        kind = rng.choice(list(ReportType))
        if live and rng.random() > 0.15:
            return self.session.report_for(rng.choice(live), kind)
        # The newest order's own token usually lands before its commit or inside its install window.
        if self.hot_tokens and rng.random() < 0.5:
            token = self.hot_tokens[-1]
        else:
            token = self.hot_token()
        return report_bytes(rng, kind, token, rng.randint(1, 20))

    async def saturated_key(self, count):
        """Restore the hot ledger entry as saturated under kill, then send orders to it with the reject stream
        stalling now and then."""
        env = self.env
        rng = self.rng
        account, instrument = self.hot_account, self.hot_instrument
        await env.write_ok(Reg.CONTROL, 1)
        await env.quiesce()
        self.saturating = True
        entry = env.model.ledger_entry(account, instrument)
        position = entry.position & MASK48
        words = [
            position & MASK32,
            1 << 31 | position >> 32,
            entry.open_buy & MASK32,
            entry.open_buy >> 32,
            entry.open_sell & MASK32,
            entry.open_sell >> 32,
        ]
        await env.write_ok(Reg.LEDGER_KEY, account << 16 | instrument)
        for i, word in enumerate(words):
            await env.write_ok(Reg.LEDGER_DATA0 + 4 * i, word)
        await env.write_ok(Reg.LEDGER_WRITE, 0)
        price = self.base_refs[instrument][0]
        await env.ref_write(instrument, price)
        self.refs[instrument] = (price, True, False)
        await env.write_ok(Reg.CONTROL, 0)
        env.order_src.clear_pause_generator()
        env.order_src.pause = False
        env.backpressure(rej=random_pauses(rng, 0.5))
        for _ in range(count):
            side = rng.choice([SIDE_BUY, SIDE_SELL])
            await env.send_order(order_bytes(rng, account, instrument, side, self.tokens.fresh(), rng.randint(1, 20),
                                             price))
        await env.quiesce()

    # LIMIT COMMITS

    async def commits(self):
        """Swap the limit banks now and then, with or without new records in the shadow bank."""
        env = self.env
        rng = self.rng
        # The first commit waits a while (in cycles, scaled with the run), so orders meet the empty top entries.
        await ClockCycles(env.dut.i_clk, rng.randint(ORDERS // 2, ORDERS * 2 // 3))
        while not self.done:
            if self.commit_kinds:
                await ClockCycles(env.dut.i_clk, rng.randint(150, 600))
            if self.done:
                break
            # Both kinds come first, so the short runs have them too.
            if len(self.commit_kinds) < 2:
                kind = ("edit", "plain")[len(self.commit_kinds)]
            else:
                kind = rng.choice(["edit", "edit", "plain"])
            instruments = {}
            accounts = {}
            if kind == "edit":
                for instrument in rng.sample(sorted(self.instruments), rng.randint(1, 4)):
                    instruments[instrument] = self.instrument_limits()
                for account in rng.sample(self.accounts, rng.randint(0, 2)):
                    accounts[account] = self.account_record(account)
                if not self.commit_kinds:
                    await self.price_late_instrument()
                    instruments[self.late_instrument] = self.instrument_limits()
                    accounts[self.late_account] = self.account_record(self.late_account)
                async with self.staging:
                    for instrument, limits in instruments.items():
                        await env.load_instrument(instrument, limits)
                    for account, limits in accounts.items():
                        await env.load_account(account, limits)
                    self.loading = (set(accounts), set(instruments))
                    await env.write_ok(Reg.COMMIT, 0)
            else:
                await env.write_ok(Reg.COMMIT, 0)
            self.instruments.update(instruments)
            self.account_limits.update(accounts)
            if self.late_account in accounts and self.late_account not in self.accounts:
                self.accounts.append(self.late_account)
            self.commit_kinds.append(kind)

            # A table command right behind the COMMIT meets COMMIT_BUSY.
            if rng.random() < 0.5:
                async with self.staging:
                    command = rng.choice([Reg.INST_WRITE, Reg.ACCT_WRITE, Reg.COMMIT])
                    await env.write(command, 0)
            await env.wait_commit_done(8 * env.instruments)

    async def price_late_instrument(self):
        """Give the top instrument a reference price while its limits are still zero, and let orders meet it."""
        price = self.rng.choice([1000, -3000])
        async with self.staging:
            await self.env.ref_write(self.late_instrument, price)
        self.refs[self.late_instrument] = (price, True, False)
        self.base_refs[self.late_instrument] = (price, True, False)
        await ClockCycles(self.env.dut.i_clk, self.rng.randint(ORDERS // 6, ORDERS // 4))

    # REGISTER ACCESSES

    async def registers(self):
        rng = self.rng
        rounds = [self.staging_readback, self.bad_commands, self.odd_addresses, self.debug_reads]
        while not self.done:
            await ClockCycles(self.env.dut.i_clk, rng.randint(20, 150))
            step = rng.choice(rounds)
            await step()
            self.register_rounds[step.__name__] += 1

    async def staging_readback(self):
        env = self.env
        rng = self.rng
        values = {}
        for address in STAGING:
            if address == Reg.OOT_SET:
                values[address] = rng.randrange(2 * env.sets)
            elif address == Reg.LEDGER_KEY:
                values[address] = rng.getrandbits(24)
            else:
                values[address] = rng.getrandbits(32)
        # Half the writes carry a random strobe, from a generator of their own so the rest of the stimulus keeps
        # its sequence. The model decides what each one leaves.
        strobes = [self.strobe_rng.getrandbits(4) if self.strobe_rng.random() < 0.5 else 0xF for _ in values]
        async with self.staging:
            writes = [cocotb.start_soon(env.write_strobe(address, value, strobe))
                      for (address, value), strobe in zip(values.items(), strobes)]
            for write in writes:
                await write
            await env.read_burst(rng.sample(STAGING, len(STAGING)) + list(SETTINGS))

    async def bad_commands(self):
        """Commands whose index or key is out of range, issued back to back."""
        env = self.env
        rng = self.rng
        account = rng.choice(self.accounts)
        instrument = rng.choice(list(self.instruments))
        writes = [
            (Reg.INST_WRITE, rng.choice([env.instruments, rng.randint(env.instruments, MASK16)])),
            (Reg.ACCT_WRITE, rng.choice([env.accounts, rng.randint(env.accounts, 0xFF)])),
            (Reg.REF_WRITE, rng.choice([env.instruments, MASK16])),
            (Reg.LEDGER_KEY, env.accounts << 16 | instrument),
            (Reg.LEDGER_READ, 0),
            (Reg.LEDGER_KEY, account << 16 | env.instruments),
            (Reg.LEDGER_READ, 0),
            (Reg.LEDGER_WRITE, 0),
            (Reg.OOT_SET, env.sets),
            (Reg.OOT_READ, 0),
        ]
        head = writes[:3]
        tail = writes[3:]
        rng.shuffle(head)
        async with self.staging:
            await env.write_burst(head + tail)

    async def odd_addresses(self):
        """Unmapped, unaligned, read-only and write-only addresses, mixed with reads of live registers."""
        env = self.env
        rng = self.rng
        unmapped = rng.sample(UNMAPPED, 4)
        tasks = [cocotb.start_soon(env.write(address, rng.getrandbits(32))) for address in unmapped]
        tasks += [cocotb.start_soon(env.write(address, rng.getrandbits(32))) for address in rng.sample(READ_ONLY, 3)]
        tasks += [cocotb.start_soon(env.read(address)) for address in unmapped + list(rng.sample(WRITE_ONLY, 4))]
        tasks += [cocotb.start_soon(env.read(address)) for address in rng.sample(READ_ONLY, 4)]
        for task in tasks:
            await task
        address = rng.choice(UNALIGNED)
        await env.byte_write(address, rng.getrandbits(8))
        await env.byte_read(rng.choice(UNALIGNED))

    async def debug_reads(self):
        """Debug reads in range while orders and reports use the tables; a repeat may meet the running read."""
        env = self.env
        rng = self.rng
        account = rng.choice(self.accounts + [self.idle_account])
        instrument = rng.choice(list(self.instruments) + self.idle_instruments)
        index = rng.randrange(env.sets)
        writes = [(Reg.LEDGER_KEY, account << 16 | instrument), (Reg.LEDGER_READ, 0), (Reg.OOT_SET, index),
                  (Reg.OOT_READ, 0)]
        if rng.random() < 0.5:
            writes.append(rng.choice([(Reg.LEDGER_READ, 0), (Reg.OOT_READ, 0)]))
        async with self.staging:
            await env.write_burst(writes)
            await ClockCycles(env.dut.i_clk, rng.randint(0, 24))
            words = [Reg.DEBUG_STATUS] + [Reg.LEDGER_DATA0 + 4 * i for i in range(LEDGER_DATA_WORDS)]
            way = rng.randrange(OOT_WAYS)
            words += [Reg.OOT_DATA + 4 * (OOT_WORDS_PER_WAY * way + i) for i in range(OOT_WORDS_PER_WAY)]
            await env.read_burst(words)

    # REPORT PAIRS

    async def report_pairs(self, quota):
        """Bursts of reports that wait through a stall and then take consecutive slots, all on one ledger key,
        with their types chosen so that the pairs this run has formed least come next."""
        env = self.env
        rng = self.pair_rng
        model = env.model
        self.pair_account = rng.choice([a for a in self.accounts if a not in (0, self.hot_account)]
                                       or [a for a in self.accounts if a != 0] or self.accounts)
        usable = [i for i in self.instruments if self.refs[i][1] and not self.refs[i][2] and i != self.hot_instrument]
        self.pair_instrument = rng.choice(usable)
        empty = [index for index in range(env.sets) if index != self.hot_set and free_ways(model, index) == OOT_WAYS]
        self.pair_sets = rng.sample(empty[:64], PAIR_SETS)
        self.quota = quota
        self.planner = PairPlan(rng, env.interactions.hits, quota, env.sets)
        env.order_src.clear_pause_generator()
        env.order_src.pause = False
        env.report_src.clear_pause_generator()
        env.report_src.pause = False
        env.csr_backpressure(b=itertools.repeat(False), r=itertools.repeat(False))
        # The phase gets a share of the cycles the test has run since initialisation, so it costs each
        # parameter set about the same share of its run time.
        start = model.cycle
        end = start + int(PAIR_SHARE * model.stats.cycles_after_init)
        idle = 0
        while model.cycle < end and idle < PAIR_IDLE_ROUNDS:
            if env.interactions.hits["rate_rollover account_at_commit"] < SINGLE_QUOTA:
                await self.emptied_at_rollover()
            idle = 0 if await self.pair_round() else idle + 1
        for _ in range(RATE_STALL_TRIES):
            if env.interactions.hits[reason_bin(Reason.ACCOUNT_RATE, True)] >= SINGLE_QUOTA:
                break
            await self.rate_rejects_stalled()

        # Close the key's orders, so the checks that follow see the sets as the main phases left them.
        env.outputs_ready()
        for token in sorted(self.pair_live()):
            await env.send_report(self.session.report_for(token, rng.choice(CLOSING_TYPES)))
        await env.quiesce()
        self.pair_rounds["cycles"] = model.cycle - start

    async def pair_round(self):
        env = self.env
        rng = self.pair_rng
        model = env.model
        hits = env.interactions.hits
        needs = [self.planner.need(stalled) for stalled in (False, True)]
        stalled = rng.random() * sum(needs) < needs[1] if sum(needs) else rng.random() < 0.5
        meet = hits["fill_meets_order fill d1"] < SINGLE_QUOTA and len(self.pair_live()) > 1
        commit = not meet and hits["commit_mid_burst edge"] < SINGLE_QUOTA and await self.commit_allowed()
        # The outputs of a stalled burst pause until all its events have committed.
        await env.wait_for(lambda: env.sources_idle() and not model.waiting and not model.inflight)
        env.outputs_ready()
        ahead = model.order_seq

        # order train
        # The stall holds the first output beat of the train, so the train's other beats keep the outputs busy
        # after the release and a stalled burst does stall. One-beat orders come first, then orders that open
        # tokens for later bursts. The first beat is a stalled reject when that bin needs hits.
        free = {index: free_ways(model, index) for index in self.pair_sets}
        carriers = max(1, min(TRAIN_BEATS // ORDER_BEATS, sum(free.values())))
        front = None
        if stalled and not meet and not commit:
            if self.pair_live() and hits[reason_bin(Reason.DUPLICATE_TOKEN, True)] < SINGLE_QUOTA:
                front = "duplicate"
            elif hits[reason_bin(Reason.ACCOUNT_KILL, True)] < SINGLE_QUOTA:
                front = "killed"
                await env.write_ok(*self.kill_bit(1))
        if meet or front is not None:
            carriers = min(carriers, 2)
        if commit:
            carriers = max(carriers, 2)
        train = [self.pair_order("one_beat") for _ in range(TRAIN_BEATS - ORDER_BEATS * carriers)]
        if front is not None:
            train[:ORDER_BEATS] = [self.pair_order(front, self.pair_sets[0])]

        # The tokens are kept together in as few sets as possible, so bursts also form pairs in the set group.
        for number in range(carriers):
            index = min(self.pair_sets, key=lambda index: (free[index] == 0, free[index]))
            if number == carriers - 1 and self.order_need("order_reject") > self.order_need("order_pass"):
                train.append(self.pair_order("order_reject", index))
            else:
                train.append(self.pair_order("order_pass" if free[index] > 0 else "full", index))
                free[index] -= 1
        if commit:
            await self.send_train_with_commit(train)
        else:
            for data in train:
                await env.send_order(data)

        # stall
        # The outputs pause once the beats of the orders ahead of the train have left.
        await env.wait_for(lambda: all(order.seq >= ahead for order, _ in model.plan.values()))
        env.backpressure(fwd=itertools.repeat(True), rej=itertools.repeat(True))
        await env.wait_for(env.order_src.idle)
        deadline = model.cycle + STALL_WAIT
        await env.wait_for(lambda: not int(env.dut.o_order_tready.value) or model.cycle > deadline)
        if front == "killed":
            await env.write_ok(*self.kill_bit(0))
        if int(env.dut.o_order_tready.value):
            self.pair_rounds["no stall"] += 1
            env.outputs_ready()
            return True

        # burst laid out from the events in flight
        start = model.ready_index
        earlier = []
        for event in model.inflight.values():
            index = event.fields.token % env.sets
            if event.slot is None or event.slot < start - 4 or index not in self.pair_sets:
                continue
            if isinstance(event, Order):
                kind = self.pair_orders.get(event.beat0, "order_reject")
            else:
                kind = REPORT_NAMES.get(event.fields.kind, "unknown")
            earlier.append((event.slot - start, (kind, index)))
        live = self.pair_live()
        free = {index: free_ways(model, index) - sum(event == ("order_pass", index) for _, event in earlier)
                for index in self.pair_sets}
        meet = meet and len(live) > 1
        if meet:
            # One paused cycle after the release lets the fill's last beat meet the order's first beat, while the
            # three queued reports keep the fill one slot ahead of the order.
            token = min(live, key=lambda token: live[token])
            del live[token]
            score, layout, delay = self.planner.plan(earlier, live, free, stalled, sizes=(4,), delays=(1,),
                                                     last=("fill", token, token % env.sets))
        else:
            score, layout, delay = self.planner.plan(earlier, live, free, stalled)
        for _, item, kind, token, index in layout:
            if item == "order":
                for _ in range(delay):
                    await env.send_order(self.pair_order("one_beat"))
                await env.send_order(self.pair_order(kind, index))
            elif kind == "unknown":
                await env.send_report(report_bytes(rng, rng.choice(list(ReportType)), self.pair_token(index),
                                                   rng.randint(1, 20)))
            else:
                report_type = next(t for t, name in REPORT_NAMES.items() if name == kind)
                await env.send_report(self.session.report_for(token, report_type))
        deadline = model.cycle + STALL_WAIT
        await env.wait_for(lambda: len(model.waiting) >= QUEUED_REPORTS or model.cycle > deadline)

        # release
        if meet:
            env.backpressure(fwd=one_pause(), rej=one_pause())
        elif stalled:
            env.backpressure(fwd=every_other_pause(), rej=every_other_pause())
        else:
            env.outputs_ready()
        self.pair_rounds["meet" if meet else "stalled" if stalled else "flowing"] += 1
        self.pair_rounds["score"] += score
        return bool(score or meet or commit or len(live) < 2)

    def kill_bit(self, value):
        """ACCOUNT_KILL register and value that set or clear the pair account's bit."""
        account = self.pair_account
        register = Reg.ACCOUNT_KILL_LO if account < 32 else Reg.ACCOUNT_KILL_HI
        return register, value << (account % 32)

    async def emptied_at_rollover(self):
        """Orders of account 0, whose bucket refills by one a window, timed so that one of them takes the last
        token and commits in the first cycle of a window, and another follows it four slots later."""
        env = self.env
        model = env.model
        account = 0
        env.outputs_ready()
        await env.wait_for(env.sources_idle)
        instrument = self.account_instrument(account)
        if instrument is None:
            return

        # The window counter the model holds is that of the next cycle.
        length = model.regs[Reg.WINDOW_LENGTH] or 1
        now = model.cycle + 1
        rollover = next(cycle for cycle in range(now + RATE_LEAD, now + RATE_LEAD + length)
                        if (model.win_c + cycle - now) % length == 0)
        window = model.win_w + (model.win_c + rollover - 1 - now) // length
        level, last = model.buckets.get(account, (0, 0))
        limits = model.acct_banks[model.active_bank][account]
        level = refill_level(level, last, limits.depth, limits.refill, window)
        if level not in (1, 2):
            return
        orders = [self.account_order(account, instrument) for _ in range(level + 1)]
        first = rollover - COMMIT_STAGE - ORDER_BEATS * (level - 1)

        source = env.order_src
        source.pause = True
        for data in orders:
            await env.send_order(data)
        await env.wait_for(lambda: model.cycle >= first - 1)
        source.pause = False
        self.pair_rounds["rollover"] += 1

    async def rate_rejects_stalled(self):
        """Orders of account 0, two more than its bucket holds, with the reject stream held until the pipeline
        stalls behind the first reject, so that ACCOUNT_RATE reject meets a stalled reject stream."""
        env = self.env
        model = env.model
        account = 0
        env.outputs_ready()
        await env.wait_for(env.sources_idle)
        instrument = self.account_instrument(account)
        if instrument is None:
            return
        limits = model.acct_banks[model.active_bank][account]
        for _ in range(limits.depth + 2):
            await env.send_order(self.account_order(account, instrument))
        env.backpressure(rej=itertools.repeat(True))
        deadline = model.cycle + STALL_WAIT
        await env.wait_for(lambda: not int(env.dut.o_order_tready.value) or model.cycle > deadline)
        env.outputs_ready()
        await env.quiesce()
        self.pair_rounds["rate stall"] += 1

    def account_instrument(self, account):
        """The priced, unhalted instrument outside the pair key on which the account has the least exposure, or
        None when that entry is saturated."""
        model = self.env.model
        entries = {i: model.ledger_entry(account, i) for i in self.instruments
                   if self.refs[i][1] and not self.refs[i][2] and i != self.pair_instrument}
        instrument = min(entries, key=lambda i: max(entries[i].position + entries[i].open_buy,
                                                     entries[i].open_sell - entries[i].position))
        return None if entries[instrument].saturated else instrument

    def account_order(self, account, instrument):
        """A one-lot order that passes on a key of its own, with a token outside the pair sets."""
        env = self.env
        rng = self.pair_rng
        entry = env.model.ledger_entry(account, instrument)
        side = SIDE_SELL if entry.position + entry.open_buy > entry.open_sell - entry.position else SIDE_BUY
        while True:
            token = rng.randrange(self.tokens.space)
            index = token % env.sets
            if index not in self.pair_sets and index != self.hot_set and free_ways(env.model, index) and \
                    token not in self.session.live and env.model.live_entry(token) is None:
                break
        return order_bytes(rng, account, instrument, side, token, 1, self.refs[instrument][0])

    async def commit_allowed(self):
        """COMMIT_BUSY is clear, asking STATUS when the model cannot tell."""
        busy = self.env.model.busy(self.env.model.cycle + 1)
        if busy is None:
            status, _ = await self.env.read(Reg.STATUS)
            busy = bool(status & STATUS_COMMIT_BUSY)
        return not busy

    async def send_train_with_commit(self, train):
        """Send the train from a known cycle and time a COMMIT so that its BVALID falls in the cycle before the
        last four-beat order's first beat."""
        env = self.env
        model = env.model
        source = env.order_src
        source.pause = True
        for data in train:
            await env.send_order(data)
        first = model.cycle + COMMIT_LEAD
        orders = sum(len(data) > BEAT_BYTES for data in train)
        boundary = first + sum(len(data) == BEAT_BYTES for data in train) + ORDER_BEATS * (orders - 1)
        write = boundary - 1 - self.commit_latency
        await env.wait_for(lambda: model.cycle >= first - 1)
        source.pause = False
        await env.drive_at(write)
        resp = await env.write(Reg.COMMIT, 0)
        if resp == Resp.OKAY:
            self.commit_latency = env.interactions.commits[-1] - write
        self.pair_rounds["commit"] += 1

    def order_need(self, kind):
        """Hits missing from the stalled pairs that begin with an order of the given kind."""
        hits = self.env.interactions.hits
        return sum(max(0, self.quota - hits[pair_bin(group, kind, later, distance, True)])
                   for group in GROUPS for later in REPORT_NAMES.values() for distance in DISTANCES)

    def pair_live(self):
        """Open orders of the pair key that reports can name, with their leaves."""
        model = self.env.model
        return {token: leaves for token, (leaves, _) in self.session.live.items()
                if token in self.pair_tokens and model.live_entry(token) is not None}

    def pair_token(self, index):
        """A token of the given set that neither the model nor the session holds."""
        env = self.env
        while True:
            token = index + self.pair_rng.randrange(self.tokens.space // env.sets) * env.sets
            if token not in self.session.live and env.model.live_entry(token) is None:
                return token

    def pair_order(self, kind, index=None):
        """An order on the pair key: one_beat, duplicate, order_reject (outside the collar), or one that passes
        unless its set is full or its account killed (order_pass, full, killed)."""
        rng = self.pair_rng
        account, instrument = self.pair_account, self.pair_instrument
        entry = self.env.model.ledger_entry(account, instrument)
        side = SIDE_SELL if entry.position + entry.open_buy > entry.open_sell - entry.position else SIDE_BUY
        price = self.refs[instrument][0]
        if kind == "order_reject":
            price += rng.choice([-1, 1]) * (self.instruments[instrument].collar + rng.randint(1, 20))
        if kind == "duplicate":
            token = rng.choice(sorted(self.pair_live()))
        else:
            token = self.pair_token(self.pair_sets[0] if index is None else index)
            if kind != "one_beat":
                self.pair_tokens.add(token)
        data = order_bytes(rng, account, instrument, side, token, rng.randint(*PAIR_QUANTITY), price,
                           beats=1 if kind == "one_beat" else ORDER_BEATS)
        self.pair_orders[int.from_bytes(data[:BEAT_BYTES], "little")] = \
            "order_pass" if kind == "order_pass" else "order_reject"
        return data


def free_ways(model, index):
    return sum(way is None for way in model.oot_ways(index))


def one_pause():
    """Ready, then paused for one cycle, then ready."""
    return itertools.chain([False, True], itertools.repeat(False))


def every_other_pause():
    """Paused in every other cycle, so every burst event that meets an output beat between its table read and
    its commit is stalled."""
    return itertools.cycle([False, True])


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
    env.csr_backpressure(b=phased_pauses(rng, CSR_PHASES), r=phased_pauses(rng, CSR_PHASES))
    env.order_src.set_pause_generator(random_pauses(rng, 0.01))
    env.report_src.set_pause_generator(random_pauses(rng, 0.2))
    tasks = [
        cocotb.start_soon(traffic.reports()),
        cocotb.start_soon(traffic.side_port()),
        cocotb.start_soon(traffic.kills()),
        cocotb.start_soon(traffic.commits()),
        cocotb.start_soon(traffic.registers()),
    ]
    await traffic.orders(ORDERS)
    await traffic.hot_phase(max(int(ORDERS * HOT_SHARE), HOT_MINIMUM))
    traffic.done = True
    for task in tasks:
        await task
    await traffic.saturated_key(SATURATED_ORDERS)
    await traffic.report_pairs(PAIR_QUOTA)
    env.order_src.clear_pause_generator()
    env.order_src.pause = False
    env.outputs_ready()
    await env.quiesce()

    for account in traffic.accounts + [traffic.idle_account]:
        for instrument in traffic.instruments:
            await env.check_ledger(account, instrument)
    for instrument in traffic.idle_instruments:
        await env.check_ledger(traffic.accounts[-1], instrument)
    for token in list(traffic.session.live)[:32]:
        await env.check_oot_set(token % env.sets)
    await env.check_counters()

    codes = sorted({order.code for order in env.rejected})
    stats = env.model.stats
    env.log.info("reject reasons seen: %s", [Reason(c).name for c in codes])
    env.log.info("session: %d live, %d closed", len(traffic.session.live), traffic.session.closed)
    env.log.info("commits %s; orders and passes per bank epoch %s / %s", traffic.commit_kinds,
                 dict(sorted(traffic.epoch_orders.items())), dict(sorted(traffic.epoch_passes.items())))
    env.log.info("orders to unloaded accounts or instruments by code: %s", dict(traffic.idle_verdicts))
    env.log.info("hot key (%d, %d) and set %d by code: %s; after saturation: %s", traffic.hot_account,
                 traffic.hot_instrument, traffic.hot_set, dict(traffic.hot_codes), dict(traffic.saturated_codes))
    env.log.info("pair phase on key (%d, %d) and sets %s: %s", traffic.pair_account, traffic.pair_instrument,
                 traffic.pair_sets, dict(traffic.pair_rounds))
    env.log.info("register rounds %s, CSR reads checked %d, BREADY low %d cycles, RREADY low %d cycles",
                 dict(traffic.register_rounds), stats.reads_checked, env.monitor.b_stalls, env.monitor.r_stalls)
    missing = set(range(Reason.FRAMING, Reason.GLOBAL_RATE + 1)) - set(codes)
    env.finish()

    assert len(env.forwarded) > ORDERS // 10, "too few orders passed for the traffic to mean much"
    assert traffic.commit_kinds[:1] == ["edit"], f"commits {traffic.commit_kinds}"
    assert traffic.unloaded_instruments == set(traffic.idle_instruments), "the top entries were never loaded"
    assert env.monitor.b_stalls and env.monitor.r_stalls, "BREADY or RREADY never held low"
    assert traffic.idle_verdicts.get(0, 0) == 0, "an order on an unloaded account or instrument passed"
    assert sum(traffic.idle_verdicts.values()) > ORDERS // 100, f"unloaded targets: {dict(traffic.idle_verdicts)}"
    assert len(traffic.register_rounds) == 4, f"register rounds {dict(traffic.register_rounds)}"
    assert traffic.hot_codes[0] and traffic.hot_codes[Reason.OOT_FULL], f"hot key: {dict(traffic.hot_codes)}"
    assert traffic.saturated_codes == {Reason.LEDGER_SATURATED: SATURATED_ORDERS}, \
        f"saturated key: {dict(traffic.saturated_codes)}"
    busy_epochs = [e for e, n in traffic.epoch_orders.items() if e is not None and n >= 40]
    idle_epochs = [e for e in busy_epochs if not traffic.epoch_passes.get(e)]
    assert not idle_epochs, f"no order passed in bank epochs {idle_epochs}"
    if ORDERS >= FULL_RUN:
        assert not missing, f"reasons never produced: {[Reason(c).name for c in sorted(missing)]}"
        kinds = Counter(traffic.commit_kinds)
        assert kinds["plain"] >= 2 and kinds["edit"] >= 2, f"commits {traffic.commit_kinds}"
        quiet_accounts = [a for a in traffic.accounts if not traffic.passed_accounts[a]]
        quiet_instruments = [i for i in traffic.instruments if traffic.base_refs[i][1] and not traffic.base_refs[i][2]
                             and not traffic.passed_instruments[i]]
        assert not quiet_accounts and not quiet_instruments, f"no pass on {quiet_accounts} / {quiet_instruments}"
    else:
        assert len(codes) >= 12, f"short run produced only {[Reason(c).name for c in codes]}"
