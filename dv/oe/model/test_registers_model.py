import unittest

from model.registers import (
    LIVE_STATES,
    Opcode,
    Resp,
    State,
    command_response,
    setup_response,
)

CONNECTIONS = 8


class CommandRules(unittest.TestCase):
    def test_open(self):
        for state in State:
            resp, after = command_response(Opcode.OPEN, 3, CONNECTIONS, state)
            if state in LIVE_STATES:
                self.assertEqual((resp, after), (Resp.SLVERR, state))
            else:
                self.assertEqual((resp, after), (Resp.OKAY, State.ESTABLISHED))

    def test_open_above_connections(self):
        for c in (CONNECTIONS, 31):
            self.assertEqual(command_response(Opcode.OPEN, c, CONNECTIONS, None), (Resp.SLVERR, None))

    def test_drain(self):
        for state in State:
            resp, after = command_response(Opcode.DRAIN, 0, CONNECTIONS, state)
            if state == State.ESTABLISHED:
                self.assertEqual((resp, after), (Resp.OKAY, State.DRAINING))
            else:
                self.assertEqual((resp, after), (Resp.SLVERR, state))

    def test_abort(self):
        for state in State:
            resp, after = command_response(Opcode.ABORT, 0, CONNECTIONS, state)
            if state in LIVE_STATES:
                self.assertEqual((resp, after), (Resp.OKAY, State.CLOSED))
            else:
                self.assertEqual((resp, after), (Resp.SLVERR, state))

    def test_counter_clear_and_unknown_opcodes(self):
        self.assertEqual(command_response(Opcode.COUNTER_CLEAR, 0, CONNECTIONS, State.CLOSED), (Resp.OKAY, State.CLOSED))
        for opcode in (0, 5, 15):
            self.assertEqual(command_response(opcode, 0, CONNECTIONS, State.ESTABLISHED), (Resp.SLVERR, State.ESTABLISHED))

    def test_pairs_see_the_first_effect(self):
        pairs = {
            (Opcode.OPEN, Opcode.DRAIN): (State.CLOSED, State.DRAINING),
            (Opcode.OPEN, Opcode.ABORT): (State.CLOSED, State.CLOSED),
            (Opcode.DRAIN, Opcode.ABORT): (State.ESTABLISHED, State.CLOSED),
            (Opcode.ABORT, Opcode.OPEN): (State.ESTABLISHED, State.ESTABLISHED),
        }
        for (first, second), (before, final) in pairs.items():
            resp, state = command_response(first, 1, CONNECTIONS, before)
            self.assertEqual(resp, Resp.OKAY)
            resp, state = command_response(second, 1, CONNECTIONS, state)
            self.assertEqual((resp, state), (Resp.OKAY, final))

    def test_setup(self):
        for state in State:
            expected = Resp.SLVERR if state in LIVE_STATES else Resp.OKAY
            self.assertEqual(setup_response(state), expected)


if __name__ == "__main__":
    unittest.main()
