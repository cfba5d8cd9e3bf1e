"""acg_sbuf lane-port throughput: back-to-back 256-group bursts on every lane port at once, with
the next burst queued while one runs, must deliver one group per cycle with no gap from the first
response to the last (the sustained rate and prefetch of doc/interfaces.rst). The measured
cycles are printed."""

import pyuvm

from env.sbuf.sbuf_test_base import SbufTestBase

BURSTS = 4
GROUPS = 256


@pyuvm.test()
class SbufThroughputTest(SbufTestBase):
    """Cycles per group on each lane port, all lanes reading at once."""

    WATCHDOG_CYCLES = 200_000
    SEED = 9

    async def run_body(self):
        self.drv.interval = 1
        self.drv.start_band()
        self.drv.queue_words(self.random_words(self.cfg["sbuf_words"]))
        await self.wait_written(self.cfg["sbuf_words"])
        lanes = range(self.cfg["num_lanes"])
        span = GROUPS * self.lane
        for p in lanes:
            for k in range(BURSTS):
                self.drv.request(p, 5 + p * 3 + k * span, GROUPS, k % 4)
        await self.wait_idle(lanes)
        for p in lanes:
            cycles = self.drv.ports[p].rsp_cycles
            assert len(cycles) == BURSTS * GROUPS, f"lane port {p}: {len(cycles)} responses"
            taken = cycles[-1] - cycles[0] + 1
            self.logger.info(f"lane port {p}: {BURSTS * GROUPS} groups in {taken} cycles")
            assert taken == BURSTS * GROUPS, \
                f"lane port {p}: {taken} cycles for {BURSTS * GROUPS} groups (one per cycle)"
