import os
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from conn_model import (
    ABORT,
    CLOSE_ABORT,
    CLOSE_DRAINED,
    CLOSE_FAILED,
    CLOSE_RESET,
    CLOSED,
    COMMAND,
    DECISION,
    DRAIN,
    DRAINING,
    ESTABLISHED,
    EVENT_NAMES,
    EVENTS,
    FAILED,
    FRAME_ACK,
    FRAME_DONE,
    FRAME_MESSAGE,
    FRAME_PROBE,
    FRAME_RETRANSMIT,
    GRANT_EVENT,
    HEAD,
    LIVE,
    MASK32,
    OPEN,
    RELEASE,
    RESET,
    ROLLBACK,
    SUMMARY,
    TCP_ACK,
    TCP_FIN,
    TCP_PSH,
    TCP_RST,
    TCP_SYN,
    TIMER_CONFIG,
    VIEW,
    ConnModel,
    Inputs,
    timeout_ticks,
)

TICK_CYCLES = 256
SEQUENCE_FIELDS = ("snd_una", "snd_gnt", "snd_nxt", "rcv_nxt", "snd_wnd", "recover")


def connections_from_env():
    return int(os.environ.get("PRG_CONNECTIONS", "8"))


class ConnBench:
    """Drives the connection table cycle by cycle and compares every output with the model."""

    def __init__(self, dut, seed_name):
        self.dut = dut
        self.count = connections_from_env()
        self.model = ConnModel(self.count)
        self.rng = random.Random(f"{cocotb.RANDOM_SEED}-{seed_name}")
        self.errors = 0
        self.checks = 0
        self.cycle = 0
        self.time = 0
        self.config = dict(timeout=1, backoff_limit=6, retry_limit=8)
        self.rcv_window = [4096] * self.count
        self.empty = [0] * self.count
        self.heads = [dict(valid=0, complete=0, dropped=0, length=0) for _ in range(self.count)]
        self.opened = [False] * self.count
        self.out = None
        self.seen = {}
        self.summary_before = False
        self.seen_events = {name: 0 for name in EVENT_NAMES}
        self.seen_closes = [0] * 4

    def fail(self, message):
        self.errors += 1
        if self.errors <= 20:
            self.dut._log.error(f"cycle {self.cycle}: {message}")

    def expect(self, what, seen, expected):
        self.checks += 1
        if seen != expected:
            self.fail(f"{what} is {seen}, expected {expected}")

    def drive_idle(self):
        dut = self.dut
        for name in ("i_command_valid", "i_grant_event_valid", "i_rollback_valid", "i_frame_done_valid",
                     "i_summary_valid"):
            getattr(dut, name).value = 0

    def drive_static(self):
        dut = self.dut
        dut.i_time.value = self.time & 0xFFFF
        dut.i_timer_config.value = TIMER_CONFIG.pack(**self.config)
        dut.i_rcv_window.value = sum(window << (16 * conn) for conn, window in enumerate(self.rcv_window))
        dut.i_txbuf_empty.value = sum(bit << conn for conn, bit in enumerate(self.empty))
        dut.i_head.value = sum(HEAD.pack(**head) << (HEAD.width * conn) for conn, head in enumerate(self.heads))

    async def reset(self):
        dut = self.dut
        dut.i_rst_n.value = 0
        self.drive_idle()
        self.drive_static()
        for _ in range(3):
            await FallingEdge(dut.i_clk)
        self.model.reset()
        self.opened = [False] * self.count
        self.time = 0
        dut.i_rst_n.value = 1
        self.drive_static()
        self.summary_before = False

    async def step(self, command=None, grant=None, rollback=None, frame_done=None, summary=None):
        """One cycle: drive its inputs, let the model take them, and check the outputs that follow."""
        dut = self.dut
        if summary is not None and self.summary_before:
            await self.step()
        self.drive_static()
        dut.i_command_valid.value = command is not None
        dut.i_command.value = COMMAND.pack(**command) if command else 0
        dut.i_grant_event_valid.value = grant is not None
        dut.i_grant_event.value = GRANT_EVENT.pack(**grant) if grant else 0
        dut.i_rollback_valid.value = rollback is not None
        dut.i_rollback.value = ROLLBACK.pack(**rollback) if rollback else 0
        dut.i_frame_done_valid.value = frame_done is not None
        dut.i_frame_done.value = FRAME_DONE.pack(**frame_done) if frame_done else 0
        dut.i_summary_valid.value = summary is not None
        dut.i_summary.value = SUMMARY.pack(**summary) if summary else 0
        self.summary_before = summary is not None
        if command is not None and command["kind"] == OPEN:
            self.opened[command["conn"]] = True

        inputs = Inputs(time=self.time, timer_config=dict(self.config), rcv_window=list(self.rcv_window),
                        txbuf_empty=list(self.empty), heads=[dict(head) for head in self.heads], command=command,
                        grant_event=grant, rollback=rollback, frame_done=frame_done, summary=summary)
        expected = self.model.step(inputs)
        # The decision of a segment's second cycle depends on that cycle's commands and tick
        await Timer(1, unit="ns")
        self.compare_decision(expected)
        await FallingEdge(dut.i_clk)
        self.cycle += 1
        self.time += 1
        self.compare(expected)
        self.out = expected
        for name, value in expected.events.items():
            self.seen_events[name] += value
        for conn in range(self.count):
            if expected.close[conn]:
                self.seen_closes[expected.close_reason[conn]] += 1
        return expected

    async def steps(self, count):
        for _ in range(count):
            await self.step()

    def compare(self, expected):
        dut = self.dut
        self.checks += 1
        views = int(dut.o_conn_view.value)
        seen = {}
        for conn in range(self.count):
            view = VIEW.unpack(views >> (VIEW.width * conn))
            model = expected.views[conn]
            seen[conn] = view
            for name, value in model.items():
                if name in SEQUENCE_FIELDS and not self.opened[conn]:
                    continue
                if view[name] != value:
                    self.fail(f"connection {conn} {name} is {view[name]:#x}, expected {value:#x}")
        self.seen = seen
        for name in ("retransmit_start", "retransmit_single", "close"):
            value = int(getattr(dut, f"o_{name}").value)
            bits = [(value >> conn) & 1 for conn in range(self.count)]
            if bits != getattr(expected, name):
                self.fail(f"{name} {bits}, expected {getattr(expected, name)}")
        reasons = int(dut.o_close_reason.value)
        reasons = [(reasons >> (2 * conn)) & 3 for conn in range(self.count)]
        if reasons != expected.close_reason:
            self.fail(f"close reasons {reasons}, expected {expected.close_reason}")
        events = EVENTS.unpack(int(dut.o_events.value))
        if events != expected.events:
            self.fail(f"events {events}, expected {expected.events}")
        release_valid = int(dut.o_release_valid.value)
        if release_valid != (expected.release is not None):
            self.fail(f"release valid {release_valid}, expected {expected.release}")
        elif release_valid and RELEASE.unpack(int(dut.o_release.value)) != expected.release:
            self.fail(f"release {RELEASE.unpack(int(dut.o_release.value))}, expected {expected.release}")

    def compare_decision(self, expected):
        dut = self.dut
        decision_valid = int(dut.o_decision_valid.value)
        if decision_valid != (expected.decision is not None):
            self.fail(f"decision valid {decision_valid}, expected {expected.decision}")
        elif decision_valid and DECISION.unpack(int(dut.o_decision.value)) != expected.decision:
            self.fail(f"decision {DECISION.unpack(int(dut.o_decision.value))}, expected {expected.decision}")

    # STIMULUS HELPERS
    def view(self, conn):
        return self.model.conns[conn]

    def open_command(self, conn, snd=None, rcv=None, window=8192, scale=0):
        snd = self.rng.getrandbits(32) if snd is None else snd
        rcv = self.rng.getrandbits(32) if rcv is None else rcv
        return dict(kind=OPEN, conn=conn, snd_nxt=snd, rcv_nxt=rcv, snd_window=window >> scale, snd_scale=scale)

    async def open(self, conn, **fields):
        await self.step(command=self.open_command(conn, **fields))

    def segment(self, conn, seq=None, ack=None, window=None, flags=TCP_ACK, payload=0, stored=True, good=True):
        view = self.view(conn)
        return dict(conn=conn, seq=view.rcv_nxt if seq is None else seq & MASK32,
                    ack=view.snd_una if ack is None else ack & MASK32,
                    window=(view.snd_wnd >> view.scale) if window is None else window, flags=flags,
                    payload_length=payload, checksum_ok=good, fcs_ok=1, stored=int(stored and payload != 0))

    async def send(self, conn, **fields):
        await self.step(summary=self.segment(conn, **fields))
        await self.step()

    async def send_message(self, conn, length=64, good=True):
        """A message frame granted and ended, with nothing else of the connection in flight."""
        view = self.view(conn)
        await self.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=length))
        await self.steps(2)
        await self.step(frame_done=dict(kind=FRAME_MESSAGE, conn=conn, length=length, good=int(good),
                                        ack=view.rcv_nxt, generation=view.generation))

    def next_tick(self, conn):
        """Cycles from the next step's cycle to the tick of the connection."""
        return (conn - self.time) % TICK_CYCLES

    async def until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await self.step()
        self.fail(f"{what} did not happen within {limit} cycles")
        return False

    def finish(self):
        self.dut._log.info(f"{self.checks} checks, {self.errors} errors")
        assert self.errors == 0, f"{self.errors} errors"


