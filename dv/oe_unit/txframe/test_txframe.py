import os
import random
import sys
from collections import Counter, deque
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from txframe_model import (
    BEAT_BYTES,
    CONN_SETUP,
    EVENT_OF_KIND,
    EVENTS,
    FRAME_ACK,
    FRAME_DONE,
    FRAME_HOST,
    FRAME_MESSAGE,
    FRAME_PROBE,
    FRAME_RETRANSMIT,
    GRANT,
    HOST_FRAME_BEATS,
    KIND_NAMES,
    MSG_END,
    TXBUF_READ_LATENCY,
    VERDICT_CANCEL,
    VERDICT_FREE,
    VERDICT_PASS,
    VERDICT_WAITING,
    VERDICTS,
    Config,
    Frame,
    Setup,
    checksums_valid,
    message_words,
)

# Verdict plans of a speculative frame, named by what the verdict table holds when the last beat
# is first valid (cycle T) and after it
PLANS = {
    "pass_early": VERDICT_PASS,      # pass from the grant on
    "pass_at_deadline": None,        # waiting, pass from cycle T
    "pass_late": None,               # waiting at T, pass from T + 1
    "cancel_early": VERDICT_CANCEL,  # cancel from the grant on
    "cancel_at_deadline": None,      # waiting, cancel from cycle T
    "waiting": VERDICT_WAITING,      # no verdict during the frame
    "free": VERDICT_FREE,            # entry not allocated
    "stall_after_pass": None,        # pass at T, MAC stalls, then cancel
    "stall_after_waiting": None,     # waiting at T, MAC stalls, then pass
}
EXPECT_GOOD = {"pass_early", "pass_at_deadline", "stall_after_pass"}

# When the bench closes a frame's connection: while its grant is held, in the cycle the grant is
# accepted, between its first beat and its last, in the cycle its last beat is first valid, and in
# the cycle after that (with the MAC stalling the last beat)
KILL_PLANS = ["hold", "accept", "mid", "first_offer", "after_offer"]


def config_from_env():
    return {
        name: int(os.environ.get(f"PRG_{name}", default))
        for name, default in (("CONNECTIONS", 8), ("SEND_BUFFER", 4096))
    }


def test_rng(name):
    return random.Random(f"{cocotb.RANDOM_SEED}-{name}")


def bytes_of(value):
    return int(value).to_bytes(BEAT_BYTES, "little")


def keep_count(keep):
    """Bytes marked by a tkeep whose ones are contiguous from byte 0, or -1."""
    count = bin(keep).count("1")
    return count if keep == (1 << count) - 1 else -1


