"""Self-tests of the reference model against cases worked by hand from the specification."""

import unittest

from .gate import LATENCY, READ_LATENCY, READ_SAMPLE_DELAY, Cycle, GateModel
from .records import (
    ID_VALUE,
    MASK32,
    Reason,
    Reg,
    ReportType,
    Resp,
    SIDE_BUY,
    SIDE_SELL,
    decode_order,
    order_beat0,
    report_beat0,
)

ACCOUNTS = 4
INSTRUMENTS = 256
OPEN_ORDERS = 512
SETS = OPEN_ORDERS // 4
INIT = ACCOUNTS * INSTRUMENTS + 3


class Bench:
    """Plays an ideal gate around the model: outputs always ready, the planned beat presented on time."""

    def __init__(self):
        self.model = GateModel(ACCOUNTS, INSTRUMENTS, OPEN_ORDERS)
        self.outputs = []
        self.order_beats = []
        self.report_beats = []
        self.kill = 0
        self.refp = None
        self.fwd_ready = 1
        self.rej_ready = 1
        self.held = None
        self.codes = []
        self.model.listeners.append(self._on_event)
        self.cycle(rst_n=0)
        self.cycle(rst_n=0)
        for _ in range(INIT):
            self.cycle(init=False)

    def cycle(self, rst_n=1, init=True, csr_write=None, gap=False, read_issue=None, read_done=None, strobe=0xF):
        m = self.model
        s = Cycle(rst_n=rst_n, kill=self.kill, csr_read_issue=read_issue, csr_read_valid=int(read_done is not None),
                  csr_read_done=read_done, csr_write_strobe=strobe)
        if rst_n:
            if self.held is None:
                self.held = m.expected_output(m.ready_index) if init else None
            if self.held is not None:
                stream, data, last = self.held
                setattr(s, stream + "_valid", 1)
                setattr(s, stream + "_data", data)
                setattr(s, stream + "_last", last)
            s.fwd_ready = self.fwd_ready
            s.rej_ready = self.rej_ready
            ready = self.held is None or getattr(s, self.held[0] + "_ready")
            if init:
                s.order_ready = int(ready)
                s.report_ready = int(len(m.waiting) < 3)
                s.refp_ready = int(not (csr_write and csr_write[0] == Reg.REF_WRITE))
            if init and ready and self.order_beats and not gap:
                s.order_valid = 1
                s.order_data, s.order_last = self.order_beats[0]
            if init and s.report_ready and self.report_beats:
                s.report_valid = 1
                s.report_data, s.report_last = self.report_beats[0]
            if self.refp is not None and s.refp_ready:
                s.refp_valid = 1
                s.refp_instrument, s.refp_price, s.refp_price_valid, s.refp_halt = self.refp
            s.csr_write = csr_write
        m.step(s)
        if rst_n and init:
            if s.order_valid:
                self.order_beats.pop(0)
            if s.report_valid:
                self.report_beats.pop(0)
            if self.held is not None and ready:
                self.outputs.append(self.held)
                self.held = None
            self.refp = None
        return s

    def idle(self, cycles):
        for _ in range(cycles):
            self.cycle()

    def csr(self, address, data, expect=Resp.OKAY, strobe=0xF):
        before = len(self.model.errors)
        self.cycle(csr_write=(int(address), data, expect), strobe=strobe)
        assert len(self.model.errors) == before, self.model.errors[before:]

    def read(self, address, data, resp=Resp.OKAY):
        """A read answered READ_LATENCY cycles after its address; returns the model errors it raised."""
        before = len(self.model.errors)
        self.cycle(read_issue=int(address))
        self.idle(READ_LATENCY - 1)
        self.cycle(read_done=(data, resp))
        found = self.model.errors[before:]
        del self.model.errors[before:]
        return found

    def order(self, beats=4, tlast_at=None, **fields):
        beat0 = order_beat0(**fields)
        last = beats - 1 if tlast_at is None else tlast_at
        for k in range(beats):
            self.order_beats.append((beat0 if k == 0 else 0x1000 + k, int(k == last)))
        return beat0

    def report(self, kind, token, quantity=0, beats=2, **fields):
        beat0 = report_beat0(kind, token, quantity, **fields)
        for k in range(beats):
            self.report_beats.append((beat0 if k == 0 else 0xAB, int(k == beats - 1)))

    def drain(self):
        for _ in range(64):
            if self.model.quiet() and not self.order_beats and not self.report_beats and self.held is None:
                break
            self.cycle()
        assert self.model.quiet()

    def _on_event(self, kind, item, cycle):
        if kind == "output":
            self.codes.append(item.code)

    def verdicts(self):
        """Codes of the orders output so far, 0 for a forwarded order."""
        return list(self.codes)

    def configure(self, instrument=7, account=1, max_quantity=1000, collar=50, long_limit=500, short_limit=500,
                  max_notional=10**9, depth=100, refill=100, price=1000, window_length=4, global_rate=(100, 100)):
        self.csr(Reg.WINDOW_LENGTH, window_length)
        self.csr(Reg.GLOBAL_RATE, global_rate[0] | global_rate[1] << 16)
        words = [max_quantity, collar, long_limit & MASK32, long_limit >> 32, short_limit & MASK32, short_limit >> 32]
        for i, word in enumerate(words):
            self.csr(Reg.INST_DATA0 + 4 * i, word)
        self.csr(Reg.INST_WRITE, instrument)
        for i, word in enumerate([max_notional & MASK32, max_notional >> 32, depth | refill << 16]):
            self.csr(Reg.ACCT_DATA0 + 4 * i, word)
        self.csr(Reg.ACCT_WRITE, account)
        self.csr(Reg.COMMIT, 0)
        self.csr(Reg.REF_PRICE, price & MASK32)
        self.csr(Reg.REF_FLAGS, 1)
        self.csr(Reg.REF_WRITE, instrument)
        self.idle(INSTRUMENTS + 8)