async def start(dut, name, **config):
    cocotb.start_soon(Clock(dut.i_clk, 10, unit="ns").start())
    bench = ConnBench(dut, name)
    bench.config.update(config)
    await bench.reset()
    return bench


def expiry_window(ticks):
    """Cycles from a timer start to its expiry, as the specification bounds them."""
    return TICK_CYCLES * (ticks - 1) + 1, TICK_CYCLES * ticks


@cocotb.test()
async def timer_backoff_failure(dut):
    """Start at a good message end, expiry within its window, go-back with the recover point,
    backoff doubling up to its limit, then failure at the retry limit."""
    bench = await start(dut, "timer", timeout=2, backoff_limit=2, retry_limit=3)
    conn = bench.count - 1
    await bench.open(conn)
    await bench.steps(bench.rng.randrange(300))
    await bench.send_message(conn, 100)
    bench.expect("timer running after a good message end", bench.view(conn).timer_running, 1)
    bench.expect("ticks loaded", bench.view(conn).timer_ticks, 2)
    started = bench.cycle - 1
    expiries = 0
    ticks = 2
    while True:
        low, high = expiry_window(ticks)
        ok = await bench.until(lambda: bench.out.retransmit_start[conn] or bench.out.close[conn], high + 2,
                               "expiry")
        if not ok:
            break
        # The pulse follows the expiry tick by one cycle
        elapsed = bench.cycle - 1 - started
        bench.checks += 1
        if not low <= elapsed <= high:
            bench.fail(f"expiry {elapsed} cycles after the start, outside {low} to {high}")
        expiries += 1
        view = bench.seen[conn]
        if bench.out.close[conn]:
            bench.expect("close reason", bench.out.close_reason[conn], CLOSE_FAILED)
            bench.expect("state after the failure", view["state"], FAILED)
            bench.expect("failed event", bench.out.events["failed"], 1)
            bench.expect("timeout counted at the failing expiry", bench.out.events["timeout"], 1)
            break
        bench.expect("go-back, not single", bench.out.retransmit_single[conn], 0)
        bench.expect("recover point", view["recover"], bench.view(conn).snd_nxt)
        bench.expect("go-back in progress", view["go_back"], 1)
        bench.expect("backoff", view["backoff"], min(expiries, 2))
        ticks = timeout_ticks(2, view["backoff"])
        bench.expect("ticks after the expiry", view["timer_ticks"], ticks)
        started = bench.cycle - 1
        await bench.step()
    bench.expect("expiries up to the failure", expiries, 4)
    bench.expect("timer after the failure", bench.seen[conn]["timer_running"], 0)
    bench.expect("retries after the failure", bench.seen[conn]["retries"], 0)
    await bench.steps(600)
    start_seq = (bench.view(conn).recover + 0x1234567) & MASK32
    await bench.open(conn, snd=start_seq)
    bench.expect("recover point after OPEN", bench.seen[conn]["recover"], start_seq)
    bench.expect("model recover point after OPEN", bench.view(conn).recover, start_seq)
    bench.finish()