class TxframeBench:
    """Grant source, send buffer, verdict table, host writer and MAC sink around the frame builder,
    checking every beat, frame and report against the frame model."""

    max_cycles = 400000

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        params = config_from_env()
        self.connections = params["CONNECTIONS"]
        self.region = params["SEND_BUFFER"] // BEAT_BYTES
        assert len(dut.i_grant) == GRANT.width, "grant_t layout differs from the bench"
        assert len(dut.o_frame_done) == FRAME_DONE.width, "frame_done_t layout differs from the bench"
        assert len(dut.i_conn_setup) == CONN_SETUP.width * self.connections
        assert len(dut.i_end) == MSG_END.width
        self.config = Config(rng.getrandbits(48), rng.getrandbits(32), rng.randint(1, 255), rng.getrandbits(8))
        self.setups = [
            Setup(rng.getrandbits(48), rng.getrandbits(32), rng.getrandbits(16), rng.getrandbits(16),
                  rng.getrandbits(16))
            for _ in range(self.connections)
        ]
        self.stats = Counter()
        self.lengths = set()
        self.errors = []
        self.trace = deque(maxlen=12)
        self.cycle = 0
        self.serial = 0
        self.source = None
        self.tready_probability = 1.0
        self.long_stall = 0.0
        self.grant_probability = 1.0
        self.end_noise = 0.3
        self.verdict_noise = 0.2
        self.host_gap = 0.0
        self.close_noise = 0.0
        self.close_log = {}
        self.in_reset = False
        self.valid_log = {}
        self.next_offset = [rng.randrange(self.region) for _ in range(self.connections)]
        self.buffer = {}
        self.host_frames = deque()   # frames for the host writer, as lists of (data, keep)
        self.source_done = True
        self.first_after_reset = False
        self.reset_state()

    # STATE
    def reset_state(self):
        rng = self.rng
        self.queue = deque()
        self.presented = None
        self.in_flight = deque()
        self.out_frame = None
        self.out_beats = []
        self.done_due = None
        self.expected_reads = deque()
        self.read_data = {}
        self.end_schedule = {}
        self.incomplete_conns = set()
        self.verdict = [rng.randrange(4) for _ in range(VERDICTS)]
        self.reserved = set()
        self.verdict_actions = {}
        self.forced_stall_until = -1
        self.close_actions = {}
        self.prev = None
        self.load_log = {}
        self.last_offer = None        # (cycle of the last beat's first offer, transferred then)
        self.writing = None           # host frame being written: [beats, index]
        self.host_committed = deque()  # (commit cycle, beats)
        self.host_commits = 0
        self.host_takes = 0
        self.host_granted = 0
        self.discard_due = set()      # cycles of the discard event of a host frame over the buffer

    def drive_idle(self):
        dut = self.dut
        dut.i_grant_valid.value = 0
        dut.i_grant.value = 0
        dut.i_end_valid.value = 0
        dut.i_end.value = 0
        dut.i_verdict_state.value = self.verdict_word()
        dut.i_read_data.value = 0
        dut.i_host_tx_tvalid.value = 0
        dut.i_host_tx_tdata.value = 0
        dut.i_host_tx_tkeep.value = 0
        dut.i_host_tx_tlast.value = 0
        dut.i_mac_tx_tready.value = 0
        dut.i_close.value = 0

    def drive_static(self):
        dut = self.dut
        dut.i_local_mac.value = self.config.local_mac
        dut.i_local_ip.value = self.config.local_ip
        dut.i_ip_ttl.value = self.config.ttl
        dut.i_ip_tos.value = self.config.tos
        word = 0
        for conn, setup in enumerate(self.setups):
            word |= setup.word() << (CONN_SETUP.width * conn)
        dut.i_conn_setup.value = word

    def verdict_word(self):
        word = 0
        for index, state in enumerate(self.verdict):
            word |= state << (2 * index)
        return word

    # CLOCK AND RESET
    async def start(self):
        self.dut.i_rst_n.value = 0
        self.drive_static()
        self.drive_idle()
        Clock(self.dut.i_clk, 10, unit="ns").start(start_high=False)
        await self.reset(4)

    async def reset(self, cycles):
        dut = self.dut
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.i_clk)
            self.cycle += 1
            dut.i_rst_n.value = 0
            # Inputs keep moving in reset, and nothing may be taken
            dut.i_grant_valid.value = self.rng.getrandbits(1)
            dut.i_host_tx_tvalid.value = self.rng.getrandbits(1)
            dut.i_mac_tx_tready.value = self.rng.getrandbits(1)
            dut.i_end_valid.value = self.rng.getrandbits(1)
            dut.i_close.value = self.rng.getrandbits(self.connections)
            await ReadOnly()
            self.expect(not dut.o_mac_tx_tvalid.value, "o_mac_tx_tvalid high in reset")
            self.expect(not dut.o_host_tx_tready.value, "o_host_tx_tready high in reset")
        self.reset_state()
        await FallingEdge(dut.i_clk)
        self.drive_idle()
        dut.i_rst_n.value = 1
        self.in_reset = False
        self.first_after_reset = True

    # FRAMES
    def new_message(self, length=None, kind=FRAME_MESSAGE, spec=None, complete=None, plan=None, drop=0.04):
        rng = self.rng
        self.serial += 1
        length = length if length is not None else rng.choice([rng.randint(1, 256), rng.randint(1, 64),
                                                               rng.choice([1, 10, 11, 16, 26, 27, 256])])
        conn = rng.randrange(self.connections)
        frame = Frame(kind=kind, conn=conn, length=length, serial=self.serial, desc=rng.getrandbits(6),
                      seq=rng.getrandbits(32), ack=rng.getrandbits(32), generation=rng.getrandbits(2),
                      vidx=rng.randrange(VERDICTS))
        frame.payload = bytes(rng.getrandbits(8) for _ in range(length))
        if kind == FRAME_RETRANSMIT:
            frame.spec, frame.complete = 0, 1
            frame.retx_noise = (rng.getrandbits(1), rng.getrandbits(1))
        else:
            frame.spec = spec if spec is not None else int(rng.random() < 0.5)
            frame.complete = complete if complete is not None else int(rng.random() < 0.5)
        if kind != FRAME_RETRANSMIT and rng.random() < drop:
            if frame.complete:
                frame.dropped = 1
            else:
                frame.end_ok = 0
        if frame.spec:
            frame.verdict_plan = plan or rng.choice(list(PLANS))
        return frame

    def place(self, frame):
        """Binds a message to its verdict index and send-buffer words when its grant is presented."""
        rng = self.rng
        if frame.spec:
            frame.vidx = rng.choice([index for index in range(VERDICTS) if index not in self.reserved])
            self.reserved.add(frame.vidx)
        # Payload words follow one another in each connection's region, wrapping at its end
        conn = frame.conn
        words = message_words(frame.length)
        if rng.random() < 0.1:
            self.next_offset[conn] = (self.next_offset[conn] + rng.randint(1, 16)) % self.region
        frame.word_offset = self.next_offset[conn]
        self.next_offset[conn] = (frame.word_offset + words) % self.region
        padded = frame.payload + bytes(rng.getrandbits(8) for _ in range(words * BEAT_BYTES - frame.length))
        for index in range(words):
            word = int.from_bytes(padded[BEAT_BYTES * index:BEAT_BYTES * (index + 1)], "little")
            self.buffer[(conn, (frame.word_offset + index) % self.region)] = word

    def new_ack(self, kind=FRAME_ACK):
        rng = self.rng
        self.serial += 1
        return self.unused_fields(Frame(kind=kind, conn=rng.randrange(self.connections), serial=self.serial,
                                        seq=rng.getrandbits(32), ack=rng.getrandbits(32),
                                        generation=rng.getrandbits(2), desc=rng.getrandbits(6),
                                        vidx=rng.randrange(VERDICTS), word_offset=rng.randrange(self.region)))

    def new_host_grant(self):
        rng = self.rng
        self.serial += 1
        frame = self.unused_fields(Frame(kind=FRAME_HOST, conn=rng.randrange(self.connections), serial=self.serial,
                                         seq=rng.getrandbits(32), ack=rng.getrandbits(32),
                                         generation=rng.getrandbits(2), desc=rng.getrandbits(6),
                                         vidx=rng.randrange(VERDICTS)))
        # A host frame is never killed, whatever the grant's killed bit says
        frame.grant_killed = int(rng.random() < 0.1)
        return frame

    def unused_fields(self, frame):
        """Random speculative, complete, dropped and sum fields, which a frame without payload ignores."""
        rng = self.rng
        frame.spec, frame.complete, frame.dropped = rng.getrandbits(1), rng.getrandbits(1), rng.getrandbits(1)
        frame.noise_sum = rng.getrandbits(16)
        return frame

    def host_frame(self, beats):
        rng = self.rng
        data = []
        for index in range(beats):
            keep = 0xFFFF if index < beats - 1 else (1 << rng.randint(1, 16)) - 1
            data.append((bytes(rng.getrandbits(8) for _ in range(BEAT_BYTES)), keep))
        return data

    def random_frame(self, weights=(60, 10, 4, 8, 18)):
        kind = self.rng.choices(["message", "ack", "probe", "retransmit", "host"], weights=weights)[0]
        if kind == "message":
            return self.new_message()
        if kind == "retransmit":
            return self.new_message(kind=FRAME_RETRANSMIT)
        if kind == "host":
            if len(self.host_frames) < 4:
                self.host_frames.append(self.host_frame(self.rng.choice([1, 2, 3, 5, self.rng.randint(1, 95)])))
            return self.new_host_grant()
        return self.new_ack(FRAME_ACK if kind == "ack" else FRAME_PROBE)

    # CYCLE LOOP
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        if self.cycle > self.max_cycles:
            raise AssertionError(f"watchdog: {self.max_cycles} cycles exceeded")
        cycle = self.cycle

        # Grant, then the connection closes of this cycle, which the first offer of a last beat may see
        grant_ready = bool(dut.o_grant_ready.value)
        self.drive_grant(cycle)
        mac_valid = bool(dut.o_mac_tx_tvalid.value)
        mac_last = bool(dut.o_mac_tx_tlast.value)
        continued = self.prev is not None and self.prev["valid"] and self.prev["last"] and not self.prev["ready"]
        offer = mac_valid and mac_last and not continued
        self.drive_close(cycle, grant_ready, mac_valid and not mac_last, offer)

        # Verdict table: planned changes, the plan of a last beat first valid now, noise elsewhere
        for index, state in self.verdict_actions.pop(cycle, []):
            self.verdict[index] = state
        if offer:
            self.first_offer(cycle)
        for index in range(VERDICTS):
            if index not in self.reserved and self.rng.random() < self.verdict_noise:
                self.verdict[index] = self.rng.randrange(4)
        dut.i_verdict_state.value = self.verdict_word()

        # MAC handshake
        if cycle <= self.forced_stall_until:
            ready = 0
        elif self.long_stall and self.rng.random() < self.long_stall:
            self.forced_stall_until = cycle + self.rng.randint(3, 24)
            ready = 0
        else:
            ready = int(self.rng.random() < self.tready_probability)
        dut.i_mac_tx_tready.value = ready

        self.drive_end(cycle)
        dut.i_read_data.value = self.read_data.pop(cycle, self.rng.getrandbits(128))
        self.drive_host(cycle)

        await ReadOnly()
        self.check_cycle(cycle, ready)

    def first_offer(self, cycle):
        frame = self.in_flight[0] if self.in_flight else None
        if frame is None:
            return
        frame.first_offer = cycle
        plan = frame.verdict_plan
        if frame.message and frame.spec:
            index = frame.vidx
            if plan in ("pass_at_deadline", "stall_after_pass"):
                self.verdict[index] = VERDICT_PASS
            elif plan == "cancel_at_deadline":
                self.verdict[index] = VERDICT_CANCEL
            elif plan == "pass_late":
                self.verdict_actions.setdefault(cycle + 1, []).append((index, VERDICT_PASS))
            if plan in ("stall_after_pass", "stall_after_waiting"):
                self.forced_stall_until = max(self.forced_stall_until, cycle + self.rng.randint(1, 5))
                after = VERDICT_PASS if plan == "stall_after_waiting" else self.rng.choice(
                    [VERDICT_CANCEL, VERDICT_WAITING, VERDICT_FREE])
                self.verdict_actions.setdefault(cycle + 1, []).append((index, after))
        if frame.kill_plan == "after_offer":
            self.close_actions.setdefault(cycle + 1, []).append(frame.conn)
        if frame.kill_plan in ("first_offer", "after_offer") and self.rng.random() < 0.7:
            self.forced_stall_until = max(self.forced_stall_until, cycle + self.rng.randint(1, 4))
        frame.killed = frame.kill_window_closed(self.close_log, cycle)
        verdict_bad = frame.message and frame.spec and self.verdict[frame.vidx] != VERDICT_PASS
        frame.mark = int(bool(frame.killed or frame.any_drop() or verdict_bad))
        frame.late = int(frame.message and frame.spec and not frame.any_drop() and not frame.killed
                         and self.verdict[frame.vidx] == VERDICT_WAITING)
        if frame.message and frame.spec and not frame.any_drop() and not frame.killed:
            self.expect(frame.mark == (plan not in EXPECT_GOOD), f"{frame}: plan and mark disagree")

    def drive_grant(self, cycle):
        dut = self.dut
        rng = self.rng
        if self.presented is None:
            while len(self.queue) < 2 and self.source is not None:
                frame = self.source()
                if frame is None:
                    break
                self.queue.append(frame)
            if self.queue and rng.random() < self.grant_probability:
                frame = self.queue[0]
                if self.can_present(frame, cycle):
                    self.queue.popleft()
                    self.present(frame, cycle)
        if self.presented is not None:
            if self.presented.kill_pending:
                self.presented.grant_killed = 1
            dut.i_grant_valid.value = 1
            dut.i_grant.value = self.presented.grant_word()
        else:
            dut.i_grant_valid.value = 0
            dut.i_grant.value = rng.getrandbits(GRANT.width)

    def can_present(self, frame, cycle):
        if frame.kind == FRAME_HOST:
            # As the scheduler sees it: o_host_pending is registered after the commit
            return bool(self.host_committed) and self.host_committed[0][0] <= cycle - 2
        if frame.message and not frame.complete:
            if frame.conn in self.incomplete_conns:
                return False
            return any(cycle + offset not in self.end_schedule for offset in range(3))
        return True

    def present(self, frame, cycle):
        rng = self.rng
        frame.presented = cycle
        if frame.message:
            self.place(frame)
        if frame.kind == FRAME_HOST:
            _, frame.host_beats = self.host_committed.popleft()
            self.host_granted += 1
        if frame.message and not frame.complete:
            offsets = [offset for offset in range(3) if cycle + offset not in self.end_schedule]
            frame.end_offset = frame.end_choice if frame.end_choice in offsets else rng.choice(offsets)
            self.end_schedule[cycle + frame.end_offset] = frame
            self.incomplete_conns.add(frame.conn)
        if frame.message and frame.spec:
            initial = PLANS[frame.verdict_plan]
            self.verdict[frame.vidx] = VERDICT_WAITING if initial is None else initial
        self.presented = frame

    def drive_close(self, cycle, grant_ready, mid_frame, offer):
        """Closes of connections, planned for a frame or as noise on any connection. A close while a grant is
        held sets its killed bit from the next cycle, as the scheduler does."""
        rng = self.rng
        closing = set(self.close_actions.pop(cycle, []))
        frame = self.presented
        if frame is not None and frame.kill_plan in ("hold", "accept") and not frame.kill_triggered:
            if (frame.kill_plan == "hold") != grant_ready and rng.random() < 0.6:
                closing.add(frame.conn)
                frame.kill_triggered = 1
        frame = self.out_frame
        if frame is not None and frame.kill_plan == "mid" and mid_frame and not frame.kill_triggered:
            if rng.random() < 0.4:
                closing.add(frame.conn)
                frame.kill_triggered = 1
        frame = self.in_flight[0] if self.in_flight else None
        if offer and frame is not None and frame.kill_plan in ("first_offer", "after_offer"):
            frame.kill_triggered = 1
            if frame.kill_plan == "first_offer":
                closing.add(frame.conn)
        if self.close_noise and rng.random() < self.close_noise:
            closing.add(rng.randrange(self.connections))
        vector = sum(1 << conn for conn in closing)
        self.close_log[cycle] = vector
        self.dut.i_close.value = vector
        held = self.presented
        if held is not None and not grant_ready and held.connection_frame and (vector >> held.conn) & 1:
            held.kill_pending = 1

    def drive_end(self, cycle):
        dut = self.dut
        rng = self.rng
        frame = self.end_schedule.pop(cycle, None)
        if frame is not None:
            self.incomplete_conns.discard(frame.conn)
            dut.i_end_valid.value = 1
            dut.i_end.value = MSG_END.pack(dict(conn=frame.conn, ok=frame.end_ok, sum=frame.sum()))
            self.stats[f"end event {frame.end_offset} after presentation"] += 1
            return
        others = [conn for conn in range(self.connections) if conn not in self.incomplete_conns]
        if others and rng.random() < self.end_noise:
            dut.i_end_valid.value = 1
            dut.i_end.value = MSG_END.pack(dict(conn=rng.choice(others), ok=rng.getrandbits(1),
                                                sum=rng.getrandbits(16)))
        else:
            dut.i_end_valid.value = 0
            dut.i_end.value = rng.getrandbits(MSG_END.width)

    def drive_host(self, cycle):
        dut = self.dut
        if self.writing is None and self.host_frames:
            self.writing = [self.host_frames.popleft(), 0, None]
        if self.writing is not None and self.writing[2] is None:
            if self.rng.random() >= self.host_gap:
                self.writing[2] = cycle
        if self.writing is not None and self.writing[2] is not None:
            beats, index, _ = self.writing
            data, keep = beats[index]
            dut.i_host_tx_tvalid.value = 1
            dut.i_host_tx_tdata.value = int.from_bytes(data, "little")
            dut.i_host_tx_tkeep.value = keep
            dut.i_host_tx_tlast.value = int(index == len(beats) - 1)
        else:
            dut.i_host_tx_tvalid.value = 0
            dut.i_host_tx_tdata.value = self.rng.getrandbits(128)
            dut.i_host_tx_tkeep.value = self.rng.getrandbits(16)
            dut.i_host_tx_tlast.value = self.rng.getrandbits(1)

    # CHECKS
    def expect(self, condition, message):
        if condition:
            return
        if not self.errors:
            self.dut._log.error("trace before the first mismatch:\n  " + "\n  ".join(self.trace))
        message = f"cycle {self.cycle}: {message}"
        self.errors.append(message)
        self.dut._log.error(message)
        if len(self.errors) >= 8:
            raise AssertionError(f"{len(self.errors)} mismatches, first: {self.errors[0]}")

    def check_cycle(self, cycle, ready):
        dut = self.dut
        now = dict(
            valid=bool(dut.o_mac_tx_tvalid.value),
            ready=bool(ready),
            data=int(dut.o_mac_tx_tdata.value) if dut.o_mac_tx_tvalid.value else 0,
            keep=int(dut.o_mac_tx_tkeep.value) if dut.o_mac_tx_tvalid.value else 0,
            last=bool(dut.o_mac_tx_tlast.value) if dut.o_mac_tx_tvalid.value else False,
            user=bool(dut.o_mac_tx_tuser.value) if dut.o_mac_tx_tvalid.value else False,
        )
        self.valid_log[cycle] = now["valid"]
        self.load_log[cycle] = (not now["valid"]) or now["ready"]
        if self.first_after_reset:
            self.first_after_reset = False
            self.expect(bool(dut.o_host_tx_tready.value), "o_host_tx_tready low in the first cycle after reset")
            self.expect(bool(dut.o_grant_ready.value), "o_grant_ready low in the first cycle after reset")
            self.stats["first cycle after reset"] += 1

        self.check_pending()
        self.check_done(cycle)
        self.check_mac(cycle, now)
        self.check_grant(cycle)
        self.check_reads(cycle)
        self.check_host(cycle)
        self.trace.append(
            f"cycle {cycle}: grant {int(dut.i_grant_valid.value)}/{int(dut.o_grant_ready.value)} "
            f"mac v{int(now['valid'])} r{int(now['ready'])} l{int(now['last'])} u{int(now['user'])} "
            f"read {int(dut.o_read_valid.value)} done {int(dut.o_frame_done_valid.value)}"
        )
        self.prev = now

    def check_mac(self, cycle, now):
        prev = self.prev
        if prev is not None and prev["valid"]:
            if not prev["ready"]:
                self.expect(now["valid"], "o_mac_tx_tvalid fell while stalled")
                same = all(now[key] == prev[key] for key in ("data", "keep", "last", "user"))
                self.expect(same, "MAC beat changed while stalled")
                self.stats["stall cycles"] += 1
            elif not prev["last"]:
                self.expect(now["valid"], "gap inside a frame")
        if not now["valid"]:
            return
        self.expect(now["last"] or not now["user"], "abort mark on a beat that is not the last")
        if self.out_frame is None:
            if not self.in_flight:
                self.expect(False, "MAC beat without an accepted grant")
                return
            frame = self.in_flight[0]
            self.out_frame = frame
            self.out_beats = []
            frame.first_beat = cycle
            self.check_start(frame, cycle)
        if not now["ready"]:
            return
        self.out_beats.append((now["data"], now["keep"], now["user"]))
        if now["last"]:
            self.last_offer = (self.out_frame.first_offer, True)
            self.out_frame.transferred = cycle
            self.out_frame.stale = self.out_frame.kill_window_closed(self.close_log, cycle)
            self.finish_frame(self.out_frame, now["user"])
            self.in_flight.popleft()
            self.done_due = (cycle + 1, self.out_frame, now["user"])
            self.out_frame = None

    def check_start(self, frame, cycle):
        """Grant to first beat: two cycles when the output register could load, and back to back."""
        self.expect(cycle >= frame.accepted + 2, f"{frame}: first beat {cycle} earlier than two cycles after "
                    f"its grant in {frame.accepted}")
        if all(self.load_log.get(t, True) for t in range(frame.accepted, cycle)):
            self.expect(cycle == frame.accepted + 2, f"{frame}: first beat {cycle - frame.accepted} cycles after "
                        "its grant with the MAC ready")
            self.stats["grant to first beat in 2 cycles"] += 1
        if self.last_offer is not None:
            offer, _ = self.last_offer
            if frame.presented <= offer - 1 and self.load_log.get(offer, False):
                self.expect(cycle == offer + 1, f"{frame}: idle cycle after the previous frame (last beat in "
                            f"{offer}, first beat in {cycle})")
                self.stats["frames back to back"] += 1

    def finish_frame(self, frame, mark):
        config = self.config
        setup = self.setups[frame.conn]
        data = b""
        for index, (word, keep, _) in enumerate(self.out_beats):
            count = keep_count(keep)
            last = index == len(self.out_beats) - 1
            self.expect(count > 0 and (last or count == BEAT_BYTES), f"{frame}: bad tkeep {keep:#06x} in beat {index}")
            if frame.kind == FRAME_HOST and index < len(frame.host_beats):
                self.expect(keep == frame.host_beats[index][1], f"{frame}: host tkeep differs in beat {index}")
            data += bytes_of(word)[:max(count, 0)]
        expected = frame.expected_bytes(config, setup)
        self.expect(len(self.out_beats) == frame.beats(), f"{frame}: {len(self.out_beats)} beats, expected "
                    f"{frame.beats()}")
        if frame.any_drop():
            # Content after the header is unspecified for a dropped message, and so is the checksum
            self.expect(len(data) == len(expected) and data[:50] == expected[:50],
                        f"{frame}: dropped frame header differs")
        else:
            if data != expected:
                first = next((i for i in range(min(len(data), len(expected))) if data[i] != expected[i]),
                             min(len(data), len(expected)))
                self.expect(False, f"{frame}: frame differs from byte {first} (length {len(data)}, expected "
                            f"{len(expected)})")
            if frame.kind != FRAME_HOST:
                self.expect(checksums_valid(data), f"{frame}: IP or TCP checksum does not verify")
        expected_mark = frame.mark if frame.message else frame.killed
        self.expect(int(mark) == expected_mark, f"{frame}: abort mark {int(mark)}, expected {expected_mark}")
        kind = KIND_NAMES[frame.kind]
        self.stats[f"{kind} frames"] += 1
        if frame.killed:
            self.stats["killed frames"] += 1
            self.stats[f"killed {kind} frames"] += 1
            if frame.message and frame.spec and not frame.any_drop():
                self.stats["killed speculative frames"] += 1
            if self.prev is not None and self.prev["valid"] and self.prev["last"] and not self.prev["ready"]:
                self.stats["killed with the last beat stalled"] += 1
        if frame.kill_triggered:
            self.stats[f"kill plan {frame.kill_plan} {'killed' if frame.killed else 'sent good'}"] += 1
        if frame.stale and not frame.killed:
            self.stats["stale frames not killed"] += 1
        if frame.kind == FRAME_HOST and frame.grant_killed:
            self.stats["host grant with killed bit"] += 1
        if frame.message:
            self.lengths.add(frame.length)
            if frame.spec:
                self.stats[f"plan {frame.verdict_plan}"] += 1
            if frame.any_drop():
                self.stats["dropped message frames"] += 1
            self.stats["complete at grant" if frame.complete else "sum from end event"] += 1
        if mark:
            self.stats["aborted frames"] += 1

    def check_done(self, cycle):
        dut = self.dut
        valid = bool(dut.o_frame_done_valid.value)
        events = EVENTS.unpack(int(dut.o_events.value))
        # The discard of a host frame over the buffer is counted one cycle after its last beat
        discard = events.pop("host_discard")
        discard_due = cycle in self.discard_due
        self.discard_due.discard(cycle)
        self.expect(discard == discard_due, f"host discard event {discard}, expected {int(discard_due)}")
        self.stats["host discard events"] += discard
        due = self.done_due if self.done_due is not None and self.done_due[0] == cycle else None
        self.expect(valid == (due is not None), f"o_frame_done_valid {int(valid)}, expected {int(due is not None)}")
        if due is None:
            self.expect(not any(events.values()), f"event pulse {events} without a frame end")
            return
        _, frame, mark = due
        self.done_due = None
        report = FRAME_DONE.unpack(int(dut.o_frame_done.value))
        # Only a new message can be speculative
        spec = frame.spec if frame.kind == FRAME_MESSAGE else 0
        expected = dict(kind=frame.kind, conn=frame.conn, length=frame.frame_length, good=int(not mark),
                        late=frame.late, spec=spec, dropped=int(frame.any_drop()), vidx=frame.vidx, desc=frame.desc,
                        ack=frame.ack, generation=frame.generation, stale=frame.stale)
        for name, value in expected.items():
            self.expect(report[name] == value, f"{frame}: frame done {name} {report[name]}, expected {value}")
        expected_events = {name: 0 for name in EVENT_OF_KIND.values()}
        expected_events[EVENT_OF_KIND[frame.kind]] = 1
        expected_events["aborted_frame"] = int(bool(mark))
        self.expect(events == expected_events, f"{frame}: events {events}, expected {expected_events}")
        if frame.message and frame.spec:
            self.reserved.discard(frame.vidx)
        self.stats["frame done reports"] += 1

    def check_grant(self, cycle):
        dut = self.dut
        if self.presented is None or not dut.o_grant_ready.value:
            return
        frame = self.presented
        frame.accepted = cycle
        frame.killed_at_accept = int(frame.connection_frame and frame.grant_killed)
        self.presented = None
        self.in_flight.append(frame)
        if frame.message and not frame.complete:
            end = frame.presented + frame.end_offset
            where = "before" if end < cycle else "in the cycle of" if end == cycle else "after"
            self.stats[f"end event {where} acceptance{'' if frame.end_ok else ', dropped'}"] += 1
        if frame.message:
            for index in range(message_words(frame.length)):
                self.expected_reads.append((frame.conn, (frame.word_offset + index) % self.region))
        if frame.kind == FRAME_HOST:
            self.host_takes += 1

    def check_reads(self, cycle):
        dut = self.dut
        if not dut.o_read_valid.value:
            return
        got = (int(dut.o_read_conn.value), int(dut.o_read_word.value))
        if not self.expected_reads:
            self.expect(False, f"send-buffer read {got} not expected")
            return
        expected = self.expected_reads.popleft()
        self.expect(got == expected, f"send-buffer read {got}, expected {expected}")
        self.read_data[cycle + TXBUF_READ_LATENCY] = self.buffer.get(expected, self.rng.getrandbits(128))
        self.stats["payload reads"] += 1

    def check_pending(self):
        """High while a complete host frame is buffered that no accepted grant has taken, counting the
        commits and grants of earlier cycles."""
        pending = bool(self.dut.o_host_pending.value)
        expected = self.host_commits > self.host_takes
        self.expect(pending == expected, f"o_host_pending {int(pending)}, expected {int(expected)}")

    def check_host(self, cycle):
        dut = self.dut
        if self.writing is None or self.writing[2] is None:
            return
        if not (dut.i_host_tx_tvalid.value and dut.o_host_tx_tready.value):
            self.stats["host beats held"] += 1
            if self.host_commits - self.host_takes == 8:
                self.stats["host beats held with 8 frames buffered"] += 1
            return
        beats, index, _ = self.writing
        self.writing[1] += 1
        self.writing[2] = None
        if index == len(beats) - 1:
            self.writing = None
            if len(beats) <= HOST_FRAME_BEATS:
                self.host_committed.append((cycle, beats))
                self.host_commits += 1
            else:
                self.stats["host frames refused as too long"] += 1
                self.discard_due.add(cycle + 1)

    # PHASES
    async def run(self, cycles=None, until_idle=True):
        start = self.cycle
        while True:
            if cycles is not None and self.cycle - start >= cycles:
                if not until_idle:
                    return
                break
            if cycles is None and self.idle():
                break
            await self.step()
        self.source = None
        limit = self.cycle + 4000
        while not self.idle():
            await self.step()
            if self.cycle > limit:
                raise AssertionError("watchdog: traffic did not drain")
        for _ in range(4):
            await self.step()

    def idle(self):
        return (not self.queue and self.presented is None and not self.in_flight and self.done_due is None
                and not self.end_schedule and (self.source is None or self.source_done))

    def use(self, frames):
        """Grants the given frames in order, then nothing."""
        pending = deque(frames)
        self.source_done = False

        def source():
            if pending:
                return pending.popleft()
            self.source_done = True
            return None

        self.source = source

    def use_random(self, count, **weights):
        left = [count]
        self.source_done = False

        def source():
            if left[0] <= 0:
                self.source_done = True
                return None
            left[0] -= 1
            return self.random_frame(**weights)

        self.source = source

    def require(self, *names):
        missing = [name for name in names if not self.stats[name]]
        assert not missing, f"stimulus never produced: {missing}"

    def finish(self):
        self.dut._log.info("coverage: " + ", ".join(f"{k} {v}" for k, v in sorted(self.stats.items())))
        if self.lengths:
            self.dut._log.info(f"message lengths sent: {len(self.lengths)} distinct, "
                               f"{min(self.lengths)} to {max(self.lengths)}")
        assert not self.errors, f"{len(self.errors)} mismatches, first: {self.errors[0]}"


