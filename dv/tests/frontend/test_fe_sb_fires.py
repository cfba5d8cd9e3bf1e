"""Proves that the band-word scoreboard fires: one bit of one word the model expects is flipped
on its way to the scoreboard, which must report that word (the runner checks the message)."""

import pyuvm

from env.fe.fe_test_base import FeTestBase, fe_args
from env.rf.rf_stimulus import composite_codes

PLANTED_WORD = 10


@pyuvm.test(expect_fail=True)
class FeScoreboardFiresTest(FeTestBase):
    """A short stream on band 0 with one expected word altered."""

    WATCHDOG_CYCLES = 1_000_000

    async def run_body(self):
        sb = self.env.sb[0]
        expect = sb.expect

        def corrupt(words, min_words=None):
            words = [int(w) for w in words]
            words[PLANTED_WORD] ^= 1 << 3
            expect(words, min_words)

        sb.expect = corrupt
        bits = self.cfg["port_sample_bits"]
        i_codes, q_codes = composite_codes(41, 3000, 2, bits)
        await self.start_and_play(0, 0, fe_args(decim=1), i_codes, q_codes)
        await self.drain()