@cocotb.test()
async def ack_meets_expiry(dut):
    """An advancing ACK applied in the expiry tick wins: no go-back, the timer restarts with
    backoff 0. A full ACK stops the timer."""
    bench = await start(dut, "ack_expiry", timeout=1, backoff_limit=4, retry_limit=8)
    conn = 1
    await bench.open(conn)
    await bench.send_message(conn, 64)
    await bench.send_message(conn, 64)
    una = bench.view(conn).snd_una
    # Let one expiry raise the backoff first
    await bench.until(lambda: bench.out.retransmit_start[conn], 600, "first expiry")
    bench.expect("backoff after the first expiry", bench.seen[conn]["backoff"], 1)
    # The timer now holds 2 ticks; its summary is sent so its writes land in the expiry tick
    await bench.until(lambda: bench.view(conn).timer_ticks == 1 and bench.next_tick(conn) > 3, 600,
                      "last tick")
    while bench.next_tick(conn) != 1:
        await bench.step()
    await bench.step(summary=bench.segment(conn, ack=una + 64))
    bench.expect("ACK applied in the tick", bench.next_tick(conn), 0)
    await bench.step()
    bench.expect("no go-back when the ACK meets the expiry", bench.out.retransmit_start[conn], 0)
    bench.expect("timer restarted", bench.seen[conn]["timer_running"], 1)
    bench.expect("ticks after the restart", bench.seen[conn]["timer_ticks"], 1)
    bench.expect("backoff after the ACK", bench.seen[conn]["backoff"], 0)
    bench.expect("retries after the ACK", bench.seen[conn]["retries"], 0)
    bench.expect("acked event", bench.out.events["acked"], 1)
    await bench.send(conn, ack=bench.view(conn).snd_nxt)
    await bench.step()
    bench.expect("timer stopped by the full ACK", bench.seen[conn]["timer_running"], 0)
    bench.expect("go-back ended by the full ACK", bench.seen[conn]["go_back"], 0)
    await bench.steps(600)
    bench.expect("no expiry with nothing outstanding", bench.seen[conn]["timer_running"], 0)
    bench.finish()


@cocotb.test()
async def duplicate_acks(dut):
    """Third duplicate ACK starts one fast retransmission; a fourth does not; an advancing ACK
    clears the count; during a go-back the third starts nothing."""
    bench = await start(dut, "dup", timeout=40, backoff_limit=1, retry_limit=8)
    conn = 2 % bench.count
    await bench.open(conn)
    for _ in range(3):
        await bench.send_message(conn, 50)
    una = bench.view(conn).snd_una
    starts = 0
    duplicates = 0
    for index in range(4):
        await bench.step(summary=bench.segment(conn))
        await bench.step()
        starts += bench.out.retransmit_start[conn]
        duplicates += bench.out.events["dup_ack"]
        if index == 2:
            bench.expect("fast retransmission on the third duplicate", bench.out.retransmit_start[conn], 1)
            bench.expect("single", bench.out.retransmit_single[conn], 1)
            bench.expect("snd_una in the pulse cycle", bench.seen[conn]["snd_una"], una)
            bench.expect("fast retransmit event", bench.out.events["fast_retransmit"], 1)
    bench.expect("fast retransmissions from four duplicates", starts, 1)
    bench.expect("duplicate events from four duplicates", duplicates, 4)
    bench.expect("count saturates", bench.seen[conn]["dup_count"], 3)
    # A duplicate with another window, with FIN or with data is not counted
    await bench.send(conn, window=17)
    await bench.send(conn, flags=TCP_ACK | TCP_FIN)
    await bench.step()
    # Partial ACK: count cleared, a fast retransmission not granted yet is withdrawn by txbuf
    await bench.send(conn, ack=una + 50)
    bench.expect("count after an advancing ACK", bench.view(conn).dup_count, 0)
    starts = 0
    for _ in range(3):
        await bench.step(summary=bench.segment(conn))
        await bench.step()
        starts += bench.out.retransmit_start[conn]
    bench.expect("fast retransmissions after the advancing ACK", starts, 1)
    # Go-back in progress: the third duplicate starts nothing
    await bench.send(conn, ack=bench.view(conn).snd_una + 50)
    await bench.until(lambda: bench.out.retransmit_start[conn], 40 * TICK_CYCLES + 600, "expiry")
    bench.expect("go-back in progress", bench.seen[conn]["go_back"], 1)
    starts = 0
    for _ in range(3):
        await bench.step(summary=bench.segment(conn))
        await bench.step()
        starts += bench.out.retransmit_start[conn]
    bench.expect("fast retransmissions during a go-back", starts, 0)
    bench.expect("duplicate count during a go-back", bench.seen[conn]["dup_count"], 3)

    # The third duplicate applied in the expiry tick: the go-back alone starts
    await bench.send_message(conn, 30)
    await bench.send_message(conn, 30)
    await bench.send(conn, ack=bench.view(conn).snd_una + 50)
    bench.expect("go-back ended by the ACK at the recover point", bench.view(conn).go_back, 0)
    for _ in range(2):
        await bench.send(conn)
    bench.expect("duplicates before the expiry", bench.view(conn).dup_count, 2)
    await bench.until(lambda: bench.view(conn).timer_ticks == 1 and bench.next_tick(conn) > 3, 40 * TICK_CYCLES,
                      "last tick")
    while bench.next_tick(conn) != 1:
        await bench.step()
    await bench.step(summary=bench.segment(conn))
    await bench.step()
    bench.expect("retransmission start at the expiry", bench.out.retransmit_start[conn], 1)
    bench.expect("a go-back, not a fast retransmission", bench.out.retransmit_single[conn], 0)
    bench.expect("no fast retransmission counted", bench.out.events["fast_retransmit"], 0)
    bench.expect("timeout counted", bench.out.events["timeout"], 1)
    bench.expect("duplicate counted", bench.out.events["dup_ack"], 1)
    bench.finish()


