"""Compare of the account and global token buckets with the model around every commit and at the end of a test."""

BUCKET_W = 16
WINDOW_W = 48


def unpack_bucket(value):
    """(level, last window) of a bucket_t, level in the high bits."""
    return value >> WINDOW_W & ((1 << BUCKET_W) - 1), value & ((1 << WINDOW_W) - 1)


class BucketCompare:
    """Keeps the bucket state that the model's commit records imply and compares the gate's registers with it.

    A passing order that commits in cycle c writes its account's bucket and the global bucket at the edge
    that ends c. In cycle c both still hold the old values, and in cycle c + 1 every bucket must equal the
    model's state, which also catches a write to the wrong account or a write without a commit. A write after
    the last commit of a test is caught by the compare at its end.
    """

    def __init__(self, dut, accounts, error):
        self.accounts = accounts
        self.error = error

        # OBSERVATION POINTS
        self.account_buckets = dut.u_rate.account_bucket_r
        self.global_bucket = dut.u_rate.global_bucket_r
        if len(self.account_buckets) != accounts:
            raise AssertionError(f"account_bucket_r has {len(self.account_buckets)} entries for {accounts} accounts")

        self.expected = [(0, 0)] * accounts
        self.expected_global = (0, 0)
        self.before = None  # (account, its bucket, global bucket) from before the latest bucket write
        self.compares = 0
        self.writes = 0
        self.held = 0
        self.stalled = 0  # writes whose cycle is not a ready cycle
        self.end_compares = 0
        self.end_drained = 0
        self.end_beside_write = 0  # end compares made in the cycle of a bucket write

    def reset(self):
        self.expected = [(0, 0)] * self.accounts
        self.expected_global = (0, 0)
        self.before = None

    # COMMIT CYCLE

    def before_write(self, record):
        """In the commit cycle a passing order's buckets must still hold the values from before its write."""
        if record.account_bucket is None:
            return
        account = record.event.fields.account
        self.held += 1
        wrong = self._differences([account])
        if wrong:
            self.error(record, "buckets in the commit cycle, before the write: " + ", ".join(wrong))

    def expect(self, record):
        if record.account_bucket is None:
            return
        account = record.event.fields.account
        self.before = (account, self.expected[account], self.expected_global)
        self.expected[account] = record.account_bucket
        self.expected_global = record.global_bucket

    # WRITE CYCLE

    def after_write(self, record, advance):
        self.compares += 1
        self.writes += record.account_bucket is not None
        self.stalled += record.account_bucket is not None and not advance
        wrong = self._differences(range(self.accounts))
        if wrong:
            written = "expected a write" if record.account_bucket is not None else "expected no write"
            self.error(record, f"buckets in the cycle after the commit ({written}): " + ", ".join(wrong))

    # END OF TEST

    def final(self, model, last_commit):
        """Every bucket against the model's own bucket state, once the test has ended.

        Nothing but a passing commit and reset writes a bucket, so the registers must equal the state the model
        reached in its last sampled cycle. When that cycle committed a passing order, the test can end before or
        after the edge that writes it, so the state from before that commit is accepted too, for all buckets
        together. That write is the one the monitor leaves unchecked at the end.
        """
        self.end_compares += 1
        self.end_drained += model.quiet()
        state = ([model.buckets.get(account, (0, 0)) for account in range(self.accounts)], model.global_bucket)
        accepted = [state]
        if last_commit is not None and last_commit.account_bucket is not None:
            account, account_before, global_before = self.before
            buckets = state[0][:]
            buckets[account] = account_before
            accepted.append((buckets, global_before))
            self.end_beside_write += 1
        seen = ([self._read_account(account) for account in range(self.accounts)], self._read_global())
        if seen in accepted:
            return
        wrong = min((self._state_differences(expected, seen) for expected in accepted), key=len)
        model.error("bucket compare at the end of the test: " + ", ".join(wrong))

    def _state_differences(self, expected, seen):
        wrong = [f"account {account} {self._show(expected[0][account], seen[0][account])}"
                 for account in range(self.accounts) if seen[0][account] != expected[0][account]]
        if seen[1] != expected[1]:
            wrong.append(f"global {self._show(expected[1], seen[1])}")
        return wrong

    def _differences(self, accounts):
        wrong = []
        for account in accounts:
            seen = self._read_account(account)
            if seen != self.expected[account]:
                wrong.append(f"account {account} {self._show(self.expected[account], seen)}")
        seen = self._read_global()
        if seen != self.expected_global:
            wrong.append(f"global {self._show(self.expected_global, seen)}")
        return wrong

    # SIGNALS

    def _read_account(self, account):
        return unpack_bucket(int(self.account_buckets[account].value))

    def _read_global(self):
        return unpack_bucket(int(self.global_bucket.value))

    @staticmethod
    def _show(expected, seen):
        return f"expected level {expected[0]} last {expected[1]}, seen level {seen[0]} last {seen[1]}"
