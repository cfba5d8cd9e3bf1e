"""Proves that the read checker of the sample-buffer driver fires: after the words are written,
one sample of the driver's record of what was written is altered, and a read covering it must
be reported as a mismatch (the runner checks the message)."""

import pyuvm

from env.sbuf.sbuf_test_base import SbufTestBase

PLANTED_SAMPLE = 1000


@pyuvm.test(expect_fail=True)
class SbufDriverFiresTest(SbufTestBase):
    """One burst over a sample the checker remembers wrongly."""

    WATCHDOG_CYCLES = 100_000
    SEED = 11

    async def run_body(self):
        self.drv.start_band()
        self.drv.queue_words(self.random_words(512))
        await self.wait_written(512)
        self.drv.hist_i[PLANTED_SAMPLE] = -self.drv.hist_i[PLANTED_SAMPLE] or 1
        self.drv.request(0, PLANTED_SAMPLE - 3 * self.lane, 8, 1)
        await self.wait_idle([0])