@cocotb.test()
async def window_probe(dut):
    """A complete head that does not fit a zero window with nothing outstanding starts the timer;
    each expiry requests a probe and raises the backoff; a probe grant clears the request, and a
    window update ends the wanting."""
    bench = await start(dut, "probe", timeout=1, backoff_limit=2, retry_limit=1)
    conn = 3 % bench.count
    await bench.open(conn, window=0)
    bench.heads[conn] = dict(valid=1, complete=1, dropped=0, length=80)
    await bench.steps(3)
    bench.expect("timer started for a probe", bench.view(conn).timer_running, 1)
    bench.expect("probe wanted before the first expiry", bench.seen[conn]["probe_wanted"], 1)
    for expiry in range(4):
        await bench.until(lambda: bench.view(conn).probe, 1200, "probe request")
        bench.expect("no retransmission for a probe", bench.out.retransmit_start[conn], 0)
        bench.expect("backoff after a probe expiry", bench.view(conn).backoff, min(expiry + 1, 2))
        bench.expect("retries not counted", bench.view(conn).retries, 0)
        await bench.step(grant=dict(kind=FRAME_PROBE, conn=conn, length=0))
        bench.expect("probe cleared by its grant", bench.view(conn).probe, 0)
    # The peer opens its window: no probe is wanted any more
    await bench.send(conn, seq=bench.view(conn).rcv_nxt, window=100)
    await bench.steps(2)
    bench.expect("window", bench.view(conn).snd_wnd, 100)
    bench.expect("no probe wanted once the head fits", bench.seen[conn]["probe_wanted"], 0)
    await bench.steps(1200)
    bench.expect("no probe once the head fits", bench.view(conn).probe, 0)
    # A window that closes again with a request raised and then reopened clears it
    await bench.send(conn, seq=bench.view(conn).rcv_nxt, window=10)
    await bench.until(lambda: bench.view(conn).probe, 2400, "probe request")
    await bench.send(conn, seq=bench.view(conn).rcv_nxt, window=200)
    await bench.steps(2)
    bench.expect("request withdrawn when the head fits", bench.view(conn).probe, 0)
    # A head exactly as long as the window fits: the timer runs out and stays stopped
    await bench.send(conn, seq=bench.view(conn).rcv_nxt, window=80)
    await bench.until(lambda: not bench.view(conn).timer_running, 8 * TICK_CYCLES, "timer stop")
    bench.expect("retransmission and probe at the stop",
                 (bench.out.retransmit_start[conn], bench.view(conn).probe), (0, 0))
    await bench.steps(2 * TICK_CYCLES)
    bench.expect("timer with a head that fits exactly", bench.view(conn).timer_running, 0)
    await bench.send(conn, seq=bench.view(conn).rcv_nxt, window=79)
    await bench.steps(2)
    bench.expect("timer with a head one byte too long", bench.view(conn).timer_running, 1)
    bench.heads[conn] = dict(valid=0, complete=0, dropped=0, length=0)
    bench.finish()


@cocotb.test()
async def rst_and_syn(dut):
    """RST at rcv_nxt resets the connection; RST in the window and SYN get a challenge ACK; RST
    elsewhere has no effect."""
    bench = await start(dut, "rst", timeout=1000)
    conn = 0
    bench.rcv_window[conn] = 1000
    await bench.open(conn)
    rcv = bench.view(conn).rcv_nxt
    for offset, challenged in ((1000, 0), (1, 1), (999, 1), (-1, 0), (0x80000000, 0)):
        await bench.send(conn, seq=rcv + offset, flags=TCP_RST | TCP_ACK)
        bench.expect(f"challenge for RST at rcv_nxt + {offset}", bench.out.events["challenge"], challenged)
        bench.expect(f"pending ACK after RST at rcv_nxt + {offset}", bench.view(conn).pending_ack, challenged)
        await bench.step(frame_done=dict(kind=FRAME_ACK, conn=conn, good=1, ack=rcv,
                                         generation=bench.view(conn).generation))
        bench.expect("pending ACK cleared by a frame", bench.view(conn).pending_ack, 0)
    await bench.send(conn, seq=rcv + 5000, flags=TCP_SYN | TCP_ACK)
    bench.expect("challenge for SYN", bench.out.events["challenge"], 1)
    bench.expect("pending ACK after SYN", bench.view(conn).pending_ack, 1)
    await bench.send(conn, seq=rcv, flags=TCP_RST | TCP_SYN)
    bench.expect("reset by RST and SYN at rcv_nxt", bench.view(conn).state, RESET)
    bench.expect("close with reason reset", bench.out.close_reason[conn], CLOSE_RESET)
    bench.expect("peer reset event", bench.out.events["peer_reset"], 1)
    bench.expect("pending ACK cleared at the close", bench.view(conn).pending_ack, 0)
    await bench.step()
    # A reset connection ignores segments and reopens
    await bench.send(conn, seq=rcv, payload=20)
    await bench.open(conn)
    bench.expect("reopened", bench.view(conn).state, ESTABLISHED)
    bench.finish()


@cocotb.test()
async def fin(dut):
    """An in-order FIN advances rcv_nxt past its data and one more; later data is not delivered;
    an old FIN is answered with an ACK."""
    bench = await start(dut, "fin", timeout=1000)
    conn = 1
    await bench.open(conn)
    rcv = bench.view(conn).rcv_nxt
    # Out of order FIN: no effect but the pending ACK
    await bench.send(conn, seq=rcv + 10, flags=TCP_ACK | TCP_FIN, payload=5)
    bench.expect("rcv_nxt after an out-of-order FIN", bench.view(conn).rcv_nxt, rcv)
    bench.expect("FIN received after an out-of-order FIN", bench.view(conn).fin_received, 0)
    # Trimmed data with FIN
    await bench.send(conn, seq=rcv - 4, flags=TCP_ACK | TCP_FIN | TCP_PSH, payload=24)
    bench.expect("rcv_nxt after an in-order FIN", bench.view(conn).rcv_nxt, (rcv + 21) & MASK32)
    bench.expect("FIN received", bench.view(conn).fin_received, 1)
    bench.expect("fin event", bench.out.events["fin"], 1)
    rcv = bench.view(conn).rcv_nxt
    # Retransmitted FIN, then data after it
    await bench.send(conn, seq=rcv - 21, flags=TCP_ACK | TCP_FIN, payload=20)
    bench.expect("rcv_nxt after an old FIN", bench.view(conn).rcv_nxt, rcv)
    await bench.step(summary=bench.segment(conn, seq=rcv, payload=30))
    second = await bench.step()
    bench.expect("delivery after a FIN", second.decision["deliver"], 0)
    bench.expect("rcv_nxt after data following a FIN", bench.view(conn).rcv_nxt, rcv)
    bench.expect("pending ACK after data following a FIN", bench.view(conn).pending_ack, 1)
    # FIN without data on another connection
    other = 2 % bench.count
    await bench.open(other)
    rcv = bench.view(other).rcv_nxt
    await bench.send(other, seq=rcv, flags=TCP_ACK | TCP_FIN)
    bench.expect("rcv_nxt after an empty FIN", bench.view(other).rcv_nxt, (rcv + 1) & MASK32)
    bench.finish()