async def new_bench(dut, name):
    bench = TxframeBench(dut, test_rng(name))
    await bench.start()
    return bench


# TESTS
@cocotb.test()
async def every_length(dut):
    """Message frames of every length from 1 to 256, with the MAC ready and then with random stalls,
    with pure ACK and probe frames between them."""
    bench = await new_bench(dut, "every_length")
    for ready in (1.0, 0.6):
        bench.tready_probability = ready
        lengths = list(range(1, 257))
        bench.rng.shuffle(lengths)
        frames = []
        for length in lengths:
            frames.append(bench.new_message(length=length, drop=0.0))
            if bench.rng.random() < 0.15:
                frames.append(bench.new_ack(bench.rng.choice([FRAME_ACK, FRAME_PROBE])))
        bench.use(frames)
        await bench.run()
    assert len(bench.lengths) == 256, f"only {len(bench.lengths)} lengths sent"
    bench.require("ack frames", "probe frames", "frames back to back", "stall cycles", "sum from end event",
                  "complete at grant")
    bench.finish()


@cocotb.test()
async def back_to_back(dut):
    """Grants presented in every cycle with the MAC ready every cycle: no idle cycle between frames,
    for short and long frames of every kind, one-beat host frames included."""
    bench = await new_bench(dut, "back_to_back")
    rng = bench.rng
    for beats in [1, 1, 2, 1, 3, 1, 4, 8]:
        bench.host_frames.append(bench.host_frame(beats))
    for _ in range(60):
        await bench.step()
    frames = []
    hosts = 0
    for index in range(120):
        choice = index % 6
        if choice == 0:
            frames.append(bench.new_message(length=rng.choice([1, 10, 11, 16, 64, 256]), spec=0, drop=0.0))
        elif choice == 1:
            frames.append(bench.new_ack())
        elif choice == 2 and hosts < 8:
            frames.append(bench.new_host_grant())
            hosts += 1
        elif choice == 3:
            frames.append(bench.new_message(kind=FRAME_RETRANSMIT, length=rng.randint(1, 32)))
        else:
            frames.append(bench.new_message(length=rng.randint(1, 40), spec=1, plan="pass_early", drop=0.0))
    bench.use(frames)
    bench.verdict_noise = 0.5
    start = bench.cycle
    await bench.run()
    # Between the first beat and the last, the MAC stream must be valid in every cycle
    first = min(t for t in range(start, bench.cycle) if bench.valid_log.get(t))
    last = max(t for t in range(start, bench.cycle) if bench.valid_log.get(t))
    idle = [t for t in range(first, last + 1) if not bench.valid_log[t]]
    assert not idle, f"idle MAC cycles between frames: {idle[:10]}"
    dut._log.info(f"{len(frames)} frames in {last - first + 1} cycles without an idle cycle")
    bench.require("host frames", "ack frames", "retransmit frames", "message frames", "frames back to back")
    bench.finish()


