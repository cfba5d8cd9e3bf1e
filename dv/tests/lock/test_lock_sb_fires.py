"""Proves that the lock scoreboard fires: the random traffic of test_lock_random with the
model's copy of every channel's cn0_ofs one unit larger than the value written to the design.
The first C/N0 estimate must be reported as a mismatch (the runner checks the message)."""

import pyuvm

from test_lock_random import LockRandomTest


@pyuvm.test(expect_fail=True)
class LockSbFiresTest(LockRandomTest):
    SEED = 15

    async def program(self, chan, **prm):
        await super().program(chan, **prm)
        self.model.params[chan]["cn0_ofs"] += 1