@cocotb.test()
async def drain_and_abort(dut):
    """A draining connection closes at its first tick with an empty send buffer; ABORT closes at
    once; a frame end of the old generation after a reopen changes nothing."""
    bench = await start(dut, "drain", timeout=50)
    conn = bench.count - 2
    await bench.open(conn)
    await bench.send_message(conn, 40)
    await bench.step(command=dict(kind=DRAIN, conn=conn))
    bench.expect("draining", bench.view(conn).state, DRAINING)
    await bench.steps(2 * TICK_CYCLES)
    bench.expect("still draining with a message held", bench.view(conn).state, DRAINING)
    await bench.send(conn, ack=bench.view(conn).snd_nxt)
    bench.empty[conn] = 1
    tick_at = bench.cycle + bench.next_tick(conn) + 1
    await bench.until(lambda: bench.out.close[conn], TICK_CYCLES + 2, "drain end")
    bench.expect("drain end cycle", bench.cycle, tick_at)
    bench.expect("close reason", bench.out.close_reason[conn], CLOSE_DRAINED)
    bench.expect("state after the drain", bench.view(conn).state, CLOSED)
    bench.expect("drained event", bench.out.events["drained"], 1)
    bench.empty[conn] = 0

    # Abort with a frame in flight, reopen, then the old frame ends
    await bench.open(conn)
    old_generation = bench.view(conn).generation
    await bench.send_message(conn, 64)
    await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=32))
    await bench.step(command=dict(kind=ABORT, conn=conn))
    bench.expect("close at the abort", bench.out.close[conn], 1)
    bench.expect("close reason", bench.out.close_reason[conn], CLOSE_ABORT)
    bench.expect("timer stopped by the abort", bench.view(conn).timer_running, 0)
    await bench.open(conn)
    nxt = bench.view(conn).snd_nxt
    await bench.step(frame_done=dict(kind=FRAME_MESSAGE, conn=conn, length=32, good=1,
                                     generation=old_generation))
    bench.expect("snd_nxt after an old frame end", bench.view(conn).snd_nxt, nxt)
    bench.expect("timer after an old frame end", bench.view(conn).timer_running, 0)
    await bench.send_message(conn, 16)
    bench.expect("snd_nxt after a frame end of the new generation", bench.view(conn).snd_nxt, (nxt + 16) & MASK32)
    # An ABORT in a segment's second cycle leaves its writes undone
    rcv = bench.view(conn).rcv_nxt
    await bench.step(summary=bench.segment(conn, payload=20, ack=bench.view(conn).snd_nxt))
    await bench.step(command=dict(kind=ABORT, conn=conn))
    bench.expect("rcv_nxt after a segment cut by an ABORT", bench.view(conn).rcv_nxt, rcv)
    bench.expect("no release for a segment cut by an ABORT", bench.out.release, None)
    await bench.open(conn)
    await bench.send_message(conn, 16)

    # A DRAIN in the cycle of the tick with an empty buffer ends the drain at once
    bench.empty[conn] = 1
    while bench.next_tick(conn) != 0:
        await bench.step()
    await bench.step(command=dict(kind=DRAIN, conn=conn))
    bench.expect("drain ended in the command's tick", bench.out.close[conn], 1)
    bench.finish()


@cocotb.test()
async def ack_meets_frame_end(dut):
    """An ACK of everything sent, applied in the cycle of the next message's good end, restarts the
    timer, because snd_nxt is taken after that end. The timer then covers the new message."""
    bench = await start(dut, "ack_end", timeout=3, backoff_limit=2, retry_limit=4)
    conn = 2 % bench.count
    await bench.open(conn)
    await bench.send_message(conn, 64)
    first_end = bench.view(conn).snd_nxt
    rcv = bench.view(conn).rcv_nxt
    generation = bench.view(conn).generation
    await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=48))
    await bench.step()
    # The summary's writes land in the next cycle, with the frame end
    await bench.step(summary=bench.segment(conn, ack=first_end))
    await bench.step(frame_done=dict(kind=FRAME_MESSAGE, conn=conn, length=48, good=1, ack=rcv,
                                     generation=generation))
    bench.expect("acked event", bench.out.events["acked"], 1)
    bench.expect("snd_una after the ACK", bench.seen[conn]["snd_una"], first_end)
    bench.expect("snd_nxt after the frame end", bench.seen[conn]["snd_nxt"], (first_end + 48) & MASK32)
    bench.expect("timer after an ACK and a message end in one cycle", bench.seen[conn]["timer_running"], 1)
    bench.expect("ticks after the restart", bench.seen[conn]["timer_ticks"], timeout_ticks(3, 0))
    await bench.until(lambda: bench.out.retransmit_start[conn], 4 * TICK_CYCLES, "expiry")
    bench.expect("go-back over the message that ended with the ACK", bench.out.retransmit_single[conn], 0)
    bench.expect("recover point", bench.seen[conn]["recover"], (first_end + 48) & MASK32)

    # The same meeting in the expiry tick: the ACK wins and the timer restarts
    await bench.send(conn, ack=bench.view(conn).snd_nxt)
    bench.expect("timer stopped by the full ACK", bench.view(conn).timer_running, 0)
    await bench.send_message(conn, 32)
    second_end = bench.view(conn).snd_nxt
    await bench.until(lambda: bench.view(conn).timer_ticks == 1 and bench.next_tick(conn) > 8, 4 * TICK_CYCLES,
                      "last tick")
    await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=16))
    while bench.next_tick(conn) != 1:
        await bench.step()
    await bench.step(summary=bench.segment(conn, ack=second_end))
    await bench.step(frame_done=dict(kind=FRAME_MESSAGE, conn=conn, length=16, good=1, ack=rcv,
                                     generation=generation))
    bench.expect("no go-back when the ACK meets the expiry", bench.out.retransmit_start[conn], 0)
    bench.expect("timeout event", bench.out.events["timeout"], 0)
    bench.expect("timer restarted in the expiry tick", bench.seen[conn]["timer_running"], 1)
    bench.expect("ticks after the restart in the tick", bench.seen[conn]["timer_ticks"], timeout_ticks(3, 0))
    bench.finish()