@cocotb.test()
async def backpressure(dut):
    """Random mixed traffic under random, bursty and long MAC stalls, with gaps in the grants and in
    the host stream."""
    bench = await new_bench(dut, "backpressure")
    for ready, long_stall, grants, host_gap in ((0.5, 0.0, 1.0, 0.0), (0.85, 0.02, 0.6, 0.3),
                                                (0.2, 0.0, 1.0, 0.5), (1.0, 0.05, 0.3, 0.0)):
        bench.tready_probability = ready
        bench.long_stall = long_stall
        bench.grant_probability = grants
        bench.host_gap = host_gap
        bench.use_random(250)
        await bench.run()
    bench.require("stall cycles", "host frames", "message frames", "ack frames", "aborted frames",
                  "dropped message frames", "end event 0 after presentation", "end event 1 after presentation",
                  "end event 2 after presentation",
                  *[f"end event {where} acceptance" for where in ("before", "in the cycle of", "after")])
    bench.finish()


@cocotb.test()
async def abort_mark(dut):
    """Speculative frames under every verdict plan: pass in time, pass one cycle late, cancel, waiting,
    dropped messages, and a mark latched at first offer while the MAC stalls and the verdict changes."""
    bench = await new_bench(dut, "abort_mark")
    rng = bench.rng
    for ready, grants in ((1.0, 1.0), (0.7, 0.3)):
        bench.tready_probability = ready
        bench.grant_probability = grants
        frames = []
        for plan in list(PLANS) * 12:
            frames.append(bench.new_message(length=rng.choice([1, 10, 11, 64, rng.randint(1, 256)]), spec=1,
                                            plan=plan, drop=0.0))
        for _ in range(12):
            frames.append(bench.new_message(spec=rng.getrandbits(1), complete=1, drop=1.0))
            frames.append(bench.new_message(spec=rng.getrandbits(1), complete=0, drop=1.0))
        rng.shuffle(frames)
        bench.use(frames)
        await bench.run()
    # A drop reported in the cycle of the grant's acceptance and in each of the two after, one frame
    # at a time so that the engine takes every grant when it is presented
    bench.tready_probability = 1.0
    for offset in (0, 1, 2) * 4:
        frame = bench.new_message(spec=rng.getrandbits(1), complete=0, drop=1.0)
        frame.end_choice = offset
        bench.use([frame])
        await bench.run()
    bench.require(*[f"plan {plan}" for plan in PLANS], "dropped message frames", "aborted frames",
                  *[f"end event {where} acceptance, dropped" for where in ("before", "in the cycle of", "after")])
    bench.finish()


