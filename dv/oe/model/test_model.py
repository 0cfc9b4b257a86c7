import unittest

from .engine import ACKED, DISCARDED, PENDING_CLEAR, PENDING_MAYBE, PENDING_SET, Check, EngineModel
from .packets import (
    TCP_ACK,
    TCP_FIN,
    TCP_PSH,
    TCP_RST,
    TCP_SYN,
    build_segment,
    internet_checksum,
    keep_count,
    pad,
    parse_segment,
    to_beats,
)
from .registers import (
    ID_VALUE,
    ConnReg,
    Counter,
    Irq,
    Opcode,
    Reg,
    Resp,
    State,
    command,
    conn_address,
    counter_address,
)

LOCAL_MAC = 0x02_00_00_00_00_01
LOCAL_IP = 0x0A000001
PEER_MAC = 0x02_00_00_00_00_99
PEER_IP = 0x0A000063
SND_START = 0xFFFFFF00
RCV_START = 0x1000


class Bench:
    """Plays an engine around the model: the tests place every port event in its cycle by hand."""

    def __init__(self, connections=4, send_buffer=2048):
        self.model = EngineModel(connections, send_buffer)
        self.model.reset(0)
        self.cycle = 1
        self.conn_ready = 0
        self.verdict_valid = False
        self.app_ready = 1
        self.frame_from = None  # first cycle of the frame being placed, which keeps the MAC stream busy

    def step(self, beat=None, verdict=None, write=None, ready=1):
        m = self.model
        m.begin_cycle(self.cycle)
        m.output_ready("app", self.cycle, self.app_ready)
        m.output_ready("host", self.cycle, 1)
        if self.frame_from is None or self.cycle < self.frame_from:
            m.mac_tx_idle(self.cycle)
        verdict_ready = int(len(m.spec_entries) > m.verdicts_in)
        m.verdict_cycle(self.cycle, int(verdict is not None), verdict_ready, int(bool(verdict)))
        if beat is None:
            m.message_cycle(self.cycle, 0, ready, conn_ready=self.ready_vector())
        else:
            data, user, last = beat
            m.message_cycle(self.cycle, 1, ready, data, user, last, self.ready_vector())
        if write is not None:
            address, data, strobe = write
            self.allowed = sorted(m.expected_write_response(address, data, strobe))
            m.csr_write(self.cycle, address, data, strobe, self.allowed[0])
        self.cycle += 1

    def ready_vector(self):
        vector = 0
        for c in range(self.model.connections):
            _, must_high = self.model.conn_ready_bounds(c, self.cycle)
            vector |= int(must_high) << c
        return vector

    def idle_until(self, cycle):
        while self.cycle < cycle:
            self.step()

    def write(self, address, data, strobe=0xF):
        self.step(write=(address, data, strobe))
        return self.allowed

    def setup(self, c, local_port=5000, remote_port=7000, window=0xFFFF, scale=0, rcv_window=0x2000):
        self.write(Reg.LOCAL_MAC_HI, LOCAL_MAC >> 32)
        self.write(Reg.LOCAL_MAC_LO, LOCAL_MAC & 0xFFFFFFFF)
        self.write(Reg.LOCAL_IP, LOCAL_IP)
        self.write(conn_address(c, ConnReg.REMOTE_MAC_HI), PEER_MAC >> 32)
        self.write(conn_address(c, ConnReg.REMOTE_MAC_LO), PEER_MAC & 0xFFFFFFFF)
        self.write(conn_address(c, ConnReg.REMOTE_IP), PEER_IP + c)
        self.write(conn_address(c, ConnReg.PORTS), (local_port + c) << 16 | remote_port)
        self.write(conn_address(c, ConnReg.SND_START), SND_START)
        self.write(conn_address(c, ConnReg.RCV_START), RCV_START)
        self.write(conn_address(c, ConnReg.SND_WINDOW), window | scale << 16)
        self.write(conn_address(c, ConnReg.RCV_WINDOW), rcv_window)
        self.write(Reg.COMMAND, command(Opcode.OPEN, c))
        self.idle_until(self.cycle + 4)

    def message(self, c, payload, spec=False, gap_before=None, last_on=None):
        """Send a message beat by beat from the next cycle; returns the cycle of its first beat."""
        beats = to_beats(payload) or [(0, 0)]
        user = len(payload) | c << 9 | int(spec) << 14
        first = self.cycle
        for k, (data, _) in enumerate(beats):
            if gap_before == k:
                self.step()
            last = int(k == len(beats) - 1) if last_on is None else int(k == last_on)
            self.step(beat=(data, user if k == 0 else 0, last))
            if last_on == k:
                break
        return first

    def peer_frame(self, c, seq, ack, payload=b"", window=0xFFFF, flags=None, **kw):
        conn = self.model.conns[c]
        return pad(
            build_segment(
                destination_mac=LOCAL_MAC,
                source_mac=PEER_MAC,
                source_ip=conn.remote_ip,
                destination_ip=LOCAL_IP,
                source_port=conn.remote_port,
                destination_port=conn.local_port,
                seq=seq,
                ack=ack,
                window=window,
                payload=payload,
                flags=flags,
                **kw,
            )
        )

    def receive(self, data, fcs_bad=False):
        """A frame on the MAC receive input from the next cycle, one beat per cycle."""
        first = self.cycle
        count = -(-len(data) // 16)
        self.idle_until(self.cycle + count - 1)
        self.model.begin_cycle(self.cycle)
        self.model.rx_frame(first, self.cycle, data, fcs_bad)
        self.step()
        return first
        return first

    def engine_frame(self, c, payload, first, seq=None, ack=None, abort=False, stall=0):
        """A frame from the engine whose first beat is valid in cycle first; returns its last-offer cycle."""
        conn = self.model.conns[c]
        seq = conn.snd_gnt if seq is None else seq
        ack = conn.rcv_nxt if ack is None else ack
        data = self.model.expected_frame(conn, seq, ack, payload)
        count = -(-len(data) // 16)
        last_offer = first + count - 1
        end = last_offer + stall
        self.frame_from = first
        self.idle_until(end)
        self.model.begin_cycle(end)
        self.model.tx_frame(first, last_offer, end, data, abort)
        self.step()
        self.frame_from = None
        return last_offer

    def ack(self, c, ack, window=0xFFFF, seq=None, payload=b"", flags=None):
        """A segment from the peer carrying an acknowledgement; returns the cycle of its last beat."""
        seq = self.model.conns[c].rcv_nxt if seq is None else seq
        self.receive(self.peer_frame(c, seq, ack, payload, window=window, flags=flags))
        return self.cycle - 1

    def command(self, opcode, c):
        return self.write(Reg.COMMAND, command(opcode, c))

    def sent(self, c, payload):
        """A message whose frame starts 4 cycles after its first beat and ends good; returns its last cycle."""
        first = self.message(c, payload)
        self.engine_frame(c, payload, max(first + 4, self.cycle))
        return self.cycle - 1


class ModelTest(unittest.TestCase):
    def assertClean(self, bench):
        self.assertEqual(bench.model.errors, [], bench.model.errors[:3])

    def assertErrors(self, bench, text):
        self.assertTrue(any(text in e for e in bench.model.errors), f"no error with '{text}': {bench.model.errors[:4]}")

    # PACKETS

    def test_ip_checksum_of_known_header(self):
        header = bytes.fromhex("450000730000400040110000c0a80001c0a800c7")
        self.assertEqual(internet_checksum(header), 0xB861)

    def test_segment_round_trip(self):
        frame = build_segment(PEER_MAC, LOCAL_MAC, LOCAL_IP, PEER_IP, 5000, 7000, 1, 2, 100, b"abc", tos=3, ttl=9)
        segment = parse_segment(pad(frame))
        self.assertEqual(len(frame), 57)
        self.assertEqual(segment.payload, b"abc")
        self.assertEqual((segment.tos, segment.ttl, segment.flags), (3, 9, TCP_ACK | TCP_PSH))
        self.assertTrue(segment.ip_checksum_good and segment.tcp_checksum_good)
        broken = bytearray(frame)
        broken[60 - 4] ^= 1
        self.assertFalse(parse_segment(bytes(broken)).tcp_checksum_good)

    def test_keep_form(self):
        self.assertEqual(keep_count(0xFFFF), 16)
        self.assertEqual(keep_count(0x0007), 3)
        self.assertIsNone(keep_count(0x0005))
        self.assertEqual(keep_count(0), 0)

    # REGISTERS

    def test_register_reset_values_and_responses(self):
        bench = Bench()
        m = bench.model
        bench.step()
        self.assertEqual(m.read_value(Reg.ID, 5)[:2], (ID_VALUE, Resp.OKAY))
        self.assertEqual(m.read_value(Reg.CONFIG, 5)[0], 4 | 11 << 8 | 64 << 16 | 32 << 24)
        self.assertEqual(m.read_value(Reg.IP_CONFIG, 5)[0], 64)
        self.assertEqual(m.read_value(Reg.VERDICT_LATENCY, 5)[0], 12)
        self.assertEqual(m.read_value(0x008, 5)[:2], (0, Resp.SLVERR))
        self.assertEqual(m.read_value(conn_address(4, 0), 5)[:2], (0, Resp.SLVERR))
        self.assertEqual(m.read_value(conn_address(3, 0x40), 5)[:2], (0, Resp.SLVERR))
        self.assertEqual(m.read_value(counter_address(45), 5)[:2], (0, Resp.SLVERR))
        self.assertEqual(m.read_value(Reg.RETRANSMIT_TIMEOUT, 5)[0], 1406)
        self.assertEqual(m.read_value(Reg.RETRANSMIT_LIMITS, 5)[0], 0x806)
        self.assertEqual(m.read_value(Reg.COMMAND, 5)[:2], (0, Resp.OKAY))
        self.assertEqual(m.read_value(Reg.TIME, 7)[0], 6)
        self.assertEqual(bench.write(Reg.ID, 1), [Resp.OKAY])
        self.assertEqual(bench.write(Reg.COMMAND, command(Opcode.COUNTER_CLEAR), 0x7), [Resp.SLVERR])
        self.assertEqual(bench.write(Reg.COMMAND, 9), [Resp.SLVERR])
        self.assertEqual(bench.write(Reg.COMMAND, command(Opcode.OPEN, 4)), [Resp.SLVERR])
        self.assertEqual(bench.write(Reg.IP_CONFIG, 0x12345678, 0x2), [Resp.OKAY])
        self.assertEqual(m.read_value(Reg.IP_CONFIG, bench.cycle)[0], 0x5640)
        self.assertClean(bench)

    def test_open_and_setup_rules(self):
        bench = Bench()
        m = bench.model
        bench.setup(1, scale=3, window=0x1000)
        conn = m.conns[1]
        self.assertTrue(conn.established)
        self.assertEqual(conn.generation, 1)
        self.assertEqual((conn.snd_una, conn.snd_nxt, conn.snd_gnt), (SND_START,) * 3)
        self.assertEqual(conn.snd_wnd, 0x8000)
        self.assertEqual(conn.wl1, RCV_START - 1)
        self.assertEqual(m.read_value(conn_address(1, ConnReg.STATE), bench.cycle)[0], 0x11)
        self.assertEqual(bench.write(conn_address(1, ConnReg.SND_START), 5), [Resp.SLVERR])
        self.assertEqual(conn.setup[ConnReg.SND_START], SND_START)
        self.assertEqual(bench.write(conn_address(1, ConnReg.SND_START), 5, 0), [Resp.OKAY, Resp.SLVERR])
        self.assertEqual(bench.write(Reg.COMMAND, command(Opcode.OPEN, 1)), [Resp.SLVERR])
        self.assertEqual(bench.write(conn_address(1, ConnReg.SND_UNA), 5), [Resp.OKAY])
        self.assertClean(bench)

    def test_irq_status_is_write_one_to_clear(self):
        bench = Bench()
        m = bench.model
        bench.write(Reg.IRQ_ENABLE, 0x1FF)
        self.assertEqual(m.regs[Reg.IRQ_ENABLE], 0xFF)
        bench.message(0, b"x" * 10)
        self.assertEqual(m.irq_status, 1 << Irq.MSG_DROPPED)
        self.assertEqual(m.irq_expected(bench.cycle + 2), 1)
        bench.write(Reg.IRQ_STATUS, 1, 0)
        self.assertEqual(m.irq_status, 1)
        bench.write(Reg.IRQ_STATUS, 1)
        self.assertEqual(m.irq_status, 0)
        self.assertClean(bench)

    # MESSAGE INPUT

    def test_message_drops_by_reason(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.message(0, b"")
        bench.message(0, bytes(257))
        bench.message(4, b"a" * 20)
        bench.message(2, b"a" * 20)
        bench.message(0, b"b" * 40, gap_before=1)
        bench.message(0, b"c" * 40, last_on=1)
        bench.message(0, b"d" * 20, last_on=2)
        bench.step(beat=(0, 0, 1))
        bench.conn_ready = 0
        c = m.counters
        self.assertEqual(c[Counter.MSG_DROP_LENGTH], 2)
        self.assertEqual(c[Counter.MSG_DROP_CONN], 2)
        self.assertEqual(c[Counter.MSG_DROP_GAP], 1)
        self.assertEqual(c[Counter.MSG_DROP_SHORT], 1)
        self.assertEqual(c[Counter.MSG_DROP_LONG], 1)
        self.assertEqual(c[Counter.MSG_ACCEPTED], 0)
        self.assertEqual(m.input_state, "idle")
        bench.message(0, b"e" * 33)
        self.assertEqual(c[Counter.MSG_ACCEPTED], 1)
        self.assertClean(bench)

    def test_room_drop_follows_conn_ready(self):
        bench = Bench(send_buffer=2048)
        m = bench.model
        bench.setup(0)
        for _ in range(8):
            bench.message(0, bytes(256))
            bench.idle_until(bench.cycle + 1)
        self.assertEqual(m.conn_ready_bounds(0, bench.cycle), (True, False))
        bench.message(0, bytes(10))
        self.assertEqual(m.counters[Counter.MSG_DROP_ROOM], 1)
        self.assertEqual(m.counters[Counter.MSG_ACCEPTED], 8)
        self.assertClean(bench)

    def test_conn_ready_high_when_full_is_an_error(self):
        bench = Bench(send_buffer=2048)
        m = bench.model
        bench.setup(0)
        for _ in range(8):
            bench.message(0, bytes(256))
        m.begin_cycle(bench.cycle + 2)
        m.check_conn_ready_vector(bench.cycle + 2, 1)
        self.assertErrors(bench, "o_conn_ready[0] high")

    def test_message_tready_must_stay_high_inside_a_message(self):
        bench = Bench()
        bench.setup(0)
        beats = to_beats(bytes(40))
        bench.step(beat=(beats[0][0], 40, 0))
        bench.step(ready=0)
        self.assertErrors(bench, "o_msg_tready low inside")

    # VERDICTS

    def test_verdicts_bind_to_speculative_first_beats_in_order(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.message(0, bytes(300), spec=True)
        bench.message(3, bytes(16), spec=True)
        bench.message(0, bytes(20), spec=True, gap_before=1)
        bench.message(0, bytes(20), spec=True)
        self.assertEqual(len(m.spec_entries), 4)
        self.assertEqual([e is None for e in m.spec_entries], [True, True, False, False])
        for passed in (False, True, False, True):
            bench.step(verdict=passed)
        target = m.spec_entries[3]
        self.assertTrue(target.verdict)
        self.assertFalse(m.spec_entries[2].verdict)
        self.assertEqual(m.counters[Counter.VERDICT_PASS], 2)
        self.assertEqual(m.counters[Counter.VERDICT_CANCEL], 2)
        self.assertClean(bench)

    def test_verdict_ready_follows_waiting_first_beats(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.message(0, bytes(16), spec=True)
        m.begin_cycle(bench.cycle)
        m.verdict_cycle(bench.cycle, 0, 0, 0)
        self.assertErrors(bench, "o_verdict_ready 0")

    # TRANSMIT

    def test_message_frame_sequence_and_timing(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(range(64)))
        bench.engine_frame(0, bytes(range(64)), first + 4)
        conn = m.conns[0]
        self.assertEqual(conn.snd_nxt, (SND_START + 64) & 0xFFFFFFFF)
        first = bench.message(0, b"z" * 5)
        bench.engine_frame(0, b"z" * 5, first + 4)
        self.assertEqual(conn.snd_nxt, (SND_START + 69) & 0xFFFFFFFF)
        self.assertEqual(m.counters[Counter.TX_MESSAGE_FRAMES], 2)
        self.assertClean(bench)

    def test_message_frame_too_early_or_wrong_sequence(self):
        bench = Bench()
        bench.setup(0)
        first = bench.message(0, bytes(64))
        bench.engine_frame(0, bytes(64), first + 3)
        self.assertErrors(bench, "matches no waiting message")
        bench = Bench()
        bench.setup(0)
        first = bench.message(0, bytes(64))
        bench.engine_frame(0, bytes(64), first + 4, seq=SND_START + 1)
        self.assertErrors(bench, "carries seq")

    def test_speculative_frame_at_the_deadline(self):
        # 64 bytes: n 4, fb 8, so the frame starts in cycle 6 and its last beat is first valid in cycle 13.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(64), spec=True)
        self.assertEqual(m.earliest_start(m.conns[0].messages[0]), first + 6)
        bench.idle_until(first + 12)
        bench.step(verdict=True)
        bench.engine_frame(0, bytes(64), first + 6)
        self.assertEqual(m.counters[Counter.LATE_VERDICT], 0)
        self.assertClean(bench)

    def test_speculative_verdict_one_cycle_late(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 13)
        bench.step(verdict=True)
        bench.engine_frame(0, bytes(64), first + 6, abort=True)
        self.assertEqual(m.counters[Counter.LATE_VERDICT], 1)
        self.assertEqual(m.irq_status, 1 << Irq.LATE_VERDICT)
        self.assertEqual(m.conns[0].snd_nxt, SND_START)
        bench.engine_frame(0, bytes(64), bench.cycle + 2)
        self.assertEqual(m.conns[0].snd_nxt, (SND_START + 64) & 0xFFFFFFFF)
        self.assertEqual(m.counters[Counter.TX_ABORTED_FRAMES], 1)
        self.assertClean(bench)

    def test_late_frame_with_a_good_end_is_an_error(self):
        bench = Bench()
        bench.setup(0)
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 13)
        bench.step(verdict=True)
        bench.engine_frame(0, bytes(64), first + 6)
        self.assertErrors(bench, "abort mark 0, expected 1")

    def test_mark_is_decided_at_first_offer_of_the_last_beat(self):
        # The pass arrives while the MAC stalls the last beat, after the mark was decided.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 14)
        bench.step(verdict=True)
        bench.engine_frame(0, bytes(64), first + 6, abort=True, stall=5)
        self.assertEqual(m.counters[Counter.LATE_VERDICT], 1)
        self.assertClean(bench)

    def test_cancel_after_a_late_abort_discards_the_message(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, b"a" * 64, spec=True)
        bench.engine_frame(0, b"a" * 64, first + 6, abort=True)
        bench.step(verdict=False)
        second = bench.message(0, b"b" * 20)
        bench.engine_frame(0, b"b" * 20, second + 4)
        self.assertEqual(m.counters[Counter.LATE_VERDICT], 1)
        self.assertEqual(m.counters[Counter.MSG_CANCELLED], 1)
        self.assertEqual(m.conns[0].snd_nxt, (SND_START + 20) & 0xFFFFFFFF)
        self.assertClean(bench)

    def test_redundant_pure_ack_after_a_clearing_frame(self):
        # The pure ACK was granted while the message frame, which then cleared the pending ACK, was on the wire.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        first = bench.message(0, bytes(200))
        bench.engine_frame(0, bytes(200), first + 30)
        self.assertEqual(m.conns[0].pending, PENDING_CLEAR)
        bench.engine_frame(0, b"", bench.cycle)
        self.assertClean(bench)
        bench.engine_frame(0, b"", bench.cycle + 4)
        self.assertClean(bench)

    def test_pure_ack_after_a_speculative_frame_needs_a_new_pending_ack(self):
        # A frame after a speculative one is granted after its end, when the pending ACK was already clear.
        bench = Bench()
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 12)
        bench.step(verdict=True)
        bench.engine_frame(0, bytes(64), first + 6)
        bench.engine_frame(0, b"", bench.cycle + 10)
        self.assertErrors(bench, "without a pending ACK")

    def test_cancelled_message_leaves_its_sequence_number(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, b"a" * 64, spec=True)
        bench.message(0, b"b" * 30)
        bench.idle_until(first + 8)
        bench.step(verdict=False)
        bench.engine_frame(0, b"a" * 64, first + 6, abort=True)
        bench.engine_frame(0, b"b" * 30, bench.cycle)
        self.assertEqual(m.counters[Counter.MSG_CANCELLED], 1)
        self.assertEqual(m.conns[0].snd_nxt, (SND_START + 30) & 0xFFFFFFFF)
        self.assertClean(bench)

    def test_cancel_before_grant_leaves_no_frame(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.message(0, b"a" * 64, spec=True)
        bench.step(verdict=False)
        first = bench.message(0, b"b" * 30)
        bench.engine_frame(0, b"b" * 30, first + 4)
        self.assertEqual(m.counters[Counter.MSG_CANCELLED], 1)
        self.assertClean(bench)

    def test_dropped_message_after_grant_leaves_an_aborted_frame(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(256), last_on=14)
        bench.idle_until(first + 16)
        conn = m.conns[0]
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, bytes(256))
        m.begin_cycle(first + 35)
        m.tx_frame(first + 16, first + 35, first + 35, data, 1)
        self.assertEqual(m.counters[Counter.MSG_DROP_SHORT], 1)
        self.assertEqual(m.counters[Counter.TX_ABORTED_FRAMES], 1)
        m.settle()
        self.assertEqual(m.counters[Counter.MSG_DROPPED_HEAD], 0)
        self.assertClean(bench)

    def test_dropped_message_without_frame_counts_at_settle(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.message(0, bytes(64), gap_before=2)
        bench.idle_until(bench.cycle + 40)
        m.settle()
        self.assertEqual(m.counters[Counter.MSG_DROPPED_HEAD], 1)
        self.assertEqual(m.outstanding(), [])
        self.assertClean(bench)

    def test_window_holds_the_message(self):
        bench = Bench()
        m = bench.model
        bench.setup(0, window=100)
        first = bench.message(0, bytes(64))
        bench.engine_frame(0, bytes(64), first + 4)
        first = bench.message(0, bytes(64))
        self.assertTrue(m.window_blocked(m.conns[0]))
        bench.engine_frame(0, bytes(64), first + 4)
        self.assertErrors(bench, "beyond every window")

    # RECEIVE

    def test_receive_in_order_trimmed_old_and_out_of_order(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"hello"))
        self.assertEqual(conn.rcv_nxt, RCV_START + 5)
        bench.receive(bench.peer_frame(0, RCV_START + 3, SND_START, b"loworld"))
        self.assertEqual(conn.rcv_nxt, RCV_START + 10)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"hel"))
        bench.receive(bench.peer_frame(0, RCV_START + 20, SND_START, b"later"))
        bench.receive(bench.peer_frame(0, RCV_START + 9, SND_START))
        self.assertEqual([p.data for p in m.app_expected], [b"hello", b"world"])
        c = m.counters
        self.assertEqual((c[Counter.RX_DELIVERED], c[Counter.RX_TRIMMED]), (2, 1))
        self.assertEqual((c[Counter.RX_OLD], c[Counter.RX_OUT_OF_ORDER]), (1, 1))
        self.assertEqual(conn.pending, PENDING_SET)
        self.assertClean(bench)

    def test_bad_segments_have_no_effect(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc", tcp_checksum=0x1234))
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"), fcs_bad=True)
        bench.receive(bench.peer_frame(0, RCV_START + 0x2000, SND_START, b"abc", flags=TCP_RST | TCP_ACK))
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc", ip_checksum=0x4321))
        self.assertEqual(m.conns[0].rcv_nxt, RCV_START)
        self.assertEqual(m.conns[0].pending, PENDING_CLEAR)
        self.assertEqual(m.counters[Counter.RX_BAD_CHECKSUM], 2)
        self.assertEqual(m.counters[Counter.RX_BAD_FCS], 1)
        self.assertEqual(m.counters[Counter.RX_APP_SEGMENTS], 4)
        self.assertEqual(m.irq_status, 1 << Irq.RX_ERROR)
        self.assertClean(bench)

    def test_host_frames_are_classified(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        arp = bytes.fromhex("ffffffffffff") + PEER_MAC.to_bytes(6, "big") + b"\x08\x06" + bytes(46)
        bench.receive(arp)
        other_port = bench.peer_frame(0, RCV_START, SND_START, b"x")
        other_port = other_port[:36] + b"\x00\x01" + other_port[38:]
        bench.receive(other_port)
        self.assertEqual(len(m.host_expected), 2)
        self.assertEqual(m.counters[Counter.RX_APP_SEGMENTS], 0)
        m.host_rx_frame(bench.cycle, bench.cycle + 3, arp)
        self.assertEqual(m.counters[Counter.RX_HOST_FRAMES], 1)
        self.assertClean(bench)

    def test_ack_and_window_processing(self):
        bench = Bench()
        m = bench.model
        bench.setup(0, window=1000, scale=2)
        conn = m.conns[0]
        first = bench.message(0, bytes(100))
        bench.engine_frame(0, bytes(100), first + 7)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START + 40, window=10))
        self.assertEqual((conn.snd_una, conn.snd_wnd), ((SND_START + 40) & 0xFFFFFFFF, 40))
        self.assertEqual(m.counters[Counter.ACKS], 1)
        # An older SEG.SEQ fails the SND.WL1 test, but the ACK advances snd_una and so sets the window.
        bench.receive(bench.peer_frame(0, RCV_START - 1, SND_START + 100, window=500))
        self.assertEqual(conn.snd_una, (SND_START + 100) & 0xFFFFFFFF)
        self.assertEqual((conn.snd_wnd, conn.wl1), (2000, (RCV_START - 1) & 0xFFFFFFFF))
        bench.receive(bench.peer_frame(0, RCV_START - 2, SND_START + 100, window=600))
        self.assertEqual(conn.snd_wnd, 2000)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START + 200, b"data", window=700))
        self.assertEqual(conn.snd_una, (SND_START + 100) & 0xFFFFFFFF)
        self.assertEqual(conn.rcv_nxt, RCV_START)
        self.assertEqual(conn.pending, PENDING_SET)
        self.assertEqual(m.messages[0].end, "acked")
        self.assertClean(bench)

    def test_pure_ack_needs_a_pending_ack(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.engine_frame(0, b"", bench.cycle + 2)
        self.assertErrors(bench, "without a pending ACK")
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        bench.engine_frame(0, b"", bench.cycle + 12)
        self.assertEqual(m.conns[0].pending, PENDING_CLEAR)
        self.assertEqual(m.counters[Counter.TX_ACK_FRAMES], 1)
        self.assertClean(bench)

    def test_frame_with_an_older_ack_keeps_the_pending_ack(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        first = bench.message(0, bytes(200))
        bench.receive(bench.peer_frame(0, RCV_START + 3, SND_START, b"defg"))
        bench.engine_frame(0, bytes(200), first + 13, ack=RCV_START + 3)
        self.assertEqual(m.conns[0].pending, PENDING_SET)
        bench.engine_frame(0, b"", bench.cycle + 20)
        self.assertEqual(m.conns[0].pending, PENDING_CLEAR)
        self.assertClean(bench)

    def test_aborted_frame_clears_nothing(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 9)
        bench.step(verdict=False)
        bench.engine_frame(0, bytes(64), first + 30, abort=True)
        self.assertEqual(m.conns[0].pending, PENDING_SET)
        self.assertClean(bench)

    # OWED ACK

    def cancelled_after_grant(self, bench, length=64):
        """A speculative message whose frame starts at its earliest cycle and is cancelled after the grant."""
        first = bench.message(0, bytes(length), spec=True)
        start = bench.model.earliest_start(bench.model.conns[0].messages[-1])
        bench.idle_until(start + 2)
        bench.step(verdict=False)
        return bench.engine_frame(0, bytes(length), start, abort=True)

    def test_aborted_frame_with_a_pending_ack_owes_an_ack(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        self.cancelled_after_grant(bench)
        self.assertEqual((conn.owed, conn.pending), (PENDING_SET, PENDING_SET))
        value, _, check = m.read_value(conn_address(0, ConnReg.STATE), bench.cycle)
        self.assertEqual(value >> 14 & 1, 1)
        self.assertFalse(check)
        # The owed ACK goes first and clears it, and the next message follows.
        bench.engine_frame(0, b"", bench.cycle + 4)
        self.assertEqual((conn.owed, conn.pending), (PENDING_CLEAR, PENDING_CLEAR))
        self.assertEqual(m.read_value(conn_address(0, ConnReg.STATE), bench.cycle)[0] >> 14 & 1, 0)
        first = bench.message(0, b"n" * 30)
        bench.engine_frame(0, b"n" * 30, first + 4)
        self.assertClean(bench)

    def test_new_message_ahead_of_an_owed_ack_is_an_error(self):
        bench = Bench()
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        self.cancelled_after_grant(bench)
        first = bench.message(0, b"n" * 30)
        bench.engine_frame(0, b"n" * 30, first + 4)
        self.assertErrors(bench, "owes an ACK")

    def test_second_aborted_frame_ahead_of_an_owed_ack_is_an_error(self):
        bench = Bench()
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        self.cancelled_after_grant(bench)
        self.cancelled_after_grant(bench, 100)
        self.assertErrors(bench, "owes an ACK")

    def test_aborted_frame_without_a_pending_ack_owes_nothing(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        self.cancelled_after_grant(bench)
        self.assertEqual(m.conns[0].owed, PENDING_CLEAR)
        first = bench.message(0, b"n" * 30)
        bench.engine_frame(0, b"n" * 30, first + 4)
        self.assertClean(bench)

    def test_segment_in_the_cycle_of_the_abort_may_make_an_ack_owed(self):
        # The segment's last beat is in the cycle the aborted frame ends, so the engine may apply it in that cycle
        # or later: the ACK may be owed, and STATE bit 14 is not compared.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 8)
        bench.step(verdict=False)
        end = first + 13
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, bytes(64))
        segment = bench.peer_frame(0, RCV_START, SND_START, b"abc")
        bench.frame_from = first + 6
        bench.idle_until(end)
        m.begin_cycle(end)
        m.rx_frame(end - 3, end, segment, False)
        m.tx_frame(first + 6, end, end, data, 1)
        bench.step()
        bench.frame_from = None
        self.assertEqual(conn.owed, PENDING_MAYBE)
        _, _, check = m.read_value(conn_address(0, ConnReg.STATE), bench.cycle + 100)
        self.assertFalse(check)
        first = bench.message(0, b"n" * 30)
        bench.engine_frame(0, b"n" * 30, first + 4)
        self.assertClean(bench)

    def test_retransmission_clears_an_owed_ack(self):
        bench = self.timed_bench()
        m = bench.model
        conn = m.conns[0]
        bench.sent(0, b"a" * 64)
        bench.idle_until(480)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"xyz"))
        first = bench.message(0, bytes(64), spec=True)
        bench.idle_until(first + 8)
        bench.step(verdict=False)
        bench.engine_frame(0, bytes(64), first + 6, abort=True)
        self.assertEqual(conn.owed, PENDING_SET)
        bench.idle_until(520)
        bench.engine_frame(0, b"a" * 64, 520, seq=SND_START)
        self.assertEqual((conn.owed, conn.pending), (PENDING_CLEAR, PENDING_CLEAR))
        self.assertClean(bench)

    def test_abort_and_open_leave_nothing_owed(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"abc"))
        self.cancelled_after_grant(bench)
        self.assertEqual(conn.owed, PENDING_SET)
        bench.command(Opcode.ABORT, 0)
        self.assertEqual(conn.owed, PENDING_CLEAR)
        self.assertEqual(m.read_value(conn_address(0, ConnReg.STATE), bench.cycle + 60)[0], 0x10)
        bench.command(Opcode.OPEN, 0)
        self.assertEqual(conn.owed, PENDING_CLEAR)
        bench.idle_until(bench.cycle + 4)
        first = bench.message(0, b"n" * 30)
        bench.engine_frame(0, b"n" * 30, first + 4)
        self.assertClean(bench)

    def test_app_fifo_drops_the_33rd_segment(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        for k in range(34):
            bench.receive(bench.peer_frame(0, RCV_START + k, SND_START, b"x"))
        self.assertEqual(m.counters[Counter.RX_DROP_APP_ROOM], 2)
        self.assertEqual(len(m.app_expected), 32)
        self.assertEqual(m.irq_status, 1 << Irq.RX_ROOM)
        self.assertClean(bench)

    def test_app_fifo_takes_two_largest_segments(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        for k in range(3):
            bench.receive(bench.peer_frame(0, RCV_START + 1460 * k, SND_START, bytes(1460)))
        self.assertEqual(m.counters[Counter.RX_DROP_APP_ROOM], 1)
        self.assertEqual(len(m.app_expected), 2)
        self.assertClean(bench)

    def test_discarded_segment_holds_room_while_the_app_stream_stalls(self):
        # An out-of-order segment leaves the FIFO only after ready cycles at its head, so with the app stream
        # stalled a largest segment behind it no longer surely fits.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.app_ready = 0
        bench.receive(bench.peer_frame(0, RCV_START + 5000, SND_START, bytes(1460)))
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, bytes(1460)))
        bench.idle_until(bench.cycle + 100)
        self.assertIsNone(m.app_room(bench.cycle))
        bench.app_ready = 1
        bench.idle_until(bench.cycle + 40)
        self.assertTrue(m.app_room(bench.cycle) is not False)
        m.errors.clear()

    def test_host_fifo_takes_nine_short_frames(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        arp = bytes.fromhex("ffffffffffff") + PEER_MAC.to_bytes(6, "big") + b"\x08\x06" + bytes(46)
        for _ in range(11):
            bench.receive(arp)
        self.assertEqual(m.counters[Counter.RX_DROP_HOST_ROOM], 2)
        self.assertEqual(len(m.host_expected), 9)
        self.assertClean(bench)

    def test_app_packet_compare(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"hello"))
        m.app_beat(bench.cycle, True)
        m.app_packet(bench.cycle, bench.cycle, 0, b"hellO")
        self.assertErrors(bench, "bytes differ")

    # HOST TRANSMIT AND END STATES

    def test_host_transmit_frame(self):
        bench = Bench()
        m = bench.model
        m.begin_cycle(bench.cycle)
        m.host_tx_frame(bench.cycle, b"\x01" * 70)
        m.host_tx_frame(bench.cycle, b"\x02" * (129 * 16))
        m.tx_frame(bench.cycle + 1, bench.cycle + 5, bench.cycle + 5, b"\x01" * 70, 0)
        self.assertEqual(m.counters[Counter.TX_HOST_FRAMES], 1)
        self.assertEqual(len(m.host_tx), 0)
        self.assertClean(bench)

    def test_host_transmit_discard_is_counted(self):
        bench = Bench()
        m = bench.model
        m.begin_cycle(bench.cycle)
        m.host_tx_frame(bench.cycle, b"\x02" * (95 * 16))
        m.host_tx_frame(bench.cycle, b"\x03" * (95 * 16 + 1))
        self.assertEqual(m.counters[Counter.TX_HOST_DISCARDS], 1)
        self.assertEqual(len(m.host_tx), 1)
        self.assertClean(bench)

    def test_host_receive_marks(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        arp = bytes.fromhex("ffffffffffff") + PEER_MAC.to_bytes(6, "big") + b"\x08\x06" + bytes(46)
        long = arp + bytes(96 * 16 - len(arp))
        bench.receive(arp)
        bench.receive(arp, fcs_bad=True)
        bench.receive(long, fcs_bad=True)
        self.assertEqual([p.mark for p in m.host_expected], [0, 1, 2])
        self.assertEqual(len(m.host_expected[2].data), 95 * 16)
        self.assertEqual(m.outstanding(), ["3 host receive frames"])
        m.host_rx_frame(bench.cycle, bench.cycle + 4, arp, 0)
        m.host_rx_frame(bench.cycle + 5, bench.cycle + 9, arp, 1)
        m.host_rx_frame(bench.cycle + 10, bench.cycle + 104, long[: 95 * 16], 2)
        self.assertEqual(m.counters[Counter.RX_HOST_FRAMES], 3)
        self.assertEqual((m.counters[Counter.RX_BAD_FCS], m.counters[Counter.RX_OVERSIZE]), (2, 1))
        self.assertClean(bench)
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.receive(arp, fcs_bad=True)
        m.host_rx_frame(bench.cycle, bench.cycle + 4, arp, 0)
        self.assertErrors(bench, "ends with tuser 0x0, expected 0x1")
        bench.receive(arp)
        m.host_rx_frame(bench.cycle, bench.cycle + 4, arp, 2)
        self.assertErrors(bench, "ends with tuser 0x2, expected 0x0")

    def test_cut_host_frame_may_leave_before_its_input_ends(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        arp = bytes.fromhex("ffffffffffff") + PEER_MAC.to_bytes(6, "big") + b"\x08\x06" + bytes(46)
        long = arp + bytes(125 * 16 - len(arp))
        m.begin_cycle(bench.cycle)
        m.host_rx_frame(bench.cycle - 100, bench.cycle, long[: 95 * 16], 2)
        self.assertEqual(len(m.outstanding()), 1)
        bench.receive(long, fcs_bad=True)
        self.assertEqual(m.counters[Counter.RX_HOST_FRAMES], 1)
        self.assertEqual(m.outstanding(), [])
        self.assertClean(bench)
        m.begin_cycle(bench.cycle)
        m.host_rx_frame(bench.cycle - 100, bench.cycle, long[: 95 * 16], 0)
        self.assertErrors(bench, "with none expected")

    def test_finish_requires_an_end_for_every_message(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(64))
        bench.engine_frame(0, bytes(64), first + 4)
        m.finish()
        self.assertErrors(bench, "neither acknowledged, cancelled nor discarded")
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, bytes(64))
        bench.engine_frame(0, bytes(64), first + 4)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START + 64))
        bench.idle_until(bench.cycle + 100)
        m.finish()
        self.assertClean(bench)

    # RETRANSMISSION TIMER
    #
    # The model leaves reset in cycle 0, so cycle 1 is the first after reset and TIME[7:0] is cycle - 1. Connection
    # 0 ticks in cycles 1, 257, 513, 769, 1025 and so on, and connection 1 one cycle later.

    def timed_bench(self, timeout=2, limits=None, **setup):
        bench = Bench()
        bench.write(Reg.RETRANSMIT_TIMEOUT, timeout)
        if limits is not None:
            bench.write(Reg.RETRANSMIT_LIMITS, limits)
        bench.setup(0, **setup)
        return bench

    def test_tick_cycles(self):
        bench = Bench()
        bench.step()
        m = bench.model
        self.assertEqual(m.tick_after(0, 1), 257)
        self.assertEqual(m.tick_after(0, 0), 1)
        self.assertEqual(m.tick_after(3, 1, 2), 260)
        self.assertEqual(m.ticks_between(0, 2, 770), 3)
        self.assertTrue(m.is_tick(2, 259))

    def test_expiry_starts_a_go_back_from_snd_una(self):
        # Two messages sent good, no ACK. The timer starts at the first frame end (cycle 29, applied at most 4
        # cycles later) with 2 ticks, so it expires in the tick of cycle 513, the second after the start, and its
        # effects are seen from cycle 514.
        bench = self.timed_bench()
        m = bench.model
        conn = m.conns[0]
        end = bench.sent(0, b"a" * 64)
        self.assertEqual(end, 29)
        self.assertEqual((conn.timer.expire_low, conn.timer.expire_high), (513, 513))
        bench.sent(0, b"b" * 32)
        bench.idle_until(514)
        self.assertEqual(m.counters[Counter.TIMEOUTS], 0)
        bench.step()
        self.assertEqual(m.counters[Counter.TIMEOUTS], 1)
        self.assertEqual((conn.retries, conn.backoff), (1, 1))
        self.assertEqual(conn.recover, (SND_START + 96) & 0xFFFFFFFF)
        self.assertEqual([e[0].payload[:1] for e in conn.go_back], [b"a", b"b"])
        # The restarted timer has 2 << 1 ticks from the expiry
        self.assertEqual(conn.timer.expire_low, 513 + 4 * 256)
        self.assertEqual(m.read_value(conn_address(0, ConnReg.STATE), bench.cycle)[0] >> 8, 0x1104)
        bench.engine_frame(0, b"a" * 64, 516, seq=SND_START)
        bench.engine_frame(0, b"b" * 32, bench.cycle, seq=SND_START + 64)
        self.assertEqual(m.counters[Counter.TX_RETRANSMIT_FRAMES], 2)
        self.assertEqual(conn.go_back, [])
        self.assertEqual(conn.snd_nxt, (SND_START + 96) & 0xFFFFFFFF)
        self.assertClean(bench)

    def test_retransmission_before_the_expiry_is_an_error(self):
        bench = self.timed_bench()
        bench.sent(0, b"a" * 64)
        bench.engine_frame(0, b"a" * 64, 400, seq=SND_START)
        self.assertErrors(bench, "neither the next message of a go-back nor a fast retransmission")

    def test_go_back_carries_the_current_rcv_nxt(self):
        bench = self.timed_bench()
        bench.sent(0, b"a" * 64)
        bench.ack(0, SND_START, payload=b"xyz")
        bench.idle_until(520)
        bench.engine_frame(0, b"a" * 64, 520, seq=SND_START, ack=RCV_START)
        self.assertErrors(bench, "carries ack")

    def test_go_back_skips_a_message_acknowledged_before_its_grant(self):
        bench = self.timed_bench()
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(520)
        bench.ack(0, SND_START + 64)
        self.assertEqual(len(m.conns[0].go_back), 1)
        bench.engine_frame(0, b"b" * 32, bench.cycle + 2, seq=SND_START + 64)
        self.assertEqual(m.counters[Counter.MSG_ACKED], 1)
        self.assertTrue(m.conns[0].go_back_active)
        self.assertClean(bench)
        bench.engine_frame(0, b"a" * 64, bench.cycle + 30, seq=SND_START)
        self.assertErrors(bench, "after an ACK had covered it")

    def test_new_message_waits_for_the_go_back(self):
        # The expiry in cycle 513 asks for A again. A new message whose frame starts in cycle 600 was granted
        # after cycle 517 at the earliest, because the MAC stream was idle until then, so it came before A.
        bench = self.timed_bench()
        bench.sent(0, b"a" * 64)
        bench.idle_until(560)
        bench.message(0, b"n" * 16)
        bench.engine_frame(0, b"n" * 16, 600)
        self.assertErrors(bench, "waits for its go-back")

    def test_pure_ack_waits_for_the_go_back(self):
        # The expiry in cycle 513 asks for A again, and a segment then sets the pending ACK. A pure ACK granted
        # after cycle 517 came ahead of the resend.
        bench = self.timed_bench()
        bench.sent(0, b"a" * 64)
        bench.idle_until(540)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"xyz"))
        bench.engine_frame(0, b"", 600)
        self.assertErrors(bench, "waits for its go-back")

    def test_frame_end_just_before_the_expiry_may_miss_the_go_back(self):
        # B's frame ends in cycle 510 and the expiry is in cycle 513, so B may be applied after the expiry: its
        # resend is allowed but not owed, and the recover point is one of two values.
        bench = self.timed_bench()
        m = bench.model
        bench.sent(0, b"a" * 64)
        first = bench.message(0, b"b" * 32)
        self.assertLess(first, 500)
        bench.engine_frame(0, b"b" * 32, 505)
        bench.idle_until(515)
        conn = m.conns[0]
        self.assertEqual([optional for _, optional in conn.go_back], [False, True])
        self.assertEqual(conn.recover_low, (SND_START + 64) & 0xFFFFFFFF)
        bench.engine_frame(0, b"a" * 64, 520, seq=SND_START)
        self.assertEqual(m.outstanding(), [])
        self.assertClean(bench)

    def test_walk_granted_before_a_second_expiry(self):
        # The second expiry (cycle 1537) restarts the go-back from snd_una; B's resend granted before it belongs to
        # the first walk and is no skip.
        bench = self.timed_bench()
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(516)
        bench.engine_frame(0, b"a" * 64, 516, seq=SND_START)
        bench.idle_until(1530)
        m.begin_cycle(1535)
        m.mac_tx_idle(1534)
        bench.idle_until(1545)
        conn = m.conns[0]
        data = m.expected_frame(conn, SND_START + 64, conn.rcv_nxt, b"b" * 32)
        m.begin_cycle(1545)
        m.tx_frame(1540, 1545, 1545, data, 0)
        self.assertEqual([e[0].payload[:1] for e in conn.go_back], [b"a", b"b"])
        self.assertClean(bench)

    def test_go_back_must_keep_message_order(self):
        bench = self.timed_bench()
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(520)
        bench.engine_frame(0, b"b" * 32, 520, seq=SND_START + 64)
        self.assertErrors(bench, "passes over")

    def test_ack_resets_backoff_and_stops_the_timer(self):
        bench = self.timed_bench()
        m = bench.model
        conn = m.conns[0]
        bench.sent(0, b"a" * 64)
        bench.idle_until(520)
        self.assertEqual(conn.backoff, 1)
        bench.ack(0, SND_START + 64)
        self.assertEqual((conn.backoff, conn.retries, conn.timer.running), (0, 0, False))
        self.assertEqual(conn.go_back, [])
        self.assertFalse(conn.go_back_active)
        self.assertEqual(m.outstanding(), [])
        self.assertClean(bench)

    def test_ack_in_the_expiry_window_makes_the_expiry_optional(self):
        # The ACK's last beat is in cycle 510, so it is applied in one of cycles 511 to 518, and the expiry in
        # cycle 513 may come before or after it.
        bench = self.timed_bench()
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(507)
        last = bench.ack(0, SND_START + 64)
        self.assertEqual(last, 510)
        self.assertEqual(m.counter_range(Counter.TIMEOUTS), (0, 1))
        self.assertEqual([optional for _, optional in m.conns[0].go_back], [True])
        self.assertFalse(any("retransmissions" in w for w in m.outstanding()))
        bench.engine_frame(0, b"b" * 32, 530, seq=SND_START + 64)
        self.assertClean(bench)

    def test_retry_limit_fails_the_connection(self):
        # RETRY_LIMIT 1: the first expiry (cycle 513) goes back, the second (backoff 1, 4 ticks later, in cycle
        # 1537) passes the limit and the connection fails in that tick with both messages held.
        bench = self.timed_bench(limits=0x105)
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(514)
        bench.engine_frame(0, b"a" * 64, 516, seq=SND_START)
        bench.engine_frame(0, b"b" * 32, bench.cycle, seq=SND_START + 64)
        bench.idle_until(1537)
        self.assertEqual(m.conns[0].state, State.ESTABLISHED)
        bench.step()
        self.assertEqual(m.conns[0].state, State.FAILED)
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_FAILED], 2)
        self.assertEqual(m.counters[Counter.TIMEOUTS], 2)
        self.assertEqual(m.irq_status, 1 << Irq.FAILED)
        self.assertEqual(m.conservation(), 0)
        self.assertEqual(m.read_value(conn_address(0, ConnReg.STATE), bench.cycle)[0], 0x14)
        # Within a few cycles of the failure the state check of a command may still see the connection live.
        self.assertEqual(bench.command(Opcode.ABORT, 0), [Resp.OKAY, Resp.SLVERR])
        bench.idle_until(bench.cycle + 5)
        self.assertEqual(bench.command(Opcode.ABORT, 0), [Resp.SLVERR])
        self.assertEqual(m.conns[0].state, State.FAILED)
        self.assertEqual(bench.write(conn_address(0, ConnReg.SND_START), 7), [Resp.OKAY])
        self.assertEqual(bench.command(Opcode.OPEN, 0), [Resp.OKAY])
        self.assertEqual(m.conns[0].generation, 2)
        self.assertClean(bench)

    def test_backoff_stops_at_its_limit(self):
        bench = self.timed_bench(timeout=1, limits=0xF01)
        conn = bench.model.conns[0]
        bench.sent(0, b"a" * 64)
        bench.idle_until(257 + 256 * (2 + 2 + 2) + 2)
        self.assertEqual((conn.retries, conn.backoff), (4, 1))
        self.assertEqual(conn.timer.ticks, 2)

    def test_timer_register_counts_ticks_left(self):
        bench = self.timed_bench(timeout=5)
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.idle_until(700)
        m.last_activity = -1000
        conn = m.conns[0]
        self.assertEqual((conn.timer.expire_low, conn.timer.expire_high), (1281, 1281))
        value, _, check = m._timer_read(conn, 700, True)
        self.assertEqual(check.values, {1 << 16 | 3})

    # FAST RETRANSMISSION

    def three_duplicates(self, bench, window=0xFFFF):
        for _ in range(3):
            bench.ack(0, SND_START, window=window)

    def test_third_duplicate_ack_resends_the_message_at_snd_una(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.ack(0, SND_START, window=0xFFFF)
        bench.ack(0, SND_START, window=0xFFFF)
        self.assertEqual(m.counters[Counter.FAST_RETRANSMITS], 0)
        bench.ack(0, SND_START, window=0xFFFF)
        self.assertEqual((m.counters[Counter.DUP_ACKS], m.counters[Counter.FAST_RETRANSMITS]), (3, 1))
        self.assertEqual(m.state_word_of(0) >> 12 & 3, 3)
        bench.ack(0, SND_START, window=0xFFFF)
        self.assertEqual((m.counters[Counter.DUP_ACKS], m.counters[Counter.FAST_RETRANSMITS]), (4, 1))
        bench.engine_frame(0, b"a" * 64, bench.cycle + 3, seq=SND_START)
        self.assertEqual(m.counters[Counter.TX_RETRANSMIT_FRAMES], 1)
        self.assertClean(bench)
        bench.engine_frame(0, b"a" * 64, bench.cycle + 3, seq=SND_START)
        self.assertErrors(bench, "neither the next message")

    def test_segments_that_are_not_duplicate_acks(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.ack(0, SND_START)
        bench.ack(0, SND_START)
        bench.ack(0, SND_START)
        self.assertEqual(m.counters[Counter.DUP_ACKS], 0)
        bench.sent(0, b"a" * 64)
        bench.ack(0, SND_START, window=0x1000)
        bench.ack(0, SND_START, payload=b"q")
        bench.ack(0, SND_START, flags=TCP_ACK | TCP_FIN, seq=RCV_START + 5)
        self.assertEqual(m.counters[Counter.DUP_ACKS], 0)
        self.assertClean(bench)

    def test_advancing_ack_withdraws_a_fast_retransmission(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        self.three_duplicates(bench)
        bench.ack(0, SND_START + 64)
        self.assertIsNone(m.conns[0].fast)
        self.assertEqual(m.conns[0].dup_count, 0)
        self.assertEqual(m.outstanding(), [])
        bench.engine_frame(0, b"a" * 64, bench.cycle + 30, seq=SND_START)
        self.assertErrors(bench, "after an ACK had covered it")

    def test_no_fast_retransmission_during_a_go_back(self):
        bench = self.timed_bench()
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(520)
        self.three_duplicates(bench, window=0xFFFF)
        self.assertEqual((m.counters[Counter.DUP_ACKS], m.counters[Counter.FAST_RETRANSMITS]), (3, 0))
        bench.engine_frame(0, b"a" * 64, bench.cycle + 3, seq=SND_START)
        bench.engine_frame(0, b"b" * 32, bench.cycle, seq=SND_START + 64)
        self.assertClean(bench)

    # WINDOW PROBES

    def test_probe_at_expiry_when_the_head_does_not_fit(self):
        # A is acknowledged with window 100. B (128 bytes) does not fit, so the timer starts when B is complete
        # with 2 ticks and expires in cycle 513, which requests one probe at snd_una - 1.
        bench = self.timed_bench(window=200)
        m = bench.model
        conn = m.conns[0]
        bench.sent(0, b"a" * 64)
        bench.ack(0, SND_START + 64, window=100)
        self.assertFalse(conn.timer.running)
        bench.message(0, b"b" * 128)
        self.assertTrue(conn.probe_wanted())
        self.assertEqual(conn.timer.expire_high, 513)
        self.assertEqual(m.state_word_of(0) >> 11 & 1, 1)
        bench.engine_frame(0, b"", 400, seq=SND_START + 63)
        self.assertErrors(bench, "without a timer expiry")
        m.errors.clear()
        bench.idle_until(515)
        self.assertEqual(m.counters[Counter.TIMEOUTS], 0)
        self.assertEqual((conn.backoff, conn.retries, conn.probe_requests), (1, 0, 1))
        bench.engine_frame(0, b"", 520, seq=SND_START + 63)
        self.assertEqual(m.counters[Counter.TX_PROBE_FRAMES], 2)
        self.assertEqual(conn.probe_requests, 0)
        bench.ack(0, SND_START + 64, window=300)
        self.assertFalse(conn.probe_wanted())
        bench.engine_frame(0, b"b" * 128, bench.cycle + 4)
        self.assertClean(bench)

    # RST, SYN AND FIN

    def test_rst_at_rcv_nxt_resets_the_connection(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        bench.message(0, b"b" * 20)
        bench.ack(0, SND_START, flags=TCP_RST)
        conn = m.conns[0]
        self.assertEqual(conn.state, State.RESET)
        self.assertEqual(m.counters[Counter.RX_RESETS], 1)
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_RESET], 2)
        self.assertEqual(m.irq_status, 1 << Irq.PEER_RESET)
        self.assertEqual(m.conservation(), 0)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"late"))
        self.assertEqual(len(m.host_expected), 1)
        self.assertEqual(m.counters[Counter.RX_APP_SEGMENTS], 1)
        self.assertClean(bench)

    def test_rst_and_syn_in_window_get_a_challenge_ack(self):
        # RCV_WINDOW is 0x2000: an RST 1 or 0x1FFF past rcv_nxt is challenged, one 0x2000 past or before is not.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        for offset in (0x2000, -1):
            bench.ack(0, SND_START, seq=(RCV_START + offset) & 0xFFFFFFFF, flags=TCP_RST)
        self.assertEqual((m.counters[Counter.RX_CHALLENGES], m.conns[0].pending), (0, PENDING_CLEAR))
        for offset in (1, 0x1FFF):
            bench.ack(0, SND_START, seq=RCV_START + offset, flags=TCP_RST | TCP_ACK)
        bench.ack(0, SND_START, flags=TCP_SYN | TCP_ACK, payload=b"syn")
        self.assertEqual(m.counters[Counter.RX_CHALLENGES], 3)
        self.assertEqual(m.conns[0].pending, PENDING_SET)
        self.assertEqual((m.conns[0].state, m.conns[0].rcv_nxt), (State.ESTABLISHED, RCV_START))
        self.assertEqual(m.app_expected, type(m.app_expected)())
        self.assertClean(bench)

    def test_fin_in_order_takes_one_sequence_number(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.ack(0, SND_START, seq=RCV_START + 9, flags=TCP_ACK | TCP_FIN)
        self.assertEqual((conn.rcv_nxt, m.counters[Counter.RX_FINS]), (RCV_START, 0))
        bench.ack(0, SND_START, seq=RCV_START, payload=b"bye", flags=TCP_ACK | TCP_FIN | TCP_PSH)
        self.assertEqual(conn.rcv_nxt, RCV_START + 4)
        self.assertEqual(m.counters[Counter.RX_FINS], 1)
        self.assertTrue(conn.fin_received)
        self.assertEqual(m.irq_status, 1 << Irq.PEER_FIN)
        self.assertEqual(m.state_word_of(0) >> 8 & 3, 3)
        bench.ack(0, SND_START, seq=RCV_START + 4, payload=b"more")
        self.assertEqual(conn.rcv_nxt, RCV_START + 4)
        self.assertEqual([p.data for p in m.app_expected], [b"bye"])
        bench.engine_frame(0, b"", bench.cycle + 10, ack=RCV_START + 4)
        self.assertEqual(conn.pending, PENDING_CLEAR)
        bench.sent(0, b"c" * 10)
        self.assertClean(bench)

    # RECEIVE ERRORS

    def test_segment_without_payload_needs_no_room(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        for k in range(32):
            bench.receive(bench.peer_frame(0, RCV_START + k, SND_START, b"x"))
        bench.receive(bench.peer_frame(0, RCV_START + 32, SND_START, b"x"))
        self.assertEqual(m.counters[Counter.RX_DROP_APP_ROOM], 1)
        bench.receive(bench.peer_frame(0, RCV_START + 32, SND_START + 0, window=0x1234))
        self.assertEqual(m.counters[Counter.RX_DROP_APP_ROOM], 1)
        self.assertEqual(m.conns[0].snd_wnd, 0x1234)
        self.assertClean(bench)

    def test_truncated_and_oversize_frames(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        whole = bench.peer_frame(0, RCV_START, SND_START, bytes(100))
        bench.receive(whole[:100])
        self.assertEqual((m.counters[Counter.RX_TRUNCATED], m.counters[Counter.RX_BAD_CHECKSUM]), (1, 1))
        self.assertEqual(m.counters[Counter.RX_APP_SEGMENTS], 1)
        big = bench.peer_frame(0, RCV_START, SND_START, bytes(1460)) + bytes(10)
        bench.receive(big)
        self.assertEqual((m.counters[Counter.RX_OVERSIZE], m.counters[Counter.RX_BAD_CHECKSUM]), (1, 2))
        arp = bytes.fromhex("ffffffffffff") + PEER_MAC.to_bytes(6, "big") + b"\x08\x06" + bytes(1520)
        bench.receive(arp)
        self.assertEqual(m.counters[Counter.RX_OVERSIZE], 2)
        self.assertEqual(len(m.host_expected[-1].data), 1520)
        self.assertEqual(m.conns[0].rcv_nxt, RCV_START)
        self.assertEqual(m.irq_status, 1 << Irq.RX_ERROR)
        self.assertClean(bench)

    # LIFECYCLE

    def test_commands_and_their_refusals(self):
        bench = Bench()
        m = bench.model
        self.assertEqual(bench.command(Opcode.DRAIN, 0), [Resp.SLVERR])
        self.assertEqual(bench.command(Opcode.ABORT, 0), [Resp.SLVERR])
        self.assertEqual(bench.command(5, 0), [Resp.SLVERR])
        bench.setup(0)
        self.assertEqual(bench.command(Opcode.OPEN, 0), [Resp.SLVERR])
        self.assertEqual(bench.command(Opcode.DRAIN, 4), [Resp.SLVERR])
        self.assertEqual(bench.command(Opcode.DRAIN, 0), [Resp.OKAY])
        self.assertEqual(m.conns[0].state, State.DRAINING)
        self.assertEqual(bench.command(Opcode.DRAIN, 0), [Resp.SLVERR])
        self.assertEqual(bench.command(Opcode.OPEN, 0), [Resp.SLVERR])
        self.assertEqual(bench.command(Opcode.ABORT, 0), [Resp.OKAY])
        self.assertEqual(m.conns[0].state, State.CLOSED)
        bench.idle_until(bench.cycle + 5)
        self.assertEqual(bench.write(conn_address(0, ConnReg.SND_START), 5), [Resp.OKAY])
        self.assertEqual(bench.command(Opcode.OPEN, 0), [Resp.OKAY])
        self.assertEqual((m.conns[0].generation, m.conns[0].snd_una), (2, 5))
        self.assertClean(bench)

    def test_command_meeting_a_close_of_its_own(self):
        # An RST closes the connection in one of cycles L + 1 to L + 8, so an ABORT answered in L + 2 may be taken
        # as live (OKAY, no effect) or not (SLVERR), and the connection stays reset.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 30)
        last = bench.ack(0, SND_START, flags=TCP_RST)
        bench.idle_until(last + 2)
        self.assertEqual(bench.command(Opcode.ABORT, 0), [Resp.OKAY, Resp.SLVERR])
        self.assertEqual(m.conns[0].state, State.RESET)
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_RESET], 1)
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_ABORT], 0)
        self.assertEqual(bench.write(conn_address(0, ConnReg.PORTS), 1, 0), [Resp.OKAY, Resp.SLVERR])
        self.assertClean(bench)

    def test_close_meeting_a_gap_counts_the_close(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        beats = to_beats(bytes(64))
        bench.step(beat=(beats[0][0], 64, 0))
        bench.step(write=(Reg.COMMAND, command(Opcode.ABORT, 0), 0xF))
        self.assertEqual((m.counters[Counter.MSG_DROP_GAP], m.counters[Counter.MSG_DROP_CONN]), (0, 1))
        self.assertClean(bench)

    def test_beats_after_an_undecided_close(self):
        # The model drops the message at the RST, but the engine may take its last beat before the close.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        frame = bench.peer_frame(0, RCV_START, SND_START, flags=TCP_RST)
        beats = to_beats(bytes(32))
        bench.step(beat=(beats[0][0], 32, 0))
        m.begin_cycle(bench.cycle)
        m.rx_frame(bench.cycle - 3, bench.cycle, frame, False)
        bench.step(beat=(beats[1][0], 0, 1))
        self.assertEqual(m.counter_range(Counter.MSG_DROP_CONN), (0, 1))
        self.assertEqual(m.counter_range(Counter.MSG_ACCEPTED), (0, 1))
        self.assertEqual(m.counter_range(Counter.MSG_DISCARDED_RESET), (0, 1))
        self.assertClean(bench)

    def test_abort_discards_every_message_held(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 64)
        bench.ack(0, SND_START + 64)
        bench.idle_until(bench.cycle + 40)
        bench.message(0, b"c" * 20)
        spec = bench.message(0, b"d" * 64, spec=True)
        bench.command(Opcode.ABORT, 0)
        c = m.counters
        self.assertEqual((c[Counter.MSG_ACKED], c[Counter.MSG_DISCARDED_ABORT]), (1, 3))
        self.assertEqual(m.conservation(), 0)
        self.assertEqual(m.irq_status, 0)
        bench.step(verdict=False)
        self.assertEqual((c[Counter.VERDICT_CANCEL], c[Counter.MSG_CANCELLED]), (1, 0))
        self.assertEqual(m.spec_entries[0].end, DISCARDED)
        self.assertTrue(spec > 0)
        self.assertEqual(m.outstanding(), [])
        m.finish()
        self.assertClean(bench)

    def test_frame_in_flight_at_an_abort_ends_with_the_mark(self):
        # The ABORT's BVALID is in cycle 40, so a last beat first offered in cycle 41 or later must carry the mark.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        first = bench.message(0, b"a" * 200)
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, b"a" * 200)
        bench.idle_until(40)
        bench.command(Opcode.ABORT, 0)
        m.begin_cycle(bench.cycle + 16)
        m.tx_frame(first + 20, first + 35, bench.cycle + 16, data, 1)
        self.assertEqual(m.counters[Counter.TX_ABORTED_FRAMES], 1)
        self.assertClean(bench)
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        first = bench.message(0, b"a" * 200)
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, b"a" * 200)
        bench.idle_until(40)
        bench.command(Opcode.ABORT, 0)
        m.begin_cycle(bench.cycle + 16)
        m.tx_frame(first + 20, first + 35, bench.cycle + 16, data, 0)
        self.assertErrors(bench, "ended without the abort mark")

    def test_no_frame_of_a_closed_connection_after_an_idle_stream(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.message(0, b"a" * 100)
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, b"a" * 100)
        bench.command(Opcode.ABORT, 0)
        bench.idle_until(bench.cycle + 40)
        m.begin_cycle(bench.cycle + 10)
        m.tx_frame(bench.cycle + 1, bench.cycle + 10, bench.cycle + 10, data, 1)
        self.assertErrors(bench, "granted after its close")

    def test_message_in_progress_is_dropped_at_a_close(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        beats = to_beats(bytes(64))
        bench.step(beat=(beats[0][0], 64, 0))
        bench.step(beat=(beats[1][0], 0, 0), write=(Reg.COMMAND, command(Opcode.ABORT, 0), 0xF))
        self.assertEqual(m.counters[Counter.MSG_DROP_CONN], 1)
        bench.step(beat=(beats[2][0], 0, 0))
        bench.step(beat=(beats[3][0], 0, 1))
        self.assertEqual(m.counters[Counter.MSG_ACCEPTED], 0)
        self.assertEqual(m.input_state, "idle")
        self.assertClean(bench)

    def test_drain_ends_at_the_first_tick_with_an_empty_buffer(self):
        # The ACK's last beat is in cycle 600, so the message is surely released by cycle 600 + 1 + 8 + 16.
        # Connection 0 ticks in cycle 769, where the drain ends.
        bench = self.timed_bench(timeout=100)
        m = bench.model
        bench.sent(0, b"a" * 64)
        self.assertEqual(bench.command(Opcode.DRAIN, 0), [Resp.OKAY])
        bench.message(0, b"late")
        self.assertEqual(m.counters[Counter.MSG_DROP_CONN], 1)
        bench.idle_until(597)
        self.assertEqual(bench.ack(0, SND_START + 64), 600)
        bench.idle_until(769)
        self.assertEqual(m.conns[0].state, State.DRAINING)
        bench.step()
        self.assertEqual(m.conns[0].state, State.CLOSED)
        self.assertEqual(m.irq_status, 1 << Irq.DRAIN_ENDED | 1 << Irq.MSG_DROPPED)
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_ABORT], 0)
        self.assertClean(bench)

    def test_verdicts_keep_their_binding_across_a_reopen(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.message(0, b"a" * 64, spec=True)
        bench.command(Opcode.ABORT, 0)
        bench.command(Opcode.OPEN, 0)
        bench.idle_until(bench.cycle + 3)
        bench.message(0, b"b" * 64, spec=True)
        bench.step(verdict=False)
        bench.step(verdict=True)
        a, b = m.spec_entries
        self.assertEqual((a.end, a.generation, b.generation), (DISCARDED, 1, 2))
        self.assertEqual((b.verdict, m.counters[Counter.MSG_CANCELLED]), (True, 0))
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_ABORT], 1)
        bench.engine_frame(0, b"b" * 64, bench.cycle + 2)
        self.assertClean(bench)

    def test_first_beat_while_a_reset_is_applied(self):
        # The RST's last beat is in cycle L, so the close is applied in one of cycles L + 1 to L + 8. A one-beat
        # message in cycle L + 3 is dropped, or accepted and then discarded.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        last = bench.ack(0, SND_START, flags=TCP_RST)
        bench.idle_until(last + 3)
        bench.message(0, b"x" * 10)
        self.assertEqual(m.counter_range(Counter.MSG_DROP_CONN), (0, 1))
        self.assertEqual(m.counter_range(Counter.MSG_ACCEPTED), (0, 1))
        self.assertEqual(m.counter_range(Counter.MSG_DISCARDED_RESET), (0, 1))
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"late"))
        self.assertTrue(m.host_expected[-1].optional)
        bench.receive(bench.peer_frame(0, RCV_START, SND_START, b"later"))
        self.assertFalse(m.host_expected[-1].optional)
        self.assertClean(bench)

    def test_drain_waits_for_a_verdict_and_ends_after_a_cancel(self):
        # B is cancelled in cycle 300 and never gets a frame. The MAC stream is idle, so the buffer is surely empty
        # by cycle 301 + 16 + 8 + 16, and the drain ends in connection 0's tick of cycle 513.
        bench = self.timed_bench(timeout=100)
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.ack(0, SND_START + 64)
        bench.message(0, b"b" * 64, spec=True)
        bench.command(Opcode.DRAIN, 0)
        bench.idle_until(300)
        self.assertIn("end of the drain of connection 0", m.outstanding())
        bench.step(verdict=False)
        bench.idle_until(513)
        self.assertEqual(m.conns[0].state, State.DRAINING)
        bench.step()
        self.assertEqual(m.conns[0].state, State.CLOSED)
        self.assertEqual((m.counters[Counter.MSG_CANCELLED], m.counters[Counter.MSG_ACKED]), (1, 1))
        self.assertEqual(m.conservation(), 0)
        self.assertEqual(m.outstanding(), [])
        self.assertClean(bench)

    def test_segment_classified_before_an_abort_ends_after_the_reopen(self):
        # The segment's third beat is before the ABORT, so it belongs to generation 1 and cannot change generation 2.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        frame = bench.peer_frame(0, RCV_START, SND_START + 5000, bytes(300))
        first = bench.cycle
        bench.idle_until(first + 3)
        bench.command(Opcode.ABORT, 0)
        bench.command(Opcode.OPEN, 0)
        bench.idle_until(first + 20)
        m.begin_cycle(bench.cycle)
        m.rx_frame(first, bench.cycle, frame, False)
        bench.step()
        conn = m.conns[0]
        self.assertEqual((conn.generation, conn.pending, conn.rcv_nxt), (2, PENDING_CLEAR, RCV_START))
        self.assertEqual((m.counters[Counter.RX_APP_SEGMENTS], len(m.host_expected), len(m.app_expected)), (1, 0, 0))
        bench.engine_frame(0, b"", bench.cycle + 3)
        self.assertErrors(bench, "without a pending ACK")

    def test_late_pass_and_late_cancel(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        first = bench.message(0, b"a" * 64, spec=True)
        bench.engine_frame(0, b"a" * 64, first + 6, abort=True)
        bench.step(verdict=True)
        bench.engine_frame(0, b"a" * 64, bench.cycle + 4)
        first = bench.message(0, b"b" * 64, spec=True)
        bench.engine_frame(0, b"b" * 64, first + 6, abort=True)
        bench.step(verdict=False)
        m.settle()
        c = m.counters
        self.assertEqual((c[Counter.LATE_VERDICT], c[Counter.LATE_PASS], c[Counter.LATE_CANCEL]), (2, 1, 1))
        self.assertEqual(c[Counter.MSG_CANCELLED], 1)
        self.assertClean(bench)

    def test_counter_ranges_after_an_undecided_close(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        last = bench.ack(0, SND_START + 64)
        bench.idle_until(last + 4)
        bench.command(Opcode.ABORT, 0)
        self.assertEqual(m.counter_range(Counter.MSG_ACKED), (0, 1))
        self.assertEqual(m.counter_range(Counter.MSG_DISCARDED_ABORT), (0, 1))
        m.last_activity = -1000
        _, _, check = m.read_value(counter_address(Counter.MSG_ACKED), bench.cycle)
        self.assertIsInstance(check, Check)
        self.assertEqual(list(check.values), [0, 1])
        self.assertEqual(m.messages[0].end, ACKED)

    # CLOSES AND SEGMENTS NOT YET APPLIED

    def test_abort_meets_a_segment_before_or_after_its_application(self):
        # A segment whose last beat is in cycle R is applied in R + 3. An ABORT answered in R + 3 or earlier
        # leaves it without effect, and one answered in R + 4 finds it applied.
        for offset in range(1, 7):
            with self.subTest(offset=offset):
                bench = Bench()
                m = bench.model
                bench.setup(0)
                last = bench.ack(0, SND_START, payload=b"d" * 20)
                bench.idle_until(last + offset)
                self.assertEqual(bench.command(Opcode.ABORT, 0), [Resp.OKAY])
                applied = offset > 3
                self.assertEqual(len(m.app_expected), int(applied))
                self.assertEqual(m.conns[0].rcv_nxt, RCV_START + 20 * applied)
                self.assertEqual(m.counters[Counter.RX_DELIVERED], int(applied))
                self.assertEqual(m.counters[Counter.RX_APP_SEGMENTS], 1)
                self.assertNotIn(ConnReg.RCV_NXT, m.conns[0].loose)
                if applied:
                    m.app_packet(last + 4, last + 5, 0, b"d" * 20)
                m.last_activity = -1000
                value, _, exact = m.read_value(conn_address(0, ConnReg.RCV_NXT), bench.cycle + 60)
                self.assertEqual((value, exact), (RCV_START + 20 * applied, True))
                self.assertClean(bench)

    def test_abort_takes_back_an_ack_not_yet_applied(self):
        # The ACK of A is taken back by the ABORT in R + 2, so A is discarded, not acknowledged.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        last = bench.ack(0, SND_START + 64)
        bench.idle_until(last + 2)
        bench.command(Opcode.ABORT, 0)
        self.assertEqual(m.counter_range(Counter.MSG_ACKED), (0, 0))
        self.assertEqual(m.counter_range(Counter.MSG_DISCARDED_ABORT), (1, 1))
        self.assertEqual(m.counters[Counter.ACKS], 0)
        self.assertEqual(m.conns[0].snd_una, SND_START)
        self.assertEqual(m.conservation(), 0)
        self.assertClean(bench)

    def test_failure_takes_effect_at_its_tick(self):
        # RETRANSMIT_TIMEOUT 1 and RETRY_LIMIT 0: A ends good before cycle 250, so its timer expires and the
        # connection fails in connection 0's tick of cycle 257. A frame whose last beat is first offered in that
        # cycle must carry the abort mark; one offered in cycle 256 and taken in 257 may end good.
        for stall, abort, clean in ((0, False, False), (0, True, True), (1, False, True)):
            with self.subTest(stall=stall, abort=abort):
                bench = self.timed_bench(timeout=1, limits=0)
                m = bench.model
                bench.sent(0, b"a" * 16)
                self.assertEqual((m.conns[0].timer.expire_low, m.conns[0].timer.expire_high), (257, 257))
                bench.idle_until(238)
                bench.message(0, b"b" * 64)
                bench.idle_until(256)
                self.assertEqual(m.conns[0].state, State.ESTABLISHED)
                bench.engine_frame(0, b"b" * 64, 250 - stall, seq=SND_START + 16, abort=abort, stall=stall)
                self.assertEqual(m.conns[0].state, State.FAILED)
                self.assertEqual(m.conns[0].close_high, 257)
                self.assertEqual(m.counters[Counter.MSG_DISCARDED_FAILED], 2)
                if clean:
                    self.assertClean(bench)
                else:
                    self.assertErrors(bench, "ended without the abort mark")

    def test_failure_meets_a_segment_before_or_after_its_application(self):
        # The failure in cycle 257 leaves a segment whose last beat is in cycle 254 or later without effect.
        for before in range(0, 7):
            with self.subTest(before=before):
                bench = self.timed_bench(timeout=1, limits=0)
                m = bench.model
                bench.sent(0, b"a" * 16)
                bench.idle_until(257 - before - 4)
                last = bench.ack(0, SND_START, payload=b"d" * 20)
                self.assertEqual(last, 257 - before)
                bench.idle_until(260)
                applied = before > 3
                self.assertEqual(m.conns[0].state, State.FAILED)
                self.assertEqual(len(m.app_expected), int(applied))
                self.assertEqual(m.conns[0].rcv_nxt, RCV_START + 20 * applied)
                self.assertEqual(m.counters[Counter.RX_DELIVERED], int(applied))
                self.assertEqual(m.counters[Counter.MSG_DISCARDED_FAILED], 1)
                self.assertClean(bench)

    def test_drain_end_meets_a_segment_before_or_after_its_application(self):
        # An idle draining connection ends its drain in the tick of cycle 257 unless a segment applied in or
        # before that tick has set the pending ACK. One applied after the tick has no effect.
        for before in range(0, 7):
            with self.subTest(before=before):
                bench = self.timed_bench(timeout=100)
                m = bench.model
                bench.command(Opcode.DRAIN, 0)
                bench.idle_until(257 - before - 4)
                last = bench.ack(0, SND_START, payload=b"d" * 20)
                self.assertEqual(last, 257 - before)
                bench.idle_until(258)
                applied = before >= 3
                self.assertEqual(m.conns[0].state, State.DRAINING if applied else State.CLOSED)
                self.assertIsNone(m.conns[0].drain_low)
                self.assertEqual(len(m.app_expected), int(applied))
                self.assertEqual(m.conns[0].rcv_nxt, RCV_START + 20 * applied)
                self.assertEqual(m.counters[Counter.RX_DELIVERED], int(applied))
                self.assertClean(bench)
                if applied:
                    self.assertEqual(m.conns[0].pending, PENDING_SET)
                    m.app_packet(last + 4, last + 5, 0, b"d" * 20)
                    bench.engine_frame(0, b"", 300, ack=RCV_START + 20)
                    bench.idle_until(514)
                    self.assertEqual(m.conns[0].state, State.CLOSED)
                    self.assertClean(bench)

    # RULES OF THE LATEST SPECIFICATION

    def test_release_waits_for_a_resend_in_flight(self):
        # The expiry in cycle 513 asks for A and B again. A's resend is granted before the ACK of A (last beat
        # 518, applied from 519) and stalls on the MAC stream until cycle 553, so A is released after that and
        # its room is surely back 24 cycles after the release, not 24 cycles after the ACK.
        bench = self.timed_bench()
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(515)
        self.assertEqual(bench.ack(0, SND_START + 64), 518)
        bench.engine_frame(0, b"a" * 64, 516, seq=SND_START, stall=30)
        self.assertEqual(bench.cycle, 554)
        bench.idle_until(600)
        self.assertEqual(m._buffer_use(0, 577)[3], 2)
        self.assertEqual(m._buffer_use(0, 578)[3], 1)
        self.assertClean(bench)

    def test_release_is_oldest_first_one_per_cycle(self):
        # One ACK covers three messages, applied from cycle V. They are released in cycles V, V + 1 and V + 2,
        # and the room of each is surely back 24 cycles later.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        for payload in (b"a" * 16, b"b" * 16, b"c" * 16):
            bench.sent(0, payload)
        visible = bench.ack(0, SND_START + 48) + 1
        bench.idle_until(visible + 60)
        held = [m._buffer_use(0, visible + 23 + k)[3] for k in range(4)]
        self.assertEqual(held, [3, 2, 1, 0])
        self.assertClean(bench)

    def test_release_waits_for_a_resend_of_another_message(self):
        # One ACK covers twelve messages, applied from cycle V, so they would be released in cycles V + 8 to
        # V + 19. The third duplicate ACK, applied from V + 12, asks for the thirteenth again, and its resend stalls
        # on the MAC stream until cycle E. Releases wait while that frame is granted or on the stream, so the
        # first four are surely back 16 cycles after their release and the other eight from E + 17 on, one a cycle.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        for k in range(13):
            bench.sent(0, bytes([65 + k]) * 16)
        visible = bench.ack(0, SND_START + 12 * 16) + 1
        for _ in range(3):
            duplicate = bench.ack(0, SND_START + 12 * 16) + 1
        self.assertEqual(duplicate, visible + 12)
        self.assertEqual(m.counters[Counter.FAST_RETRANSMITS], 1)
        bench.engine_frame(0, bytes([77]) * 16, duplicate + 3, seq=SND_START + 12 * 16, stall=40)
        end = bench.cycle - 1
        bench.idle_until(end + 60)
        held = [m._buffer_use(0, visible + 23 + k)[3] for k in range(6)]
        self.assertEqual(held, [13, 12, 11, 10, 9, 9])
        held = [m._buffer_use(0, end + 16 + k)[3] for k in (0, 1, 2, 8, 9)]
        self.assertEqual(held, [9, 8, 7, 1, 1])
        self.assertClean(bench)

    def test_expiry_that_meets_an_ack_may_leave_no_go_back(self):
        # The timer expires in cycle 513 and the ACK of A is seen from cycle 510, so the ACK may be applied first
        # and the expiry then has no effect. The recover point may have stayed at SND_START, below snd_una, so
        # the third duplicate ACK may start a fast retransmission of B.
        bench = self.timed_bench()
        m = bench.model
        conn = m.conns[0]
        bench.sent(0, b"a" * 64)
        bench.sent(0, b"b" * 32)
        bench.idle_until(506)
        self.assertEqual(bench.ack(0, SND_START + 64), 509)
        self.assertEqual(m.counter_range(Counter.TIMEOUTS), (0, 1))
        self.assertTrue(conn.go_back_active)
        for _ in range(3):
            bench.ack(0, SND_START + 64)
        self.assertEqual(m.counter_range(Counter.FAST_RETRANSMITS), (0, 1))
        bench.engine_frame(0, b"b" * 32, bench.cycle + 3, seq=SND_START + 64)
        bench.ack(0, SND_START + 96)
        bench.idle_until(bench.cycle + 60)
        self.assertEqual(m.counters[Counter.TX_RETRANSMIT_FRAMES], 1)
        self.assertClean(bench)

    def test_drain_waits_for_its_pending_ack(self):
        # As in the drain test, but the ACK carries data, so the pending ACK is set until a pure ACK ends good.
        # The drain cannot end in cycle 769, and ends in the first tick after the pure ACK's clear is applied.
        bench = self.timed_bench(timeout=100)
        m = bench.model
        bench.sent(0, b"a" * 64)
        bench.command(Opcode.DRAIN, 0)
        bench.idle_until(597)
        self.assertEqual(bench.ack(0, SND_START + 64, payload=b"last"), 600)
        self.assertEqual(m.conns[0].pending, PENDING_SET)
        bench.idle_until(800)
        self.assertEqual(m.conns[0].state, State.DRAINING)
        bench.engine_frame(0, b"", 900, ack=RCV_START + 4)
        self.assertEqual(m.conns[0].pending, PENDING_CLEAR)
        bench.idle_until(1025)
        self.assertEqual(m.conns[0].state, State.DRAINING)
        bench.step()
        self.assertEqual(m.conns[0].state, State.CLOSED)
        self.assertClean(bench)

    def test_open_sets_the_recover_point(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        m.last_activity = -1000
        value, _, exact = m.read_value(conn_address(0, ConnReg.RECOVER), bench.cycle)
        self.assertEqual((value, exact), (SND_START, True))
        value, _, check = m.read_value(conn_address(0, ConnReg.STATE), bench.cycle)
        self.assertEqual(check.mask >> 10 & 1, 1)
        self.assertEqual(value >> 10 & 1, 0)

    def test_every_duplicate_ack_counts(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.sent(0, b"a" * 64)
        for _ in range(5):
            bench.ack(0, SND_START, window=0xFFFF)
        self.assertEqual((m.counters[Counter.DUP_ACKS], m.counters[Counter.FAST_RETRANSMITS]), (5, 1))
        self.assertEqual(m.conns[0].dup_count, 3)

    def test_payload_after_a_fin_counts_by_its_sequence_number(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        bench.ack(0, SND_START, seq=RCV_START, payload=b"bye", flags=TCP_ACK | TCP_FIN | TCP_PSH)
        kinds = (Counter.RX_DELIVERED, Counter.RX_TRIMMED, Counter.RX_OUT_OF_ORDER, Counter.RX_OLD)
        self.assertEqual([m.counters[k] for k in kinds], [1, 0, 0, 0])
        bench.ack(0, SND_START, seq=RCV_START + 4, payload=b"more")
        bench.ack(0, SND_START, seq=RCV_START + 2, payload=b"overlap")
        self.assertEqual([m.counters[k] for k in kinds], [1, 0, 0, 0])
        bench.ack(0, SND_START, seq=RCV_START + 10, payload=b"ahead")
        bench.ack(0, SND_START, seq=RCV_START, payload=b"bye", flags=TCP_ACK | TCP_FIN | TCP_PSH)
        self.assertEqual([m.counters[k] for k in kinds], [1, 0, 1, 1])
        self.assertEqual(m.conns[0].rcv_nxt, RCV_START + 4)
        self.assertEqual(m.counter_range(Counter.RX_OUT_OF_ORDER), (1, 1))

    def test_message_dropped_at_a_close_sets_irq_bit_0(self):
        bench = Bench()
        m = bench.model
        bench.setup(0)
        beats = to_beats(bytes(64))
        bench.step(beat=(beats[0][0], 64, 0))
        bench.step(beat=(beats[1][0], 0, 0), write=(Reg.COMMAND, command(Opcode.ABORT, 0), 0xF))
        self.assertEqual(m.irq_status, 1 << Irq.MSG_DROPPED)
        self.assertEqual(m.irq_loose, 0)

    def test_frame_offered_before_an_abort_ends_good_and_changes_nothing(self):
        # The ABORT's BVALID is in cycle 60. The frame's last beat was first offered in cycle 55, so it may end
        # good, and the peer then holds the message, but SND_NXT stays and SND_GNT keeps the grant's advance.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.message(0, b"a" * 100)
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, b"a" * 100)
        bench.idle_until(60)
        bench.command(Opcode.ABORT, 0)
        m.begin_cycle(bench.cycle + 2)
        m.tx_frame(46, 55, bench.cycle + 2, data, 0)
        self.assertClean(bench)
        self.assertEqual((conn.snd_nxt, conn.snd_gnt), (SND_START, (SND_START + 100) & 0xFFFFFFFF))
        self.assertNotIn(ConnReg.SND_NXT, conn.loose)
        self.assertEqual(m.expected_stream(0), b"a" * 100)
        self.assertEqual(m.counters[Counter.MSG_DISCARDED_ABORT], 1)
        # Offered in the cycle of the close, it must carry the mark.
        bench = Bench()
        m = bench.model
        bench.setup(0)
        conn = m.conns[0]
        bench.message(0, b"a" * 100)
        data = m.expected_frame(conn, conn.snd_gnt, conn.rcv_nxt, b"a" * 100)
        bench.idle_until(60)
        bench.command(Opcode.ABORT, 0)
        m.begin_cycle(bench.cycle + 2)
        m.tx_frame(51, 60, bench.cycle + 2, data, 0)
        self.assertErrors(bench, "ended without the abort mark")

    def test_timer_after_an_ack_and_a_frame_end_of_one_cycle(self):
        # The ACK of A finds nothing else outstanding when the model applies it, and B's frame ends in the same
        # cycles. Taken after that end, snd_nxt is above snd_una, so the timer may restart at the ACK.
        bench = self.timed_bench()
        m = bench.model
        conn = m.conns[0]
        bench.sent(0, b"a" * 64)
        first = bench.message(0, b"b" * 32)
        last = bench.ack(0, SND_START + 64)
        self.assertFalse(conn.timer.running)
        bench.engine_frame(0, b"b" * 32, max(first + 4, bench.cycle))
        self.assertTrue(conn.timer.running)
        self.assertEqual(conn.timer.start_low, last + 1)
        self.assertClean(bench)

    def test_probe_timer_goes_on_after_the_window_reopens(self):
        # The probe's timer restarted at the expiry in cycle 513 with 4 ticks. B is sent after the window update
        # and finds it running, so its expiry in cycle 1537 starts a go-back of B.
        bench = self.timed_bench(window=200)
        m = bench.model
        conn = m.conns[0]
        bench.sent(0, b"a" * 64)
        bench.ack(0, SND_START + 64, window=100)
        bench.message(0, b"b" * 128)
        bench.idle_until(515)
        bench.engine_frame(0, b"", 520, seq=SND_START + 63)
        bench.ack(0, SND_START + 64, window=300)
        bench.engine_frame(0, b"b" * 128, bench.cycle + 4)
        self.assertEqual((conn.timer.running, conn.timer.expire_high), (True, 1537))
        bench.idle_until(1539)
        self.assertEqual(m.counters[Counter.TIMEOUTS], 1)
        self.assertEqual([e[0].payload[:1] for e in conn.go_back], [b"b"])
        self.assertNotIn(ConnReg.TIMER, conn.loose)
        self.assertClean(bench)


if __name__ == "__main__":
    unittest.main()