@cocotb.test()
async def owed_ack(dut):
    """An aborted frame that leaves the pending ACK set makes the ACK owed until a good frame end. A segment
    written in the cycle of the abort counts, one a cycle later does not, and a close or an OPEN clears it."""
    bench = await start(dut, "owed_ack")
    conn = 1 % bench.count
    await bench.open(conn)
    generation = bench.view(conn).generation

    def aborted():
        return dict(kind=FRAME_MESSAGE, conn=conn, length=32, good=0, dropped=0, ack=bench.view(conn).rcv_nxt,
                    generation=generation)

    def pure_ack(ack_offset=0):
        return dict(kind=FRAME_ACK, conn=conn, good=1, ack=(bench.view(conn).rcv_nxt + ack_offset) & MASK32,
                    generation=generation)

    async def abort_message(summary=None):
        await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=32))
        await bench.step(summary=summary)
        await bench.step(frame_done=aborted())

    # Aborted with the pending ACK set: owed, kept by another abort, ended by a good pure ACK
    await bench.send(conn, payload=20)
    bench.expect("pending ACK after data", bench.seen[conn]["pending_ack"], 1)
    await abort_message()
    bench.expect("ACK owed after the aborted frame", bench.seen[conn]["ack_owed"], 1)
    await abort_message()
    bench.expect("ACK owed after a second abort", bench.seen[conn]["ack_owed"], 1)
    await bench.step(frame_done=pure_ack())
    bench.expect("ACK owed after a good pure ACK", bench.seen[conn]["ack_owed"], 0)
    bench.expect("pending ACK after a good pure ACK", bench.seen[conn]["pending_ack"], 0)

    # Aborted with nothing pending: nothing owed
    await abort_message()
    bench.expect("ACK owed after an abort with nothing pending", bench.seen[conn]["ack_owed"], 0)

    # A segment's writes land in the cycle after its summary, here with the abort
    await abort_message(summary=bench.segment(conn, payload=5))
    bench.expect("ACK owed by a segment written with the abort", bench.seen[conn]["ack_owed"], 1)
    await bench.step(frame_done=pure_ack())
    bench.expect("ACK owed after the good end", bench.seen[conn]["ack_owed"], 0)
    await abort_message()
    await bench.send(conn, payload=5)
    bench.expect("ACK owed by a segment after the abort", bench.seen[conn]["ack_owed"], 0)
    bench.expect("pending ACK set by that segment", bench.seen[conn]["pending_ack"], 1)

    # A good frame end with an older acknowledgement ends the debt but not the pending ACK
    await abort_message()
    bench.expect("ACK owed again", bench.seen[conn]["ack_owed"], 1)
    await bench.step(frame_done=pure_ack(-1))
    bench.expect("ACK owed after a good end with an older ACK", bench.seen[conn]["ack_owed"], 0)
    bench.expect("pending ACK after a good end with an older ACK", bench.seen[conn]["pending_ack"], 1)

    # A close and an OPEN clear it
    await abort_message()
    bench.expect("ACK owed before the abort", bench.seen[conn]["ack_owed"], 1)
    await bench.step(command=dict(kind=ABORT, conn=conn, snd_nxt=0, rcv_nxt=0, snd_window=0, snd_scale=0))
    bench.expect("ACK owed after ABORT", bench.seen[conn]["ack_owed"], 0)
    await bench.open(conn)
    bench.expect("ACK owed after OPEN", bench.seen[conn]["ack_owed"], 0)
    bench.finish()


@cocotb.test()
async def drain_waits_for_ack(dut):
    """A draining connection with an empty send buffer closes only at a tick with its pending ACK
    clear; a segment applied in the tick holds the drain too."""
    bench = await start(dut, "drain_ack", timeout=50)
    conn = 1
    await bench.open(conn)
    bench.empty[conn] = 1
    await bench.send(conn, payload=10)
    bench.expect("pending ACK after peer data", bench.view(conn).pending_ack, 1)
    await bench.step(command=dict(kind=DRAIN, conn=conn))
    closes = 0
    for _ in range(2 * TICK_CYCLES):
        await bench.step()
        closes += bench.out.close[conn]
    bench.expect("closes with an ACK pending", closes, 0)
    bench.expect("draining with an ACK pending", bench.seen[conn]["state"], DRAINING)
    await bench.step(frame_done=dict(kind=FRAME_ACK, conn=conn, good=1, ack=bench.view(conn).rcv_nxt,
                                     generation=bench.view(conn).generation))
    bench.expect("pending ACK cleared", bench.seen[conn]["pending_ack"], 0)
    tick_at = bench.cycle + bench.next_tick(conn) + 1
    await bench.until(lambda: bench.out.close[conn], TICK_CYCLES + 2, "drain end")
    bench.expect("drain end cycle", bench.cycle, tick_at)
    bench.expect("close reason", bench.out.close_reason[conn], CLOSE_DRAINED)
    bench.expect("drained event", bench.out.events["drained"], 1)
    bench.expect("state after the drain", bench.seen[conn]["state"], CLOSED)

    # A data segment whose writes land in the tick keeps the drain going
    await bench.open(conn)
    await bench.step(command=dict(kind=DRAIN, conn=conn))
    while bench.next_tick(conn) != 1:
        await bench.step()
    await bench.step(summary=bench.segment(conn, payload=5))
    await bench.step()
    bench.expect("close in the tick of a data segment", bench.out.close[conn], 0)
    bench.expect("draining after the segment", bench.seen[conn]["state"], DRAINING)
    bench.expect("pending ACK after the segment", bench.seen[conn]["pending_ack"], 1)
    await bench.step(frame_done=dict(kind=FRAME_ACK, conn=conn, good=1, ack=bench.view(conn).rcv_nxt,
                                     generation=bench.view(conn).generation))
    await bench.until(lambda: bench.out.close[conn], TICK_CYCLES + 2, "drain end")
    bench.expect("close reason", bench.out.close_reason[conn], CLOSE_DRAINED)
    bench.empty[conn] = 0
    bench.finish()


@cocotb.test()
async def segment_meets_tick_close(dut):
    """A segment whose second cycle falls in or after the tick of a failure or a drain end has no
    effect: no delivery, no rcv_nxt or window change, no counts. One a cycle earlier is applied
    whole. A segment that sets the pending ACK in the tick holds the drain instead."""
    bench = await start(dut, "tick_close", timeout=1, backoff_limit=0, retry_limit=0)
    conn = 1

    async def meet(distance, **segment):
        """Summary `distance` cycles before the tick; returns the decision and the counts."""
        while bench.next_tick(conn) != distance:
            await bench.step()
        rcv = bench.view(conn).rcv_nxt
        await bench.step(summary=bench.segment(conn, **segment))
        second = await bench.step()
        delivered = second.events["delivered"]
        await bench.steps(3)
        return second.decision, delivered, rcv

    # Failure at the retry limit
    for distance, applied in ((2, True), (1, False), (0, False)):
        await bench.open(conn)
        while bench.next_tick(conn) < 20:
            await bench.step()
        await bench.send_message(conn, 32)
        decision, delivered, rcv = await meet(distance, payload=20)
        what = f"a segment {distance} cycles before a failing tick"
        bench.expect(f"state after {what}", bench.seen[conn]["state"], FAILED)
        bench.expect(f"delivery of {what}", decision["deliver"], int(applied))
        bench.expect(f"delivered count of {what}", delivered, int(applied))
        bench.expect(f"rcv_nxt after {what}", bench.seen[conn]["rcv_nxt"], (rcv + 20 * applied) & MASK32)

    # Drain end with an empty send buffer
    bench.empty[conn] = 1
    cases = ((0, dict(payload=20), False, CLOSED), (1, dict(payload=20), True, DRAINING),
             (1, dict(window=77), False, CLOSED))
    for distance, segment, applied, state in cases:
        await bench.open(conn)
        while bench.next_tick(conn) < 20:
            await bench.step()
        await bench.step(command=dict(kind=DRAIN, conn=conn))
        wnd = bench.view(conn).snd_wnd
        decision, delivered, rcv = await meet(distance, **segment)
        what = f"a segment {distance} cycles before a drain tick"
        bench.expect(f"state after {what}", bench.seen[conn]["state"], state)
        if "payload" in segment:
            bench.expect(f"delivery of {what}", decision["deliver"], int(applied))
            bench.expect(f"delivered count of {what}", delivered, int(applied))
            bench.expect(f"rcv_nxt after {what}", bench.seen[conn]["rcv_nxt"], (rcv + 20 * applied) & MASK32)
        else:
            bench.expect(f"snd_wnd after {what}", bench.seen[conn]["snd_wnd"], 77 if applied else wnd)
        if state == DRAINING:
            bench.expect(f"pending ACK after {what}", bench.seen[conn]["pending_ack"], 1)
            await bench.step(command=dict(kind=ABORT, conn=conn))
    bench.empty[conn] = 0
    bench.finish()