@cocotb.test()
async def host_frames(dut):
    """Host frames of 1 to 128 beats, frames over 95 beats discarded at their last beat, a full
    buffer holding the host stream, and host frames between message frames."""
    bench = await new_bench(dut, "host_frames")
    rng = bench.rng
    lengths = [1, 2, 16, 95, 96, 127, 128, 129, 140, 1, 128] + [rng.randint(1, 95) for _ in range(30)]
    lengths.insert(3, 200)
    for beats in lengths:
        bench.host_frames.append(bench.host_frame(beats))
    sent = sum(1 for beats in lengths if beats <= HOST_FRAME_BEATS)
    frames = []
    for _ in range(sent):
        frames.append(bench.new_host_grant())
        if rng.random() < 0.5:
            frames.append(bench.new_message(length=rng.randint(1, 256)))
    bench.use(frames)
    bench.tready_probability = 0.8
    bench.host_gap = 0.2
    await bench.run()
    assert bench.stats["host frames"] == sent, f"{bench.stats['host frames']} host frames of {sent}"

    # More short frames than the buffer keeps lengths for, written before any of them is granted
    for _ in range(20):
        bench.host_frames.append(bench.host_frame(rng.choice([1, 2])))
    bench.host_gap = 0.0
    for _ in range(80):
        await bench.step()
    bench.use([bench.new_host_grant() for _ in range(20)])
    await bench.run()
    assert bench.stats["host frames"] == sent + 20, f"{bench.stats['host frames']} host frames of {sent + 20}"
    bench.require("host frames refused as too long", "host beats held", "host beats held with 8 frames buffered")
    too_long = sum(1 for beats in lengths if beats > HOST_FRAME_BEATS)
    assert bench.stats["host discard events"] == too_long, \
        f"{bench.stats['host discard events']} discard events of {too_long}"

    # Frames over 95 beats back to back with short ones and with each other, the host stream never idle
    lengths = [96, 1, 300, 2, 129, 96, 95, 5, 128, 130, 1]
    for beats in lengths:
        bench.host_frames.append(bench.host_frame(beats))
    kept = sum(1 for beats in lengths if beats <= HOST_FRAME_BEATS)
    bench.use([bench.new_host_grant() for _ in range(kept)])
    await bench.run()
    discards = too_long + sum(1 for beats in lengths if beats > HOST_FRAME_BEATS)
    assert bench.stats["host discard events"] == discards, \
        f"{bench.stats['host discard events']} discard events of {discards}"
    assert bench.stats["host frames"] == sent + 20 + kept, f"{bench.stats['host frames']} host frames"
    bench.finish()


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset with frames on the MAC stream, grants waiting and a host frame half written, then a grant
    and a host beat in the first cycle after reset."""
    bench = await new_bench(dut, "reset_mid_traffic")
    for round_index in range(4):
        bench.tready_probability = bench.rng.choice([0.5, 1.0])
        bench.use_random(10_000)
        bench.host_frames.append(bench.host_frame(40))
        await bench.run(cycles=bench.rng.randint(60, 300), until_idle=False)
        bench.host_frames.clear()
        await bench.reset(bench.rng.randint(1, 5))
        bench.host_frames.append(bench.host_frame(3))
        bench.use([bench.new_message(length=64, spec=0, complete=1, drop=0.0), bench.new_host_grant(),
                   bench.new_ack()])
        await bench.run()
    bench.require("first cycle after reset", "message frames", "host frames")
    bench.finish()


@cocotb.test()
async def retransmit_probe(dut):
    """Retransmission frames of many lengths built from the send buffer with the grant's sum, whatever its
    speculative and complete bits say, and window probes with the grant's sequence number, mixed with
    message and pure ACK frames under MAC stalls."""
    bench = await new_bench(dut, "retransmit_probe")
    rng = bench.rng
    for ready in (1.0, 0.5):
        bench.tready_probability = ready
        frames = []
        for length in rng.sample(range(1, 257), 64) + [1, 10, 11, 16, 26, 27, 256]:
            frames.append(bench.new_message(kind=FRAME_RETRANSMIT, length=length))
            choice = rng.random()
            if choice < 0.3:
                frames.append(bench.new_ack(FRAME_PROBE))
            elif choice < 0.5:
                frames.append(bench.new_message(spec=rng.getrandbits(1), drop=0.0))
            elif choice < 0.6:
                frames.append(bench.new_ack(FRAME_ACK))
        bench.use(frames)
        await bench.run()
    bench.require("retransmit frames", "probe frames", "message frames", "ack frames", "stall cycles",
                  "frames back to back")
    bench.finish()


@cocotb.test()
async def kills(dut):
    """Connection frames of every kind whose connection closes while the grant is held, in the cycle of its
    acceptance, in mid-frame, in the cycle the last beat is first valid, and one cycle after that, with
    MAC stalls: killed frames are sent whole with the abort mark, reported not good and not late, and host
    frames are never killed. Then random closes on every connection under random traffic."""
    bench = await new_bench(dut, "kills")
    rng = bench.rng

    def target():
        kind = rng.choice(["message", "spec", "retransmit", "ack", "probe", "host"])
        if kind == "message":
            return bench.new_message(spec=0, drop=0.0)
        if kind == "spec":
            return bench.new_message(spec=1, plan=rng.choice(["pass_early", "pass_at_deadline", "waiting",
                                                              "pass_late"]), drop=0.0)
        if kind == "retransmit":
            return bench.new_message(kind=FRAME_RETRANSMIT)
        if kind == "host":
            bench.host_frames.append(bench.host_frame(rng.randint(1, 8)))
            return bench.new_host_grant()
        return bench.new_ack(FRAME_ACK if kind == "ack" else FRAME_PROBE)

    for ready, long_stall in ((1.0, 0.0), (0.6, 0.0), (0.85, 0.03)):
        bench.tready_probability = ready
        bench.long_stall = long_stall
        frames = []
        for plan in KILL_PLANS * 10:
            if plan == "hold":
                # Two long frames ahead fill both slots, so the third grant waits
                frames += [bench.new_message(length=256, spec=0, drop=0.0) for _ in range(2)]
            frame = target()
            frame.kill_plan = plan
            frames.append(frame)
            if rng.random() < 0.5:
                frames.append(bench.new_message(drop=0.0))
        bench.use(frames)
        await bench.run()

    bench.tready_probability = 0.8
    bench.long_stall = 0.01
    bench.close_noise = 0.04
    bench.use_random(400)
    await bench.run()
    bench.require(*[f"kill plan {plan} killed" for plan in ("hold", "accept", "mid", "first_offer")],
                  "kill plan after_offer sent good", "killed message frames", "killed retransmit frames",
                  "killed ack frames", "killed probe frames", "killed speculative frames",
                  "killed with the last beat stalled", "host grant with killed bit", "host frames",
                  "stale frames not killed")
    assert not any(name.startswith("killed host") for name in bench.stats), "a host frame was killed"
    bench.finish()


# RUNNER
CONFIGS = {
    "small": dict(CONNECTIONS=4, SEND_BUFFER=2048),
    "default": dict(CONNECTIONS=8, SEND_BUFFER=4096),
    "large": dict(CONNECTIONS=32, SEND_BUFFER=16384),
}
TESTS = ["every_length", "back_to_back", "backpressure", "abort_mark", "host_frames", "reset_mid_traffic",
         "retransmit_probe", "kills"]


def main():
    import argparse

    from cocotb_tools.runner import get_results, get_runner

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    parser = argparse.ArgumentParser(description="Unit testbench of the frame builder")
    parser.add_argument("build", nargs="?", default=str(root / "build" / "oe_unit" / "txframe"))
    parser.add_argument("--config", choices=sorted(CONFIGS), action="append")
    parser.add_argument("--test", action="append")
    parser.add_argument("--seed", type=int, default=20240611)
    parser.add_argument("--rtl", default=str(root / "rtl"))
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    args = parser.parse_args()
    rtl = Path(args.rtl).resolve()
    sources = [rtl / name for name in ("prg_oe_pkg.sv", "prg_fifo.sv", "prg_ram_read_select.sv", "prg_ram_1r1w.sv",
                                       "prg_oe_txframe_csum.sv", "prg_oe_txframe_host.sv", "prg_oe_txframe_out.sv",
                                       "prg_oe_txframe.sv")]
    sources.append(here / "prg_oe_txframe_tb.sv")
    outcome = []
    for config_name in args.config or list(CONFIGS):
        params = CONFIGS[config_name]
        build_dir = Path(args.build).resolve() / config_name
        runner = get_runner("verilator")
        try:
            runner.build(sources=sources, includes=[rtl], hdl_toplevel="prg_oe_txframe_tb", parameters=params,
                         build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal",
                                     "-Werror-USERFATAL"] + (["--coverage-line", "--coverage-user"] if args.coverage
                                                             else []),
                         build_dir=build_dir, timescale=("1ns", "1ps"))
        except BaseException as error:  # the runner raises SystemExit when Verilator fails
            print(f"{config_name}: build failed: {error}")
            outcome += [(config_name, test, "not run") for test in args.test or TESTS]
            continue
        for test in args.test or TESTS:
            results = build_dir / f"results_{test}.xml"
            results.unlink(missing_ok=True)
            try:
                runner.test(test_module="test_txframe", hdl_toplevel="prg_oe_txframe_tb", testcase=test,
                            seed=args.seed, test_dir=build_dir / test, results_xml=str(results),
                            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
                            + ([f"+verilator+coverage+file+{build_dir / f'coverage_{test}.dat'}"] if args.coverage
                               else []),
                            extra_env={f"PRG_{name}": str(value) for name, value in params.items()},
                            build_dir=build_dir)
            except Exception as error:
                print(f"{config_name}/{test}: simulator exited abnormally: {error}")
            total, failed = get_results(results) if results.exists() else (0, 0)
            outcome.append((config_name, test, "pass" if total == 1 and failed == 0 else "FAIL"))
    print()
    for config_name, test, state in outcome:
        print(f"{config_name:8} {test:20} {state}")
    passed = sum(state == "pass" for *_, state in outcome)
    print(f"{passed} passed, {len(outcome) - passed} failed")
    return 0 if passed == len(outcome) else 1


if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    sys.exit(main())
