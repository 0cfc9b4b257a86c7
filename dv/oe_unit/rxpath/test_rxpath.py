import os
import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from rxpath_model import (
    APP_FIFO_SEGMENTS,
    APP_FIFO_WORDS,
    BEAT_BYTES,
    DECISION,
    EVENT_NAMES,
    EVENTS,
    FRAME_WORDS,
    HOST_FIFO_WORDS,
    HOST_USER_BAD_FCS,
    HOST_USER_CUT,
    MAX_PAYLOAD,
    SUMMARY,
    Frame,
    FrameMaker,
    Peer,
    ReceiveModel,
    RoomModel,
    annotate,
    expected_host_bytes,
    expected_host_user,
    make_config,
    oversize,
    oversize_pad,
    random_frame,
    short_segment,
    truncated,
    words_of,
)

# TIMING TARGETS
SUMMARY_LATENCY = 2  # summary valid at most this many cycles after the frame's last beat
FIRST_BEAT_LATENCY = 4  # first app beat of a segment, untrimmed, nothing queued ahead
# A trim of skip bytes drops skip // 16 whole words first, one a cycle, and a trim inside a word
# costs a cycle to load the rotation and one to join the second word
TRIM_WORD_CYCLES = 1
TRIM_ROTATE_CYCLES = 2
# Words the output side may hold outside the FIFO while its stream is stalled
OUTPUT_SLACK = 2


def test_rng(name):
    return random.Random(f"{cocotb.RANDOM_SEED}-{name}")


def connections_from_env():
    return int(os.environ.get("PRG_CONNECTIONS", "8"))


def always(_cycle):
    return True


class Checker:
    def __init__(self, log, limit=6):
        self.log = log
        self.limit = limit
        self.errors = []

    def expect(self, condition, message):
        if condition:
            return
        self.errors.append(message)
        self.log.error(message)
        if len(self.errors) >= self.limit:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    def finish(self):
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