@cocotb.test()
async def stale_events(dut):
    """A stale summary has no effect, and a stored one is not delivered; a stale frame end changes
    no sequence field, pending ACK or timer."""
    bench = await start(dut, "stale", timeout=50)
    conn = 3 % bench.count
    await bench.open(conn)
    await bench.send_message(conn, 64)
    await bench.send_message(conn, 32)
    before = bench.view(conn).view()
    una = before["snd_una"]
    rcv = before["rcv_nxt"]
    fields = ("snd_una", "snd_nxt", "snd_gnt", "rcv_nxt", "snd_wnd", "pending_ack", "fin_received", "dup_count",
              "state", "timer_running", "go_back", "retries", "backoff")

    def unchanged(what):
        for name in fields:
            bench.expect(f"{name} after {what}", bench.seen[conn][name], before[name])

    async def stale(what, **segment):
        summary = dict(bench.segment(conn, **segment), stale=1)
        first = await bench.step(summary=summary)
        second = await bench.step()
        for name, value in first.events.items():
            bench.expect(f"{name} event in the cycle of {what}", value, 0)
        for name, value in second.events.items():
            bench.expect(f"{name} event after {what}", value, 0)
        bench.expect(f"release after {what}", second.release, None)
        bench.expect(f"retransmission after {what}", second.retransmit_start[conn], 0)
        return second

    second = await stale("data with an advancing ACK and FIN", ack=una + 64, window=100, payload=40,
                        flags=TCP_ACK | TCP_PSH | TCP_FIN)
    bench.expect("decision of a stale stored segment", second.decision, dict(deliver=0, conn=conn, skip=0, bytes=40))
    await bench.step()
    unchanged("a stale data segment")
    await stale("a trimmed segment", seq=rcv - 4, payload=20)
    await stale("an out-of-order segment", seq=rcv + 100, payload=20)
    await stale("an ACK above snd_nxt", ack=bench.view(conn).snd_nxt + 10)
    await stale("a RST at rcv_nxt", flags=TCP_RST | TCP_ACK)
    await stale("a RST in the window", seq=rcv + 1, flags=TCP_RST)
    await stale("a SYN", flags=TCP_SYN | TCP_ACK)
    for index in range(3):
        await stale(f"duplicate ACK {index + 1}")
    await bench.step()
    unchanged("stale segments")

    # Stale frame ends: a good message end, an aborted one, and a pure ACK with the pending ACK set
    await bench.send(conn, payload=8)
    before = bench.view(conn).view()
    bench.expect("pending ACK before the stale ends", before["pending_ack"], 1)
    generation = before["generation"]
    await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=24))
    await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=12))
    before = bench.view(conn).view()
    for good in (1, 0):
        await bench.step(frame_done=dict(kind=FRAME_MESSAGE, conn=conn, length=24 if good else 12, good=good,
                                         ack=before["rcv_nxt"], generation=generation, stale=1))
    await bench.step(frame_done=dict(kind=FRAME_ACK, conn=conn, good=1, ack=before["rcv_nxt"],
                                     generation=generation, stale=1))
    await bench.step()
    unchanged("stale frame ends")

    # With everything acknowledged the timer is stopped, and a stale good end does not start it
    await bench.send(conn, ack=bench.view(conn).snd_nxt)
    bench.expect("timer after the full ACK", bench.view(conn).timer_running, 0)
    await bench.step(grant=dict(kind=FRAME_MESSAGE, conn=conn, length=20))
    before = bench.view(conn).view()
    await bench.step(frame_done=dict(kind=FRAME_MESSAGE, conn=conn, length=20, good=1, ack=before["rcv_nxt"],
                                     generation=generation, stale=1))
    await bench.step()
    unchanged("a stale frame end with the timer stopped")
    bench.finish()


