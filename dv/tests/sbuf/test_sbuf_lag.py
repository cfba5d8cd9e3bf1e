"""acg_sbuf read status at the edges of the window: a reader lagging past the writer at the
wraparound gets SbufOverrun with zero samples, never stale data; a reader ahead of the writer
gets SbufNotWritten; a stopped band gives SbufDisabled. The checker accepts only the statuses the
model gives for the write indices the read can have seen."""

import acg_model.params as mp
import pyuvm

from env.sbuf.sbuf_test_base import SbufTestBase


@pyuvm.test()
class SbufLagTest(SbufTestBase):
    """Overrun at wraparound, not-written ahead, disabled when stopped."""

    WATCHDOG_CYCLES = 600_000
    SEED = 5

    async def run_body(self):
        guard = mp.SBUF_GUARD_SAMPLES
        words = 2 * self.cfg["sbuf_words"] + 512
        self.drv.interval = 4
        self.drv.start_band()
        self.drv.queue_words(self.random_words(words))
        # Just after the writer wraps the first time, read the oldest samples and beyond.
        await self.wait_written(self.cfg["sbuf_words"] + 8)
        wr = self.drv.written * 8
        oldest = wr - (self.capacity - guard)
        lag = self.drv.ports[0]
        self.drv.request(0, oldest - 5 * self.lane - 3, 64, 1)      # starts overrun
        self.drv.request(1, wr + 16 * self.lane + 1, 8, 2)           # ahead: not written
        self.drv.request(2, oldest + 64 * self.lane, 32, 3)          # inside: ok
        await self.wait_idle()
        # A reader that stays behind while the writer laps it once more.
        self.drv.ports[0].ready_busy = 0.95
        wr = self.drv.written * 8
        self.drv.request(0, wr - 64 * self.lane, 256, 0)
        await self.wait_written(self.drv.written + self.cfg["sbuf_words"] // 2)
        self.drv.ports[0].ready_busy = 0.0
        await self.wait_idle()
        assert lag.checked[mp.SBUF_OVERRUN] >= 5, "no overrun reported for the lagging reader"
        assert self.drv.ports[1].checked[mp.SBUF_NOT_WRITTEN] >= 1, "no not-written status"
        assert self.drv.ports[2].checked[mp.SBUF_OK] == 32
        # Stopped band: every group disabled.
        await self.wait_written(words)
        self.drv.stop_band()
        last = self.num_ports - 1
        self.drv.request(last, 8 * self.lane, 4, 1)
        await self.wait_idle()
        assert self.drv.ports[last].checked[mp.SBUF_DISABLED] == 4, "stopped band not disabled"
