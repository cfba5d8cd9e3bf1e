"""Proves that the loop scoreboard fires: the random traffic of test_loop_random, with the
model's copy of one coefficient (W of every set, the conversion of the commanded advance into
NCO words) one unit larger than the design's. The first update that uses it must be reported
as a mismatch (the runner checks the message)."""

import pyuvm

from acg_model import loop
from test_loop_random import LoopRandomTest


@pyuvm.test(expect_fail=True)
class LoopSbFiresTest(LoopRandomTest):
    SEED = 5

    async def program(self, sets, channels):
        await super().program(sets, channels)
        for s in range(self.engine.loop_sets):
            mant, shift = self.engine.coefs[s][loop.W]
            self.engine.coefs[s][loop.W] = (mant + 1 if mant < 0xFFFF else mant - 1, shift)