class RandomTraffic:
    """Random commands, frames and segments that keep to the rules of the other units."""

    def __init__(self, bench):
        self.bench = bench
        self.rng = bench.rng
        self.in_flight = [[] for _ in range(bench.count)]  # message lengths granted, not ended
        self.silent_peer = False  # the peer acknowledges nothing new, so timers run out

    def pick(self):
        # Most traffic goes to a few connections, so duplicate ACKs gather on one of them
        return self.rng.randrange(self.bench.count if self.rng.random() < 0.2 else min(self.bench.count, 4))

    def command(self):
        bench, rng = self.bench, self.rng
        conn = self.pick()
        state = bench.view(conn).state
        if state not in LIVE:
            if rng.random() < 0.5:
                self.in_flight[conn].clear()
                return bench.open_command(conn, scale=rng.choice((0, 2)), window=rng.choice((0, 200, 8192)))
            return None
        if state == ESTABLISHED and rng.random() < 0.4:
            return dict(kind=DRAIN, conn=conn)
        return dict(kind=ABORT, conn=conn)

    def frames(self):
        bench, rng = self.bench, self.rng
        conn = self.pick()
        view = bench.view(conn)
        events = {}
        if view.state not in LIVE:
            return events
        flight = self.in_flight[conn]
        choice = rng.random()
        if choice < 0.3 and not flight:
            length = rng.randrange(1, 257)
            flight.append(length)
            events["grant"] = dict(kind=FRAME_MESSAGE, conn=conn, length=length)
        elif choice < 0.6 and flight:
            length = flight.pop(0)
            outcome = rng.random()
            events["frame_done"] = dict(kind=FRAME_MESSAGE, conn=conn, length=length, good=int(outcome < 0.8),
                                        dropped=int(0.9 <= outcome), ack=view.rcv_nxt if rng.random() < 0.7 else 0,
                                        generation=view.generation)
            if outcome >= 0.9:
                events["rollback"] = None
        elif choice < 0.65 and view.probe:
            events["grant"] = dict(kind=FRAME_PROBE, conn=conn, length=0)
        elif choice < 0.7:
            events["grant"] = dict(kind=rng.choice((FRAME_ACK, FRAME_RETRANSMIT)), conn=conn, length=0)
        elif choice < 0.75:
            events["frame_done"] = dict(kind=FRAME_ACK, conn=conn, good=1, ack=view.rcv_nxt,
                                        generation=view.generation ^ rng.choice((0, 0, 1)))
        if "frame_done" in events:
            events["frame_done"]["stale"] = int(rng.random() < 0.03)
        return events

    def summary(self):
        bench, rng = self.bench, self.rng
        conn = self.pick()
        view = bench.view(conn)
        span = (view.snd_nxt - view.snd_una) & MASK32
        ack = rng.choice((view.snd_una, view.snd_una, view.snd_nxt, view.snd_una + rng.randrange(span + 1),
                          view.snd_nxt + rng.randrange(1, 100), view.snd_una - rng.randrange(1, 100)))
        if self.silent_peer:
            ack = view.snd_una - rng.randrange(2)
        payload = rng.choice((0, 0, 0, rng.randrange(1, 64), rng.randrange(1, 1461)))
        seq = rng.choice((view.rcv_nxt, view.rcv_nxt, view.rcv_nxt - rng.randrange(1, 80),
                          view.rcv_nxt + rng.randrange(1, 3000), view.wl1))
        flags = TCP_ACK
        if rng.random() < 0.08:
            flags |= TCP_FIN
        if rng.random() < 0.03:
            flags |= TCP_SYN
        if rng.random() < (0.0 if self.silent_peer else 0.04):
            flags |= TCP_RST
        if rng.random() < 0.05:
            flags &= ~TCP_ACK
        window = view.snd_wnd >> view.scale if rng.random() < 0.7 else rng.randrange(0, 4096)
        summary = bench.segment(conn, seq=seq, ack=ack, window=window & 0xFFFF, flags=flags, payload=payload,
                                stored=rng.random() < 0.9, good=rng.random() < 0.95)
        summary["stale"] = int(rng.random() < 0.03)
        return summary


@cocotb.test()
async def random_traffic(dut):
    """Random mix of commands, frames, segments and heads, every output checked each cycle."""
    bench = await start(dut, "random", timeout=1, backoff_limit=2, retry_limit=3)
    traffic = RandomTraffic(bench)
    rng = bench.rng
    cycles = int(os.environ.get("PRG_CYCLES", "40000"))
    for cycle in range(cycles):
        if cycle % 5000 == 0:
            bench.config = dict(timeout=rng.choice((1, 2, 3)), backoff_limit=rng.randrange(4),
                                retry_limit=rng.randrange(1, 6))
            traffic.silent_peer = cycle % 10000 != 0
        for conn in range(bench.count):
            if rng.random() < 0.01:
                bench.empty[conn] ^= 1
            if rng.random() < 0.01:
                bench.heads[conn] = dict(valid=rng.random() < 0.7, complete=rng.random() < 0.8,
                                         dropped=rng.random() < 0.1, length=rng.randrange(1, 257))
            if rng.random() < 0.005:
                bench.rcv_window[conn] = rng.choice((0, 100, 5000, 65535))
        command = traffic.command() if rng.random() < (0.0005 if traffic.silent_peer else 0.004) else None
        events = traffic.frames() if rng.random() < 0.3 else {}
        rollback = None
        if "rollback" in events:
            del events["rollback"]
            frame = events.pop("frame_done")
            rollback = dict(conn=frame["conn"], length=frame["length"])
        summary = traffic.summary() if not bench.summary_before and rng.random() < 0.3 else None
        await bench.step(command=command, rollback=rollback, summary=summary, **events)
    dut._log.info(f"events {bench.seen_events}, closes by reason {bench.seen_closes}")
    for name, value in bench.seen_events.items():
        bench.expect(f"random cycles with event {name} reached", value > 0, True)
    for reason, value in enumerate(bench.seen_closes):
        bench.expect(f"random closes with reason {reason} reached", value > 0, True)
    bench.finish()


TESTS = ["timer_backoff_failure", "ack_meets_expiry", "duplicate_acks", "window_probe", "rst_and_syn", "fin",
         "drain_and_abort", "ack_meets_frame_end", "owed_ack", "drain_waits_for_ack", "segment_meets_tick_close",
         "stale_events", "random_traffic"]
CONFIGS = {
    "small": dict(CONNECTIONS=4),
    "default": dict(CONNECTIONS=8),
    "large": dict(CONNECTIONS=32),
}


def main():
    import argparse

    from cocotb_tools.runner import get_results, get_runner

    here = Path(__file__).resolve().parent
    root = here.parents[2]
    parser = argparse.ArgumentParser(description="Unit testbench of the connection table")
    parser.add_argument("build", nargs="?", default=str(root / "build" / "oe_unit" / "conn"))
    parser.add_argument("--config", choices=sorted(CONFIGS), action="append")
    parser.add_argument("--test", action="append")
    parser.add_argument("--seed", type=int, default=20261221)
    parser.add_argument("--rtl", default=str(root / "rtl"))
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    args = parser.parse_args()
    rtl = Path(args.rtl).resolve()
    sources = [rtl / "prg_oe_pkg.sv", rtl / "prg_oe_conn_timer.sv", rtl / "prg_oe_conn.sv",
               here / "prg_oe_conn_tb.sv"]
    outcome = []
    for config_name in args.config or list(CONFIGS):
        params = CONFIGS[config_name]
        build_dir = Path(args.build).resolve() / config_name
        runner = get_runner("verilator")
        try:
            runner.build(sources=sources, includes=[rtl], hdl_toplevel="prg_oe_conn_tb", parameters=params,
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
                runner.test(test_module="test_conn", hdl_toplevel="prg_oe_conn_tb", testcase=test,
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
        print(f"{config_name:8} {test:22} {state}")
    passed = sum(state == "pass" for *_, state in outcome)
    print(f"{passed} passed, {len(outcome) - passed} failed")
    return 0 if passed == len(outcome) else 1


if __name__ == "__main__":
    sys.path.insert(0, str(Path(__file__).resolve().parent))
    sys.exit(main())
