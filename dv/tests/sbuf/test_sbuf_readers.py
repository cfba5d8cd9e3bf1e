"""acg_sbuf with every read port busy at once: random start indices of any alignment inside the
readable window, random burst lengths, random response back-pressure, while the writer laps the
buffer three times (wraparound). Every group is checked against the samples written."""

import pyuvm

from env.sbuf.sbuf_test_base import SbufTestBase


@pyuvm.test()
class SbufReadersTest(SbufTestBase):
    """Several readers at random offsets and alignments across wraparound."""

    WATCHDOG_CYCLES = 600_000
    SEED = 3

    async def run_body(self):
        words = 3 * self.cfg["sbuf_words"] + 100
        self.drv.interval = 2
        self.drv.start_band()
        self.drv.queue_words(self.random_words(words))
        for state in self.drv.ports:
            state.ready_busy = 0.3
        await self.wait_written(self.cfg["sbuf_words"] // 4)
        tag = 0
        while self.drv.written < words - 64:
            for p in range(self.num_ports):
                if len(self.drv.ports[p].pending) >= 1:
                    continue
                wr = self.drv.written * 8
                window = min(wr, self.capacity - 1024)
                start = wr - int(self.rng.integers(self.lane * 16, max(self.lane * 17, window)))
                groups = int(self.rng.integers(1, 65))
                self.drv.request(p, max(0, start), groups, tag % 4)
                tag += 1
            await self.wait_written(self.drv.written + 8)
        await self.wait_idle()
        for state in self.drv.ports:
            ok = state.checked[0]
            assert ok >= 50, f"port {state.index}: only {ok} SbufOk groups checked"
        assert self.drv.written * 8 > 2 * self.capacity, "the writer did not wrap around"