def base(**kw):
    fields = dict(account=1, instrument=7, side=SIDE_BUY, token=5, quantity=10, price=1000)
    fields.update(kw)
    return fields


class ModelTests(unittest.TestCase):
    def setUp(self):
        self.b = Bench()

    def tearDown(self):
        self.assertEqual(self.b.model.errors, [])

    def test_init_and_unconfigured_reject(self):
        b = self.b
        b.cycle()
        b.csr(Reg.INST_WRITE, 3)
        self.assertEqual(b.model.stats.init_cycles, INIT)
        b.order(**base())
        b.drain()
        self.assertEqual(b.verdicts(), [int(Reason.NO_REFERENCE)])

    def test_table_commands_refused_during_init(self):
        m = GateModel(ACCOUNTS, INSTRUMENTS, OPEN_ORDERS)
        m.step(Cycle(rst_n=0))
        m.step(Cycle(csr_write=(int(Reg.INST_WRITE), 0, Resp.OKAY)))
        m.step(Cycle(csr_write=(int(Reg.REF_WRITE), 0, Resp.SLVERR)))
        m.step(Cycle(csr_write=(int(Reg.WINDOW_LENGTH), 9, Resp.OKAY)))
        self.assertEqual(len(m.errors), 1)
        self.assertIn("expected SLVERR", m.errors[0])

    def test_pass_and_latency(self):
        b = self.b
        b.configure()
        start = b.model.ready_index
        beat0 = b.order(**base())
        b.drain()
        self.assertEqual(b.verdicts(), [0])
        self.assertEqual([o[1] for o in b.outputs], [beat0, 0x1001, 0x1002, 0x1003])
        self.assertEqual(b.model.stats.latency_ready, {LATENCY: 1})
        self.assertEqual(b.model.counter(Reg.FORWARDED), 1)
        entry = b.model.ledger_entry(1, 7)
        self.assertEqual((entry.position, entry.open_buy, entry.open_sell), (0, 10, 0))
        self.assertGreater(b.model.ready_index, start)

    def test_reason_priority(self):
        b = self.b
        b.configure()
        b.order(**base(price=1100, quantity=2000))
        b.order(**base(token=6, quantity=2000))
        b.order(**base(token=7, price=-1000, quantity=2000, version=2))
        b.order(**base(token=8, side=2, quantity=0))
        b.order(**base(token=9, account=ACCOUNTS))
        b.order(**base(token=10, instrument=INSTRUMENTS, length=63))
        b.drain()
        self.assertEqual(b.verdicts(), [12, 13, 2, 6, 4, 3])

    def test_notional_negative_price(self):
        b = self.b
        b.configure(max_notional=999_999, collar=5000, long_limit=10**6)
        b.order(**base(price=-1000, quantity=1000))
        b.order(**base(token=6, price=-999, quantity=1000))
        b.order(**base(token=8, price=1000, quantity=1000))
        b.drain()
        self.assertEqual(b.verdicts(), [14, 0, 14])

    def test_notional_huge_maximum_never_rejects(self):
        b = self.b
        b.configure(max_notional=1 << 63, collar=MASK32, max_quantity=MASK32, long_limit=(1 << 48) - 1,
                    price=0)
        b.order(**base(price=-(1 << 31), quantity=MASK32))
        b.drain()
        self.assertEqual(b.verdicts(), [0])

    def test_framing(self):
        b = self.b
        b.configure()
        b.order(beats=2, **base())  # truncated on beat 1
        b.order(beats=6, tlast_at=5, **base(token=6))  # over-long
        b.order(beats=1, **base(token=7))  # truncated on beat 0
        b.order(**base(token=8))
        b.drain()
        self.assertEqual(b.verdicts(), [1, 1, 1, 0])
        self.assertEqual(len(b.outputs), 3 + 4)
        self.assertEqual(b.model.counter(Reg.FORWARDED + 4), 3)

    def test_gap(self):
        b = self.b
        b.configure()
        b.order(**base())
        b.cycle()
        b.cycle(gap=True)
        b.order(**base(token=9))
        b.drain()
        self.assertEqual(b.verdicts(), [1, 0])

    def test_long_and_short_limits_with_fills(self):
        b = self.b
        b.configure(long_limit=100, short_limit=100)
        b.order(**base(token=1, quantity=60))
        b.order(**base(token=2, quantity=50))
        b.drain()
        b.report(ReportType.FILL, 1, 60)
        b.drain()
        b.order(**base(token=3, quantity=50))
        b.order(**base(token=4, quantity=150, side=SIDE_SELL))
        b.order(**base(token=5, quantity=160, side=SIDE_SELL))
        b.drain()
        self.assertEqual(b.verdicts(), [0, 18, 18, 0, 19])
        entry = b.model.ledger_entry(1, 7)
        self.assertEqual((entry.position, entry.open_buy, entry.open_sell), (60, 0, 150))

    def test_duplicate_and_full_set(self):
        b = self.b
        b.configure()
        for k in range(4):
            b.order(**base(token=3 + k * SETS, quantity=1))
        b.order(**base(token=3, quantity=1))
        b.order(**base(token=3 + 4 * SETS, quantity=1))
        b.drain()
        self.assertEqual(b.verdicts(), [0, 0, 0, 0, 15, 16])
        ways = b.model.oot_ways(3)
        self.assertEqual([w.token for w in ways], [3 + k * SETS for k in range(4)])
        b.report(ReportType.CANCEL, 3 + SETS)
        b.drain()
        b.order(**base(token=3 + 5 * SETS, quantity=1))
        b.drain()
        self.assertEqual(b.model.oot_ways(3)[1].token, 3 + 5 * SETS)

    def test_report_types(self):
        b = self.b
        b.configure()
        b.order(**base(token=1, quantity=10))
        b.order(**base(token=2, quantity=10, side=SIDE_SELL))
        b.drain()
        b.report(ReportType.ACK, 1)
        b.report(ReportType.PARTIAL_FILL, 1, 4)
        b.report(ReportType.PARTIAL_FILL, 2, 15)  # overfill
        b.report(ReportType.FILL, 1, 5)  # mismatch, leaves were 6
        b.report(ReportType.CANCEL, 1)  # unknown now
        b.report(ReportType.ACK, 1, beats=3)  # malformed
        b.report(ReportType.ACK, 1, version=3)  # malformed
        b.drain()
        m = b.model
        entry = m.ledger_entry(1, 7)
        self.assertEqual((entry.position, entry.open_buy, entry.open_sell), (4 + 5 - 15, 0, 0))
        self.assertEqual(m.counter(Reg.OVERFILL), 1)
        self.assertEqual(m.counter(Reg.FILL_MISMATCH), 1)
        self.assertEqual(m.counter(Reg.UNKNOWN_TOKEN), 1)
        self.assertEqual(m.counter(Reg.MALFORMED_REPORT), 2)
        self.assertEqual(m.counter(Reg.REPORTS0 + 4 * ReportType.PARTIAL_FILL), 2)
        self.assertIsNone(m.live_entry(1))

    def test_commit_records(self):
        b = self.b
        b.configure()
        records = []
        b.model.commit_hooks.append(records.append)
        b.order(**base(token=1, quantity=10))
        b.order(**base(token=1, quantity=10))  # duplicate
        b.order(**base(token=2, quantity=5, beats=3))  # framing, no slot
        b.drain()
        b.report(ReportType.ACK, 1)
        b.report(ReportType.ACK, 1)  # already acked, rewrites the row
        b.report(ReportType.PARTIAL_FILL, 1, 4)
        b.report(ReportType.CANCEL, 1)
        b.report(ReportType.FILL, 1, 3)  # token closed
        b.drain()
        kinds = [r.kind for r in records]
        self.assertEqual(kinds, ["order_pass", "order_reject", "ack", "ack", "partial_fill", "cancel", "unknown"])
        self.assertEqual([r.reason for r in records[:2]], [0, int(Reason.DUPLICATE_TOKEN)])
        self.assertTrue(all(r.set == 1 for r in records))
        self.assertEqual([r.key for r in records], [(1, 7)] * 6 + [None])
        self.assertEqual([r.ledger is None for r in records], [False, True, True, True, False, False, True])
        self.assertEqual([r.oot is None for r in records], [False, True, False, False, False, False, True])
        self.assertEqual((records[0].ledger.open_buy, records[4].ledger.position, records[4].ledger.open_buy), (10, 4, 6))
        self.assertEqual((records[4].oot[0].leaves, records[4].oot[0].filled), (6, 4))
        self.assertEqual(records[5].oot, [None] * 4)
        self.assertEqual([r.oot_read_cycle for r in records[:2]], [r.event.stage4_cycle for r in records[:2]])
        for r in records:
            self.assertEqual(r.slot, r.event.slot + 4)
            self.assertLess(r.oot_read_cycle, r.ledger_read_cycle)
            self.assertLess(r.ledger_read_cycle, r.cycle)

    def test_report_inside_unknown_window(self):
        b = self.b
        b.configure()
        b.order(**base(token=1))
        # The report becomes eligible right after the order's slot and takes one of the next slots.
        for _ in range(3):
            b.cycle()
        b.report(ReportType.ACK, 1)
        b.drain()
        self.assertEqual(b.model.counter(Reg.UNKNOWN_TOKEN), 1)
        self.assertFalse(b.model.live_entry(1).acked)

    def test_report_before_order_commits_first(self):
        b = self.b
        b.configure(long_limit=100)
        b.order(**base(token=1, quantity=100))
        b.drain()
        b.report(ReportType.CANCEL, 1)
        b.cycle()
        b.cycle()
        b.order(**base(token=2, quantity=100))
        b.drain()
        self.assertEqual(b.verdicts(), [0, 0])

    def test_rate_buckets(self):
        b = self.b
        b.configure(depth=2, refill=2, window_length=1000)
        b.idle(2000)
        b.order(**base(token=1, quantity=1))
        b.order(**base(token=2, quantity=1))
        b.order(**base(token=3, quantity=1))
        b.drain()
        self.assertEqual(b.verdicts(), [0, 0, 20])
        b.csr(Reg.WINDOW_LENGTH, 0)
        b.csr(Reg.GLOBAL_RATE, 1 | 1 << 16)
        b.order(**base(token=4, quantity=1))
        b.order(**base(token=5, quantity=1))
        b.drain()
        self.assertEqual(b.verdicts()[3:], [0, 0])
        b.csr(Reg.GLOBAL_RATE, 0)
        b.order(**base(token=6, quantity=1))
        b.drain()
        self.assertEqual(b.verdicts()[5:], [21])

    def test_commit_record_buckets(self):
        b = self.b
        b.configure(depth=2, refill=2, window_length=1000, global_rate=(3, 1))
        b.idle(4000)
        records = []
        b.model.commit_hooks.append(records.append)
        for token in (1, 2, 3):
            b.order(**base(token=token, quantity=1))
        b.drain()
        b.report(ReportType.ACK, 1)
        b.drain()
        self.assertEqual([r.kind for r in records], ["order_pass", "order_pass", "order_reject", "ack"])
        window = records[0].event.window
        self.assertGreaterEqual(window, 3)
        self.assertEqual(records[1].event.window, window)
        self.assertEqual([r.account_bucket for r in records], [(1, window), (0, window), None, None])
        self.assertEqual([r.global_bucket for r in records], [(2, window), (1, window), None, None])
        self.assertEqual(b.model.buckets[1], (0, window))

    def test_kill_pin_timing(self):
        b = self.b
        b.configure()
        b.order(**base(token=1))
        # First beat accepted in the next cycle, so its commit is six cycles after that.
        for _ in range(6):
            b.cycle()
        b.kill = 1
        b.cycle()
        b.kill = 0
        b.order(**base(token=2))
        for _ in range(7):
            b.cycle()
        b.kill = 1
        b.cycle()
        b.kill = 0
        b.drain()
        self.assertEqual(b.verdicts(), [8, 0])

    def test_kill_bit_in_commit_cycle(self):
        b = self.b
        b.configure()
        b.order(**base(token=1))
        for _ in range(7):
            b.cycle()
        b.csr(Reg.CONTROL, 1)
        b.csr(Reg.CONTROL, 0)
        b.drain()
        self.assertEqual(b.verdicts(), [8])

    def test_commit_bank_race(self):
        b = self.b
        b.configure(max_quantity=10)
        b.csr(Reg.INST_DATA0, 100)
        b.csr(Reg.INST_DATA0 + 8, 500)
        b.csr(Reg.INST_DATA0 + 16, 500)
        b.csr(Reg.INST_DATA0 + 4, 50)
        b.csr(Reg.INST_WRITE, 7)
        b.order(**base(token=1, quantity=20))
        b.csr(Reg.COMMIT, 0)
        b.order(**base(token=2, quantity=20))
        b.drain()
        self.assertEqual(b.verdicts(), [13, 0])
        b.csr(Reg.INST_WRITE, 7, expect=Resp.SLVERR)

    def test_reference_race(self):
        b = self.b
        b.configure(price=1000, collar=10)
        b.order(**base(token=1, price=2000))
        b.refp = (7, 2000, 1, 0)
        b.cycle()  # first beat accepted with the side-port write: seen
        b.drain()
        b.order(**base(token=2, price=3000))
        b.cycle()
        b.refp = (7, 3000, 1, 0)
        b.cycle()  # write in the stage-1 cycle: not seen
        b.drain()
        b.refp = (7, 3000, 1, 1)
        b.cycle()
        b.order(**base(token=3, price=3000))
        b.drain()
        self.assertEqual(b.verdicts(), [0, 12, 10])

    def test_saturation_by_overfill(self):
        b = self.b
        b.configure(long_limit=(1 << 48) - 1, max_quantity=MASK32, collar=MASK32, price=0)
        b.csr(Reg.CONTROL, 1)
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        top = (1 << 47) - 100
        for i, word in enumerate([top & MASK32, top >> 32, 0, 0, 0, 0]):
            b.csr(Reg.LEDGER_DATA0 + 4 * i, word)
        b.csr(Reg.LEDGER_WRITE, 0)
        b.csr(Reg.CONTROL, 0)
        b.order(**base(token=1, quantity=10, price=0))
        b.drain()
        b.report(ReportType.PARTIAL_FILL, 1, 1000)
        b.drain()
        b.order(**base(token=2, quantity=1, price=0))
        b.drain()
        entry = b.model.ledger_entry(1, 7)
        self.assertTrue(entry.saturated)
        self.assertEqual(entry.position, (1 << 47) - 1)
        self.assertEqual(b.verdicts(), [0, 17])
        b.csr(Reg.LEDGER_READ, 0)
        self.assertEqual(b.model.ledger_data[1] >> 31, 1)

    def test_ledger_write_refusals(self):
        b = self.b
        b.configure()
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        b.csr(Reg.LEDGER_WRITE, 0, expect=Resp.SLVERR)
        b.csr(Reg.CONTROL, 1)
        b.csr(Reg.LEDGER_KEY, ACCOUNTS << 16 | 7)
        b.csr(Reg.LEDGER_WRITE, 0, expect=Resp.SLVERR)
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        b.report(ReportType.ACK, 99)
        b.cycle()
        b.cycle()
        b.cycle()
        b.csr(Reg.LEDGER_WRITE, 0, expect=Resp.SLVERR)
        b.drain()
        b.csr(Reg.LEDGER_WRITE, 0)

    def output_next(self):
        """Step until the next cycle presents the first output beat of an order."""
        m = self.b.model
        for _ in range(64):
            planned = m.plan.get(m.ready_index)
            if planned is not None and planned[1] == 0:
                return
            self.b.cycle()
        self.fail("no output planned")

    def test_counter_clear_loses_event_before_bvalid(self):
        b = self.b
        b.configure()
        b.order(**base(token=1))
        self.output_next()
        b.cycle()
        b.csr(Reg.COUNTER_CLEAR, 0)
        b.drain()
        self.assertEqual(b.model.counter(Reg.FORWARDED), 0)

    def test_counter_clear_counts_event_in_bvalid_cycle(self):
        b = self.b
        b.configure()
        b.order(**base(token=1))
        self.output_next()
        b.csr(Reg.COUNTER_CLEAR, 0)
        b.drain()
        self.assertEqual(b.model.counter(Reg.FORWARDED), 1)

    def test_table_command_judged_on_cycle_before_bvalid(self):
        b = self.b
        b.csr(Reg.INST_WRITE, 3, expect=Resp.SLVERR)
        b.csr(Reg.INST_WRITE, 3)
        b.csr(Reg.REF_WRITE, 3)

    def test_commit_busy_from_cycle_after_bvalid(self):
        b = self.b
        b.cycle()
        b.csr(Reg.COMMIT, 0)
        b.csr(Reg.INST_WRITE, 3)
        b.csr(Reg.ACCT_WRITE, 1, expect=Resp.SLVERR)
        b.csr(Reg.COMMIT, 0, expect=Resp.SLVERR)
        b.csr(Reg.REF_WRITE, 3)
        self.assertEqual(b.read(Reg.STATUS, 0x7), [])
        self.assertEqual(len(b.read(Reg.STATUS, 0x5)), 1)

    def test_read_only_write_and_write_only_read(self):
        b = self.b
        b.configure()
        for address in (Reg.ID, Reg.STATUS, Reg.FORWARDED, Reg.DEBUG_STATUS, Reg.OOT_DATA + 8):
            b.csr(address, 0x55)
        self.assertEqual(b.read(Reg.ID, ID_VALUE), [])
        for address in (Reg.COMMIT, Reg.COUNTER_CLEAR, Reg.INST_WRITE, Reg.LEDGER_WRITE, Reg.OOT_READ):
            self.assertEqual(b.read(address, 0), [])
            self.assertEqual(len(b.read(address, 1)), 1)
            self.assertEqual(len(b.read(address, 0, Resp.SLVERR)), 1)

    def test_unaligned_and_unmapped(self):
        b = self.b
        b.configure()

        # Byte addresses reach the register of their word
        b.csr(0x00E, 0x00050000, strobe=0x4)
        self.assertEqual(b.read(0x00D, 0), [])
        b.csr(0x00F, 0x01000001, strobe=0x1)
        self.assertEqual(b.read(0x00D, 1), [])
        self.assertEqual(len(b.read(0x00D, 0x101)), 1)
        b.csr(0x00C, 0, strobe=0x1)
        b.csr(0x001, 1, strobe=0x1)
        self.assertEqual(b.read(0x003, ID_VALUE), [])
        b.csr(0x082, 0xFF030000, strobe=0xC)
        self.assertEqual(b.read(Reg.LEDGER_KEY, 0x030000), [])
        b.csr(0x022, 0, expect=Resp.SLVERR, strobe=0x4)
        self.assertEqual(b.model.active_bank, 1)
        b.csr(0x023, 0)
        self.assertEqual(b.model.active_bank, 0)
        self.assertEqual(b.read(0x021, 0), [])
        self.assertEqual(b.read(0x203, 0), [])

        # Unmapped words answer SLVERR at every byte
        for address in (0x028, 0x02B, 0x05E, 0x2B0, 0x2B3, 0xFFD):
            b.csr(address, 1, expect=Resp.SLVERR, strobe=1 << (address % 4))
            self.assertEqual(b.read(address, 0, Resp.SLVERR), [])
            self.assertEqual(len(b.read(address, 0)), 1)
        self.assertEqual(b.read(Reg.CONTROL, 0), [])

    def test_stored_bits(self):
        b = self.b
        b.configure()
        fields = {
            Reg.CONTROL: 0x1,
            Reg.ACCOUNT_KILL_LO: (1 << ACCOUNTS) - 1,
            Reg.ACCOUNT_KILL_HI: 0,
            Reg.WINDOW_LENGTH: MASK32,
            Reg.GLOBAL_RATE: MASK32,
            Reg.INST_DATA0 + 12: 0xFFFF,
            Reg.INST_DATA0 + 20: 0xFFFF,
            Reg.ACCT_DATA0 + 8: MASK32,
            Reg.REF_PRICE: MASK32,
            Reg.REF_FLAGS: 0x3,
            Reg.LEDGER_KEY: 0xFFFFFF,
            Reg.LEDGER_DATA0 + 4: 0x8000FFFF,
            Reg.LEDGER_DATA0 + 20: 0xFFFF,
            Reg.OOT_SET: MASK32,
        }
        for address, field in fields.items():
            b.csr(address, MASK32)
            self.assertEqual(b.read(address, field), [])
            if field != MASK32:
                self.assertEqual(len(b.read(address, MASK32)), 1)
        self.assertFalse(b.model.account_killed(ACCOUNTS))

        # Range checks see the fields only
        b.csr(Reg.OOT_READ, 0, expect=Resp.SLVERR)
        b.csr(Reg.OOT_SET, SETS, expect=Resp.OKAY)
        b.csr(Reg.OOT_READ, 0, expect=Resp.SLVERR)
        b.csr(Reg.OOT_SET, SETS - 1)
        b.csr(Reg.OOT_READ, 0)
        b.csr(Reg.LEDGER_KEY, 0xFF010007)
        b.csr(Reg.LEDGER_READ, 0)
        b.csr(Reg.INST_WRITE, 0xFFFF0003)
        b.csr(Reg.ACCT_WRITE, 0xFFFFFF01)
        b.csr(Reg.REF_WRITE, 0xFFFF0003)
        b.csr(Reg.ACCT_WRITE, 0xFFFFFF00 | ACCOUNTS, expect=Resp.SLVERR)

    def test_debug_read_keeps_its_key(self):
        b = self.b
        b.configure()
        b.order(**base(token=1, quantity=10))
        b.drain()
        b.idle(20)
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        b.csr(Reg.LEDGER_READ, 0)
        b.csr(Reg.LEDGER_KEY, 2 << 16 | 8)
        b.csr(Reg.OOT_SET, 1)
        b.csr(Reg.OOT_READ, 0)
        b.csr(Reg.OOT_SET, 2)
        b.idle(20)
        self.assertEqual(b.read(Reg.LEDGER_DATA0 + 8, 10), [])
        self.assertEqual(len(b.read(Reg.LEDGER_DATA0 + 8, 0)), 1)
        self.assertEqual(b.read(Reg.OOT_DATA + 8, 10), [])
        self.assertEqual(len(b.read(Reg.OOT_DATA + 8, 0)), 1)

    def test_ledger_data_write_meets_the_load(self):
        b = self.b
        b.configure()
        b.csr(Reg.CONTROL, 1)
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        entry = [0x11223344, 0x80005566, 0x778899AA, 0xBBCC, 0xDDEEFF01, 0x0203]
        for i, word in enumerate(entry):
            b.csr(Reg.LEDGER_DATA0 + 4 * i, word)
        b.csr(Reg.LEDGER_WRITE, 0)
        address = Reg.LEDGER_DATA0 + 8
        merged = 0x77F0F0AA

        # Inside the window either side of the load may hold, and the word read places the load
        for seen, other, loads in ((merged, entry[2], range(0, 6)), (entry[2], merged, range(6, 17))):
            b.csr(Reg.LEDGER_READ, 0)
            read_cycle = b.model.cycle
            b.idle(4)
            b.csr(address, 0xF0F0F0F0, strobe=0x6)
            b.idle(20)
            self.assertEqual(len(b.read(address, 0xF0F0F0F0)), 1)
            self.assertEqual(b.read(Reg.LEDGER_DATA0, entry[0]), [])
            self.assertEqual(b.read(address, seen), [])
            self.assertEqual(b.model.ledger_load_cycles(), [read_cycle + load for load in loads])
            self.assertEqual(len(b.read(address, other)), 1)

        # Past the bound only the merge remains
        b.csr(Reg.LEDGER_READ, 0)
        b.idle(18)
        b.csr(address, 0xF0F0F0F0, strobe=0x6)
        b.idle(4)
        self.assertEqual(len(b.read(address, entry[2])), 1)
        self.assertEqual(b.read(address, merged), [])

    def test_ledger_write_refused_while_ledger_read_runs(self):
        b = self.b
        b.configure()
        b.csr(Reg.CONTROL, 1)
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        b.csr(Reg.LEDGER_READ, 0)
        b.cycle()
        b.csr(Reg.LEDGER_WRITE, 0)
        # DEBUG_STATUS still clear after the write shows that the read ran, so the write must have been refused.
        found = b.read(Reg.DEBUG_STATUS, 0)
        self.assertEqual(len(found), 1)
        self.assertIn("still ran", found[0])
        b.idle(20)
        b.csr(Reg.LEDGER_WRITE, 0)

    def test_saturation_seen_sticky(self):
        b = self.b
        b.configure(long_limit=(1 << 48) - 1, max_quantity=MASK32, collar=MASK32, price=0)
        b.csr(Reg.CONTROL, 1)
        b.csr(Reg.LEDGER_KEY, 1 << 16 | 7)
        top = (1 << 47) - 100
        for i, word in enumerate([top & MASK32, top >> 32, 0, 0, 0, 0]):
            b.csr(Reg.LEDGER_DATA0 + 4 * i, word)
        b.csr(Reg.LEDGER_WRITE, 0)
        b.csr(Reg.CONTROL, 0)
        self.assertEqual(b.read(Reg.STATUS, 0x5), [])
        b.order(**base(token=1, quantity=10, price=0))
        b.drain()
        b.report(ReportType.PARTIAL_FILL, 1, 1000)
        b.drain()
        b.idle(8)
        self.assertEqual(len(b.read(Reg.STATUS, 0x5)), 1)
        b.csr(Reg.CONTROL, 1)
        for i in range(6):
            b.csr(Reg.LEDGER_DATA0 + 4 * i, 0)
        b.csr(Reg.LEDGER_WRITE, 0)
        b.csr(Reg.CONTROL, 0)
        b.idle(8)
        self.assertFalse(b.model.ledger_entry(1, 7).saturated)
        self.assertEqual(b.read(Reg.STATUS, 0x15), [])
        self.assertEqual(len(b.read(Reg.STATUS, 0x5)), 1)

    def test_global_rate_at_stage4(self):
        b = self.b
        b.configure(global_rate=(0, 0), window_length=1)
        # The first beat goes in the next cycle, so the write lands in stage 3, 4 and 5 in turn.
        for token, stage in ((1, 3), (2, 4), (3, 5)):
            b.order(**base(token=token))
            for _ in range(stage):
                b.cycle()
            b.csr(Reg.GLOBAL_RATE, 1 | 1 << 16)
            b.csr(Reg.GLOBAL_RATE, 0)
            b.drain()
        self.assertEqual(b.verdicts(), [int(Reason.GLOBAL_RATE), 0, int(Reason.GLOBAL_RATE)])

    def test_byte_lanes_of_read_write_registers(self):
        b = self.b
        b.csr(Reg.INST_DATA0 + 8, 0x11223344)
        b.csr(Reg.INST_DATA0 + 8, 0xAABBCCDD, strobe=0x4)
        self.assertEqual(b.read(Reg.INST_DATA0 + 8, 0x11BB3344), [])
        b.csr(Reg.INST_DATA0 + 8, 0xFFFFFFFF, strobe=0x0)
        self.assertEqual(b.read(Reg.INST_DATA0 + 8, 0x11BB3344), [])
        b.csr(Reg.LEDGER_DATA0 + 4, 0xFFFFFFFF, strobe=0x8)
        self.assertEqual(b.read(Reg.LEDGER_DATA0 + 4, 0x80000000), [])
        b.csr(Reg.CONTROL, 0xFFFFFFFF, strobe=0xE)
        self.assertEqual(b.model.regs[Reg.CONTROL] & 1, 0)
        b.csr(Reg.CONTROL, 0x00000001, strobe=0x1)
        self.assertEqual(b.model.regs[Reg.CONTROL] & 1, 1)

    def test_command_with_partial_strobe_refused(self):
        b = self.b
        b.configure()
        b.order(**base(token=1))
        b.drain()
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x5):
            b.csr(Reg.INST_DATA0, 1)
            b.csr(Reg.INST_WRITE, 7, expect=Resp.SLVERR, strobe=strobe)
            b.csr(Reg.COMMIT, 0, expect=Resp.SLVERR, strobe=strobe)
            b.csr(Reg.COUNTER_CLEAR, 0, expect=Resp.SLVERR, strobe=strobe)
            for address in (Reg.ACCT_WRITE, Reg.REF_WRITE, Reg.LEDGER_READ, Reg.LEDGER_WRITE, Reg.OOT_READ):
                b.csr(address, 0, expect=Resp.SLVERR, strobe=strobe)
        self.assertEqual(b.model.active_bank, 1)
        self.assertEqual(b.model.inst_banks[0][7].max_quantity, 1000)
        self.assertEqual(b.model.counter(Reg.FORWARDED), 1)
        self.assertIsNone(b.model.ledger_read_cycle)

    def test_read_only_register_with_partial_strobe(self):
        b = self.b
        for strobe in (0x0, 0x3, 0xF):
            b.csr(Reg.ID, 0, strobe=strobe)
            b.csr(Reg.FORWARDED, 0xFFFFFFFF, strobe=strobe)
        self.assertEqual(b.read(Reg.ID, ID_VALUE), [])

    def test_read_samples_the_cycle_after_its_handshake(self):
        b = self.b
        address = Reg.INST_DATA0 + 4
        # A write whose BVALID rises up to the cycle after the AR handshake is seen, one a cycle later is not.
        for delay, expected in ((0, 0x2222), (READ_SAMPLE_DELAY, 0x2222), (READ_SAMPLE_DELAY + 1, 0x1111)):
            b.csr(address, 0x1111)
            for step in range(READ_LATENCY + 1):
                b.cycle(read_issue=address if step == 0 else None,
                        csr_write=(address, 0x2222, Resp.OKAY) if step == delay else None,
                        read_done=(expected, Resp.OKAY) if step == READ_LATENCY else None)
            self.assertEqual(b.model.errors, [])

    def test_one_read_at_a_time(self):
        b = self.b
        b.cycle(read_issue=Reg.ID)
        b.cycle(read_issue=Reg.CONFIG)
        found = [error for error in b.model.errors if "in progress" in error]
        self.assertEqual(len(found), 1)
        b.model.errors.clear()

    def test_rvalid_latency(self):
        b = self.b
        b.cycle(read_issue=Reg.ID)
        b.cycle(read_done=(ID_VALUE, Resp.OKAY))
        found = [error for error in b.model.errors if "RVALID" in error]
        self.assertEqual(len(found), 1)
        b.model.errors.clear()

    def test_counter_read_against_its_event(self):
        b = self.b
        b.configure()
        # A read that samples in the cycle of the output beat misses it, and one a cycle later counts it.
        for token, shift, count in ((1, 0, 0), (2, 1, 2)):
            b.order(**base(token=token))
            b.cycle()
            output = b.model.cycle + LATENCY
            while b.model.cycle + 1 < output - READ_SAMPLE_DELAY + shift:
                b.cycle()
            self.assertEqual(b.read(Reg.FORWARDED, count), [])
            b.drain()

    def test_time_snapshot_across_carry(self):
        b = self.b
        b.cycle()
        start = b.model.cycle + 1
        b.model.preset_time(start, 7 << 32 | MASK32 - 2)
        self.assertEqual(b.read(Reg.TIME_LO, MASK32 - 1), [])
        self.assertEqual(b.read(Reg.TIME_HI, 7), [])
        self.assertEqual(b.read(Reg.TIME_LO, 4), [])
        self.assertEqual(b.read(Reg.TIME_HI, 8), [])

    def test_decode_roundtrip(self):
        beat0 = order_beat0(account=3, instrument=300, side=1, token=0xBEEF, quantity=7, price=-5)
        f = decode_order(beat0)
        self.assertEqual((f.account, f.instrument, f.side, f.token, f.quantity, f.price), (3, 300, 1, 0xBEEF, 7, -5))


if __name__ == "__main__":
    unittest.main()