class RxBench:
    """Drives the MAC receive input and the decisions, and checks summaries, app packets and host frames."""

    def __init__(self, dut, rng, connections):
        self.dut = dut
        self.rng = rng
        self.config = make_config(rng, connections)
        self.maker = FrameMaker(rng, self.config)
        self.peers = [Peer(conn, rng.choice([rng.getrandbits(32), 0xFFFFFF00 + rng.randrange(256)]))
                      for conn in self.config.connections]
        self.checker = Checker(dut._log)
        self.cycle = 0
        self.in_reset = False
        self.app_ready = always
        self.host_ready = always
        self.decision_delay = lambda: 0
        self.hold_decisions = False
        self.check_first_beat = True
        self.app_room = RoomModel(APP_FIFO_WORDS, APP_FIFO_SEGMENTS, slack=0)
        self.host_room = RoomModel(HOST_FIFO_WORDS, slack=OUTPUT_SLACK)
        # Room outcome per FIFO: "ready" expects room (the stream drains faster than frames arrive),
        # "model" counts words with the stream stalled, "follow" takes the design's outcome
        self.app_room_mode = "ready"
        self.host_room_mode = "ready"
        self.stats = Counter()
        self.latency = Counter()
        self.reset_model()

    def reset_model(self):
        self.receive = ReceiveModel({peer.conn.index: peer.next for peer in self.peers}, self.rng)
        self.mac = deque()
        self.pending_summaries = deque()
        self.pending_host = deque()
        self.decisions = deque()
        self.expected_app = deque()
        self.expected_host = deque()
        self.app_beats = []
        self.host_beats = []
        self.early_host = deque()
        self.app_first_cycle = None
        self.events = Counter()
        self.expected_events = Counter()
        self.output_free = 0  # cycle from which the output has worked off every earlier stored segment
        self.app_room.clear()
        self.host_room.clear()

    # STIMULUS
    def queue_frame(self, frame, gap=0.0, gap_run=3):
        annotate(self.config, frame)
        data = frame.data
        beats = [data[offset:offset + BEAT_BYTES] for offset in range(0, len(data), BEAT_BYTES)]
        for index, chunk in enumerate(beats):
            while gap and self.rng.random() < gap:
                for _ in range(self.rng.randint(1, gap_run)):
                    self.mac.append(None)
            last = index == len(beats) - 1
            self.mac.append((frame, index, chunk, last))
        self.stats[frame.kind] += 1

    def queue_idle(self, cycles):
        self.mac.extend([None] * cycles)

    def frame_started(self, frame):
        self.expected_events["frame"] += 1
        if frame.bad_fcs:
            self.expected_events["bad_fcs"] += 1
        if oversize(frame.data):
            self.expected_events["oversize"] += 1
            self.stats["oversize frames"] += 1
        if frame.app_conn is not None:
            self.pending_summaries.append(frame)
            self.expected_events["app_segment"] += 1
            # A segment with the FCS mark counts as a bad FCS only
            if not frame.summary["checksum_ok"] and not frame.bad_fcs:
                self.expected_events["bad_checksum"] += 1
            if truncated(frame.data):
                self.expected_events["truncated"] += 1
            if short_segment(frame):
                # Room is taken as there, so the bench sends three-beat segments with the app side ready
                assert self.app_room_mode == "ready", "three-beat segment with the app room not predicted"
                frame.stored, frame.room = False, None
            elif frame.summary["payload_length"]:
                words = words_of(frame.summary["payload_length"])
                frame.stored, frame.room = self.room_outcome(self.app_room_mode, self.app_room, words)
            else:
                frame.stored, frame.room = False, None
        else:
            words = words_of(len(expected_host_bytes(frame.data)))
            frame.stored, frame.room = self.room_outcome(self.host_room_mode, self.host_room, words)
            self.pending_host.append(frame)

    @staticmethod
    def room_outcome(mode, room, words):
        if mode == "ready":
            return True, None
        if mode == "model":
            outcome = room.outcome()
            return outcome, room.take(words, outcome)
        return None, None

    # CYCLE LOOP
    def drive(self):
        dut = self.dut
        dut.i_rst_n.value = 0 if self.in_reset else 1
        item = self.mac.popleft() if self.mac and not self.in_reset else None
        if item is None:
            dut.i_mac_rx_tvalid.value = 0
            dut.i_mac_rx_tlast.value = 0
            dut.i_mac_rx_tuser.value = 0
        else:
            frame, index, chunk, last = item
            if index == 0:
                self.frame_started(frame)
            dut.i_mac_rx_tvalid.value = 1
            dut.i_mac_rx_tdata.value = int.from_bytes(chunk, "little")
            dut.i_mac_rx_tkeep.value = (1 << len(chunk)) - 1
            dut.i_mac_rx_tlast.value = int(last)
            dut.i_mac_rx_tuser.value = int(last and frame.bad_fcs)
            if last:
                frame.last_cycle = self.cycle

        ready_decision = (not self.hold_decisions and not self.in_reset and self.decisions
                          and self.decisions[0][0] <= self.cycle)
        if ready_decision:
            _, decision = self.decisions.popleft()
            dut.i_decision_valid.value = 1
            dut.i_decision.value = DECISION.pack(decision)
        else:
            dut.i_decision_valid.value = 0
        self.app_tready = int(self.app_ready(self.cycle))
        self.host_tready = int(self.host_ready(self.cycle))
        dut.i_app_tready.value = self.app_tready
        dut.i_host_rx_tready.value = self.host_tready

    def sample(self):
        dut = self.dut
        if self.in_reset:
            self.checker.expect(not int(dut.o_app_tvalid.value) and not int(dut.o_host_rx_tvalid.value),
                                f"cycle {self.cycle}: a valid output in reset")
            return
        events = EVENTS.unpack(int(dut.o_events.value))
        for name in EVENT_NAMES:
            self.events[name] += events[name]
        if events["host_frame"] or events["drop_host_room"]:
            self.host_outcome(bool(events["host_frame"]))
        if int(dut.o_summary_valid.value):
            self.summary(SUMMARY.unpack(int(dut.o_summary.value)))
        if int(dut.o_app_tvalid.value) and self.app_tready:
            self.app_beat()
        if int(dut.o_host_rx_tvalid.value) and self.host_tready:
            self.host_beat()

    async def step(self):
        await FallingEdge(self.dut.i_clk)
        self.cycle += 1
        self.drive()
        await ReadOnly()
        self.sample()

    async def start(self):
        dut = self.dut
        dut.i_local_mac.value = self.config.local_mac
        dut.i_local_ip.value = self.config.local_ip
        dut.i_conn_setup.value = self.config.setup_vector()
        dut.i_conn_open.value = self.config.open_vector()
        dut.i_mac_rx_tdata.value = 0
        dut.i_mac_rx_tkeep.value = 0
        dut.i_decision.value = 0
        self.in_reset = True
        self.drive()
        Clock(dut.i_clk, 10, unit="ns").start(start_high=False)
        for _ in range(3):
            await self.step()
        # The next step drives the first beat in the first cycle after reset
        self.in_reset = False

    async def reset(self, cycles):
        """Reset in mid-traffic: everything in flight is lost, the rest of a cut frame arrives as a new frame."""
        items = [item for item in self.mac if item is not None]
        remainder = None
        if items and items[0][1] != 0:
            cut = items[0][0]
            remainder = Frame(data=b"".join(item[2] for item in items if item[0] is cut), bad_fcs=cut.bad_fcs,
                              kind="cut")
            items = [item for item in items if item[0] is not cut]
        self.in_reset = True
        self.stats["resets"] += 1
        for _ in range(cycles):
            await self.step()
        self.reset_model()
        if remainder is not None:
            self.queue_frame(remainder)
        self.mac.extend(items)
        self.in_reset = False

    async def run(self, limit=200000):
        """Runs until every queued frame is through and every expected output has arrived."""
        for _ in range(limit):
            await self.step()
            busy = (self.mac or self.pending_summaries or self.pending_host or self.decisions
                    or self.expected_app or self.expected_host or self.app_beats or self.host_beats
                    or self.early_host)
            if not busy and not self.hold_decisions:
                for _ in range(8):
                    await self.step()
                return
            if not busy and self.hold_decisions:
                return
        raise AssertionError(f"watchdog: outputs still pending after {limit} cycles: "
                             f"{len(self.pending_summaries)} summaries, {len(self.expected_app)} app packets, "
                             f"{len(self.expected_host)} host frames, {len(self.decisions)} decisions")

    async def run_until_frames_done(self, limit=200000):
        for _ in range(limit):
            await self.step()
            if not self.mac and not self.pending_summaries and not self.pending_host:
                return
        raise AssertionError("watchdog: frames not through")

    # CHECKS
    def summary(self, seen):
        if not self.pending_summaries:
            self.checker.expect(False, f"cycle {self.cycle}: summary with no segment expected: {seen}")
            return
        frame = self.pending_summaries.popleft()
        expected = frame.summary
        tag = f"cycle {self.cycle}: frame {frame.serial} ({frame.kind})"
        latency = self.cycle - frame.last_cycle
        self.latency[f"summary {latency}"] += 1
        self.checker.expect(latency <= SUMMARY_LATENCY, f"{tag}: summary {latency} cycles after the last beat")
        for name, value in expected.items():
            if value is None:
                continue
            self.checker.expect(seen[name] == value, f"{tag}: summary {name} is {seen[name]:#x}, "
                                f"expected {value:#x}")
        self.checker.expect(seen["stale"] == 0, f"{tag}: summary marked stale with no close")
        if frame.stored is not None:
            self.checker.expect(seen["stored"] == int(frame.stored),
                                f"{tag}: stored is {seen['stored']}, expected {int(frame.stored)}")
        elif expected["payload_length"] == 0:
            self.checker.expect(seen["stored"] == 0, f"{tag}: a segment without payload stored")
        if expected["payload_length"] and not seen["stored"] and not short_segment(frame):
            self.expected_events["drop_app_room"] += 1
        frame.stored = bool(seen["stored"])
        self.app_room.resolve(frame.room, frame.stored)
        if not frame.stored:
            return
        words = words_of(expected["payload_length"])
        summary = dict(expected, stored=1)
        decision = self.receive.decide(summary)
        frame.decision = decision
        self.decisions.append((self.cycle + 1 + self.decision_delay(), decision))
        # Nothing is queued ahead when the output has worked off every earlier segment by the decision
        decided = frame.last_cycle + SUMMARY_LATENCY + 1
        idle = self.output_free <= decided
        self.output_free = max(self.output_free, decided) + words + 3
        if decision["deliver"]:
            payload = frame.payload[decision["skip"]:decision["skip"] + decision["bytes"]]
            self.expected_app.append((frame, decision, payload, idle and self.check_first_beat))

    def host_outcome(self, stored):
        if not self.pending_host:
            self.checker.expect(False, f"cycle {self.cycle}: host outcome with no host frame expected")
            return
        frame = self.pending_host.popleft()
        tag = f"cycle {self.cycle}: frame {frame.serial} ({frame.kind})"
        if frame.stored is not None:
            self.checker.expect(stored == frame.stored, f"{tag}: host stored is {stored}, expected {frame.stored}")
        self.host_room.resolve(frame.room, stored)
        if stored:
            self.expected_events["host_frame"] += 1
            if self.early_host:
                self.compare_host(frame, self.early_host.popleft())
            else:
                self.expected_host.append(frame)
        else:
            self.expected_events["drop_host_room"] += 1

    def app_beat(self):
        dut = self.dut
        data = int(dut.o_app_tdata.value).to_bytes(BEAT_BYTES, "little")
        keep = int(dut.o_app_tkeep.value)
        last = int(dut.o_app_tlast.value)
        user = int(dut.o_app_tuser.value)
        if not self.app_beats:
            self.app_first_cycle = self.cycle
        self.app_beats.append((data, keep, last, user, self.cycle))
        if last:
            self.app_packet()

    def app_packet(self):
        beats, self.app_beats = self.app_beats, []
        if not self.expected_app:
            self.checker.expect(False, f"cycle {self.cycle}: app packet with none expected")
            return
        frame, decision, payload, check_latency = self.expected_app.popleft()
        tag = f"cycle {self.cycle}: app packet of frame {frame.serial} ({frame.kind})"
        seen = b""
        for index, (data, keep, last, user, _) in enumerate(beats):
            count = bin(keep).count("1")
            self.checker.expect(keep == (1 << count) - 1 and count > 0, f"{tag}: tkeep {keep:#06x} not contiguous")
            if index < len(beats) - 1:
                self.checker.expect(keep == 0xFFFF, f"{tag}: tkeep {keep:#06x} inside the packet")
            self.checker.expect(user == decision["conn"], f"{tag}: tuser {user}, expected {decision['conn']}")
            seen += data[:count]
        self.checker.expect(seen == payload, f"{tag}: {len(seen)} bytes, expected {len(payload)} "
                            f"(skip {decision['skip']}, first difference at "
                            f"{next((i for i, (a, b) in enumerate(zip(seen, payload)) if a != b), None)})")
        first_cycle = beats[0][4]
        latency = first_cycle - frame.last_cycle
        self.latency[f"first beat {latency}"] += 1
        if check_latency and self.app_ready is always:
            self.stats["first beats timed"] += 1
            skip = decision["skip"]
            bound = FIRST_BEAT_LATENCY
            if skip % BEAT_BYTES:
                bound += (skip // BEAT_BYTES) * TRIM_WORD_CYCLES + TRIM_ROTATE_CYCLES
            else:
                bound += (skip // BEAT_BYTES) * TRIM_WORD_CYCLES
            self.checker.expect(latency <= bound, f"{tag}: first beat {latency} cycles after the last beat, "
                                f"bound {bound} (skip {skip})")
            cycles = [beat[4] for beat in beats]
            self.checker.expect(cycles == list(range(cycles[0], cycles[0] + len(cycles))),
                                f"{tag}: gap inside the packet with the app stream ready")
        self.stats["app packets"] += 1
        if decision["skip"]:
            self.stats["trimmed packets"] += 1

    def host_beat(self):
        dut = self.dut
        data = int(dut.o_host_rx_tdata.value).to_bytes(BEAT_BYTES, "little")
        keep = int(dut.o_host_rx_tkeep.value)
        last = int(dut.o_host_rx_tlast.value)
        user = int(dut.o_host_rx_tuser.value)
        self.host_beats.append((data, keep, last, user))
        if last:
            beats, self.host_beats = self.host_beats, []
            if self.expected_host:
                self.compare_host(self.expected_host.popleft(), beats)
            elif self.pending_host:
                # A frame cut after its 95th beat can leave before its own last beat arrives
                self.early_host.append(beats)
            else:
                self.checker.expect(False, f"cycle {self.cycle}: host frame with none expected")

    def compare_host(self, frame, beats):
        expected = expected_host_bytes(frame.data)
        expected_user = expected_host_user(frame)
        seen = b""
        for index, (chunk, beat_keep, last, user) in enumerate(beats):
            count = bin(beat_keep).count("1")
            want = min(BEAT_BYTES, len(expected) - BEAT_BYTES * index)
            self.checker.expect(beat_keep == (1 << max(want, 0)) - 1,
                                f"cycle {self.cycle}: host frame {frame.serial} beat {index} tkeep "
                                f"{beat_keep:#06x}, expected {want} bytes")
            want_user = expected_user if last else 0
            self.checker.expect(user == want_user, f"cycle {self.cycle}: host frame {frame.serial} ({frame.kind}) "
                                f"beat {index} of {len(beats)} tuser {user:#x}, expected {want_user:#x}")
            seen += chunk[:count]
        self.checker.expect(seen == expected, f"cycle {self.cycle}: host frame {frame.serial} ({frame.kind}) "
                            f"{len(seen)} bytes differ from the {len(expected)} expected")
        self.stats["host frames"] += 1
        if expected_user & HOST_USER_BAD_FCS:
            self.stats["host frames with the FCS mark"] += 1
        if expected_user & HOST_USER_CUT:
            self.stats["host frames cut"] += 1
            if frame.bad_fcs:
                self.stats["host frames cut with the FCS mark"] += 1

    def finish(self):
        self.checker.expect(not self.pending_summaries, f"{len(self.pending_summaries)} summaries missing")
        self.checker.expect(not self.expected_app, f"{len(self.expected_app)} app packets missing")
        self.checker.expect(not self.expected_host, f"{len(self.expected_host)} host frames missing")
        self.checker.expect(not self.early_host, f"{len(self.early_host)} host frames left unmatched")
        for name in EVENT_NAMES:
            self.checker.expect(self.events[name] == self.expected_events[name],
                                f"event {name}: {self.events[name]} pulses, expected {self.expected_events[name]}")
        self.dut._log.info(f"frames {dict(sorted(self.stats.items()))}")
        self.dut._log.info(f"latencies {dict(sorted(self.latency.items()))}")
        self.dut._log.info(f"events {dict(self.events)}")
        self.checker.finish()


def random_traffic(bench, frames, weights=None, gap=0.0):
    for _ in range(frames):
        frame = random_frame(bench.rng, bench.maker, bench.peers, bench.config, weights)
        bench.queue_frame(frame, gap=gap)


def app_only():
    return {name: 0 for name in ("truncated", "wrong_port", "wrong_ip", "closed", "other_mac", "other_dst_ip",
                                 "ip_options", "fragment", "tcp_options", "udp", "arp", "icmp", "ipv6",
                                 "short", "oversize", "oversize_segment")}


# TESTS
@cocotb.test()
async def mixed_traffic(dut):
    """Every frame kind, 60 to 1,514 bytes and runts, back to back, both streams ready: nothing dropped."""
    bench = RxBench(dut, test_rng("mixed_traffic"), connections_from_env())
    await bench.start()
    random_traffic(bench, 700)
    await bench.run()
    bench.checker.expect(bench.events["drop_app_room"] == 0 and bench.events["drop_host_room"] == 0,
                         "a frame was dropped for room with both streams ready")
    bench.finish()


@cocotb.test()
async def latency(dut):
    """Single segments of every length on an idle path: summary by L+2, first beat by L+4."""
    bench = RxBench(dut, test_rng("latency"), connections_from_env())
    await bench.start()
    rng = bench.rng
    lengths = [0, 1, 5, 10, 11, 16, 17, 26, 27, 42, 43, 64, 256, 1000, MAX_PAYLOAD]
    lengths += [rng.randint(1, MAX_PAYLOAD) for _ in range(30)]
    for length in lengths:
        peer = rng.choice([peer for peer in bench.peers if peer.conn.open])
        frame = bench.maker.segment(peer.conn, peer.next, peer.payload(peer.next, length), flags="PA")
        peer.next = (peer.next + length) & 0xFFFFFFFF
        bench.queue_frame(frame)
        bench.queue_idle(words_of(length) + 12)
    await bench.run()
    worst = max(int(key.split()[-1]) for key in bench.latency if key.startswith("first beat"))
    bench.checker.expect(worst <= FIRST_BEAT_LATENCY, f"worst first-beat latency {worst}")
    bench.finish()


@cocotb.test()
async def trims_and_ranges(dut):
    """Retransmitted overlaps trimmed at every byte offset, old and out-of-order segments, shortened ranges."""
    bench = RxBench(dut, test_rng("trims_and_ranges"), connections_from_env())
    bench.receive.tail_cut = 0.15
    await bench.start()
    rng = bench.rng
    open_peers = [peer for peer in bench.peers if peer.conn.open]
    for back in list(range(1, 40)) + [rng.randint(40, 700) for _ in range(60)]:
        peer = rng.choice(open_peers)
        length = rng.randint(back + 1, min(MAX_PAYLOAD, back + rng.choice([16, 100, 700])))
        seq = (peer.next - back) & 0xFFFFFFFF
        bench.queue_frame(bench.maker.segment(peer.conn, seq, peer.payload(seq, length), flags="PA"))
        peer.next = (seq + length) & 0xFFFFFFFF
        if rng.random() < 0.3:
            random_traffic(bench, rng.randint(1, 3), weights=dict(app=20, overlap=10, old=5, future=5))
    await bench.run()
    # At least half of the directed overlaps must reach the output trimmed
    bench.checker.expect(bench.stats["trimmed packets"] >= 50, f"only {bench.stats['trimmed packets']} trims")
    bench.finish()


@cocotb.test()
async def gaps_and_stalls(dut):
    """Gaps inside frames, random app and host backpressure, late decisions; drops only for room."""
    bench = RxBench(dut, test_rng("gaps_and_stalls"), connections_from_env())
    rng = bench.rng
    bench.app_ready = lambda cycle: rng.random() < 0.7
    bench.host_ready = lambda cycle: rng.random() < 0.5
    bench.decision_delay = lambda: rng.choice([0, 0, 0, 1, 2, 7, 20])
    # Room is not predicted under random stalls: the bench follows the summary and the events
    bench.app_room_mode = "follow"
    bench.host_room_mode = "follow"
    await bench.start()
    random_traffic(bench, 500, gap=0.15)
    await bench.run()
    bench.finish()


@cocotb.test()
async def app_fifo_full(dut):
    """App stream stalled and decisions held: the FIFO fills by words, then by segments, then drains."""
    bench = RxBench(dut, test_rng("app_fifo_full"), connections_from_env())
    rng = bench.rng
    bench.app_room_mode = "model"
    bench.check_first_beat = False
    await bench.start()
    open_peers = [peer for peer in bench.peers if peer.conn.open]

    def segment(length):
        peer = rng.choice(open_peers)
        frame = bench.maker.segment(peer.conn, peer.next, peer.payload(peer.next, length), flags="PA")
        peer.next = (peer.next + length) & 0xFFFFFFFF
        return frame

    # The first phase fills the words to exactly the room limit (161 words held, 95 free) and one past it
    limit = APP_FIFO_WORDS - FRAME_WORDS
    exact = [MAX_PAYLOAD, (limit - words_of(MAX_PAYLOAD) - 1) * BEAT_BYTES, 16, 1, 700]
    for phase_lengths in (exact,
                          [rng.randint(200, MAX_PAYLOAD) for _ in range(8)],
                          [rng.randint(1, 16) for _ in range(40)] + [0, 0, 100]):
        bench.hold_decisions = True
        bench.app_ready = lambda cycle: False
        for length in phase_lengths:
            bench.queue_frame(segment(length))
        await bench.run_until_frames_done()
        dropped = bench.events["drop_app_room"]
        bench.checker.expect(dropped > 0, "no segment was dropped for room with the FIFO full")
        # Release: every stored segment is delivered
        bench.hold_decisions = False
        bench.app_ready = always
        await bench.run()
        bench.app_room.clear()
    bench.finish()


@cocotb.test()
async def host_fifo_full(dut):
    """Host stream stalled for long stretches while app traffic runs at full rate: no app drop."""
    bench = RxBench(dut, test_rng("host_fifo_full"), connections_from_env())
    rng = bench.rng
    bench.host_room_mode = "model"
    await bench.start()
    for _ in range(3):
        bench.host_ready = lambda cycle: False
        weights = dict(arp=6, icmp=3, ipv6=3, udp=3, wrong_port=2, oversize=1)
        random_traffic(bench, 250, weights=weights)
        await bench.run_until_frames_done()
        bench.checker.expect(bench.events["drop_host_room"] > 0, "no host frame was dropped with the stream stalled")
        bench.checker.expect(bench.events["drop_app_room"] == 0, "an app segment was dropped")
        bench.host_ready = always
        await bench.run()
        bench.host_room.clear()
    bench.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Resets in mid-frame and mid-output; a frame starts in the first cycle after each reset."""
    bench = RxBench(dut, test_rng("reset_mid_traffic"), connections_from_env())
    rng = bench.rng
    bench.app_ready = lambda cycle: rng.random() < 0.8
    bench.host_ready = lambda cycle: rng.random() < 0.8
    bench.app_room_mode = "follow"
    bench.host_room_mode = "follow"
    await bench.start()
    for round_index in range(6):
        random_traffic(bench, 40)
        for _ in range(rng.randint(50, 900)):
            await bench.step()
        await bench.reset(rng.randint(1, 4))
        # Every other round drops the frames queued behind the cut one, so new frames follow at once
        if round_index % 2:
            bench.mac.clear()
            random_traffic(bench, 10)
    await bench.run()
    bench.finish()


@cocotb.test()
async def receive_errors(dut):
    """Truncated and oversize segments are discarded and counted, oversize host frames cut after 95 beats."""
    bench = RxBench(dut, test_rng("receive_errors"), connections_from_env())
    await bench.start()
    rng = bench.rng
    maker = bench.maker
    open_peers = [peer for peer in bench.peers if peer.conn.open]
    limit = FRAME_WORDS * BEAT_BYTES
    directed = Counter()

    def good_segment(length, advance=True):
        peer = rng.choice(open_peers)
        frame = maker.segment(peer.conn, peer.next, peer.payload(peer.next, length), flags="PA", kind="app")
        if advance:
            peer.next = (peer.next + length) & 0xFFFFFFFF
        return frame

    def queue(frame, bad_fcs=False):
        frame.bad_fcs = bad_fcs
        bench.queue_frame(frame)
        if frame.app_conn is not None and truncated(frame.data):
            directed["truncated"] += 1
        if oversize(frame.data):
            directed["oversize"] += 1
        # A good segment right behind each error shows the next frame is parsed from its first beat
        bench.queue_frame(good_segment(rng.randint(0, 300)))

    # Truncated segments: cut inside the header beats, at the payload start, one byte short and between
    for length in [0, 1, 10, 11, 26, 100, 600, MAX_PAYLOAD]:
        total = 54 + length
        cuts = {3 * BEAT_BYTES + 1, 50, 53, 54, total - 1, rng.randint(3 * BEAT_BYTES + 1, total - 1)}
        for keep in sorted(cut for cut in cuts if 3 * BEAT_BYTES < cut < total):
            frame = maker.truncate(good_segment(length, advance=False), keep)
            frame.kind = "truncated"
            queue(frame, bad_fcs=rng.random() < 0.2)
    # A segment cut to three beats is still one when the data offset byte is in its last beat, and a
    # frame of two beats goes to the host stream
    for keep in (2 * BEAT_BYTES, 2 * BEAT_BYTES + 1, 46, 47, 48):
        for length in (0, 200):
            frame = maker.truncate(good_segment(length, advance=False), keep)
            frame.kind = "short"
            queue(frame, bad_fcs=rng.random() < 0.2)

    # Oversize segments, good in every other respect: from one byte past 95 beats to well beyond
    for length in [0, 1, 16, 700, MAX_PAYLOAD]:
        for beats in (FRAME_WORDS + 1, FRAME_WORDS + 2, FRAME_WORDS + 9):
            frame = good_segment(length, advance=False)
            frame.data += bytes(rng.getrandbits(8) for _ in range(oversize_pad(rng, len(frame.data), beats)))
            frame.kind = "oversize_segment"
            queue(frame, bad_fcs=rng.random() < 0.2)
    # Exactly 95 beats is not oversize: the padded segment is delivered
    for length in [0, 5, MAX_PAYLOAD]:
        frame = good_segment(length)
        frame.data += bytes(rng.getrandbits(8) for _ in range(limit - len(frame.data)))
        frame.kind = "padded_to_limit"
        queue(frame)

    # Host frames of 95 beats pass whole, longer ones are cut
    for size in (limit - 1, limit, limit + 1, limit + 16, limit + 17, limit + 200):
        frame = maker.ipv6_like(size - 14)
        frame.kind = "host_size"
        queue(frame, bad_fcs=rng.random() < 0.2)
    closed = [peer for peer in bench.peers if not peer.conn.open]
    for _ in range(3):
        peer = rng.choice(closed or open_peers)
        frame = maker.segment(peer.conn, peer.next, peer.payload(peer.next, 700), flags="PA", kind="host_oversize",
                              sport=None if closed else peer.conn.remote_port ^ 0x4000)
        frame.data += bytes(rng.getrandbits(8) for _ in range(oversize_pad(rng, len(frame.data))))
        queue(frame)

    # The same errors again inside random traffic, with gaps inside frames
    weights = dict(truncated=6, oversize=4, oversize_segment=6)
    random_traffic(bench, 150, weights=weights, gap=0.1)
    await bench.run()
    for name in ("truncated", "oversize"):
        bench.checker.expect(bench.events[name] >= directed[name] > 0,
                             f"{bench.events[name]} {name} events for {directed[name]} directed frames")
    bench.finish()


@cocotb.test()
async def host_marks(dut):
    """Host frames with and without the FCS mark, cut after 95 beats or exactly 95 beats long, back to back,
    between marked segments and under stalls: tuser carries the marks on the last beat and is zero elsewhere."""
    bench = RxBench(dut, test_rng("host_marks"), connections_from_env())
    await bench.start()
    rng = bench.rng
    maker = bench.maker
    open_peers = [peer for peer in bench.peers if peer.conn.open]
    limit = FRAME_WORDS * BEAT_BYTES

    def host_frame(size, bad_fcs):
        frame = maker.ipv6_like(size - 14)
        frame.bad_fcs = bad_fcs
        frame.kind = "host_marks"
        return frame

    def runt(size, bad_fcs):
        maker.serial += 1
        return Frame(data=bytes(rng.getrandbits(8) for _ in range(size)), bad_fcs=bad_fcs, kind="runt",
                     serial=maker.serial)

    def segment(bad_fcs):
        peer = rng.choice(open_peers)
        length = rng.randint(0, 400)
        frame = maker.segment(peer.conn, peer.next, peer.payload(peer.next, length), flags="PA",
                              bad_fcs=bad_fcs)
        if not bad_fcs:
            peer.next = (peer.next + length) & 0xFFFFFFFF
        return frame

    sizes = [60, 64, 65, 100, 512, limit - 16, limit - 1, limit, limit + 1, limit + 16, limit + 17, limit + 300]

    # Back to back with the host stream ready, every size with and without the mark, marks alternating
    frames = [host_frame(size, bad_fcs) for size in sizes for bad_fcs in (False, True)]
    frames += [runt(size, bad_fcs) for size in (1, 15, 16, 17, 32) for bad_fcs in (False, True)]
    rng.shuffle(frames)
    frames += [host_frame(rng.choice(sizes), index % 2 == 1) for index in range(12)]
    for frame in frames:
        bench.queue_frame(frame)
    await bench.run()

    # Host frames between segments that carry the FCS mark, whose marks must not reach the host stream
    for _ in range(40):
        bench.queue_frame(segment(bad_fcs=rng.random() < 0.6))
        bench.queue_frame(host_frame(rng.choice(sizes), rng.random() < 0.3))
    await bench.run()

    # Gaps inside frames and a stalling host stream; the held beat's tuser must not change
    bench.host_ready = lambda cycle: rng.random() < 0.4
    bench.host_room_mode = "follow"
    for _ in range(40):
        bench.queue_frame(host_frame(rng.choice(sizes), rng.random() < 0.5), gap=0.2)
    await bench.run()

    for name, least in (("host frames with the FCS mark", 20), ("host frames cut", 10),
                        ("host frames cut with the FCS mark", 3)):
        bench.checker.expect(bench.stats[name] >= least, f"{bench.stats[name]} {name}, expected at least {least}")
    bench.finish()
