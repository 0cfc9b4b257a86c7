import cocotb

from model.registers import Counter, Reg
from tb.env import Env, budget_ns

BUDGET_CYCLES = 20000


@cocotb.test(timeout_time=budget_ns(BUDGET_CYCLES), timeout_unit="ns")
async def smoke(dut):
    env = Env(dut, seed=3)
    await env.start(connections=1)
    env.verdicts.policy = lambda index: (index != 1, 12)
    env.start_peer()
    peer = env.peer.conns[0]

    env.send_message(0, env.random_payload(64))
    env.send_message(0, env.random_payload(5))
    env.send_message(0, env.random_payload(64), spec=True)
    env.send_message(0, env.random_payload(200), spec=True)
    env.send_message(0, env.random_payload(256))
    env.receive(env.peer.data_segment(peer, 100))
    await env.quiesce()
    env.receive(env.peer.data_segment(peer, 1000))
    env.send_message(0, env.random_payload(17), spec=True)
    await env.quiesce()
    await env.write_ok(Reg.IP_CONFIG, 0x5A07)
    env.send_message(0, env.random_payload(33))
    await env.quiesce()
    await env.check_registers()

    counters = env.model.counters
    assert counters[Counter.MSG_ACCEPTED] == 7, "smoke stimulus did not send seven messages"
    assert counters[Counter.MSG_CANCELLED] == 1, "the second speculative message was not cancelled"
    assert len(peer.accepted) == 64 + 5 + 64 + 256 + 17 + 33, "the peer did not take every passed message"
    assert env.app_bytes.get(0) == bytes(peer.stream), "the app stream did not carry the peer's bytes"
    env.finish()
