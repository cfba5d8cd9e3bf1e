"""Results DMA, interrupt coalescing by timeout (interfaces page, RING_TIMEOUT): with a count
that is never reached, the threshold event fires RING_TIMEOUT core cycles after the first record
exposed since the last event, once, however many records follow within that time; the timer
is not restarted by later records. With RING_TIMEOUT = 0 no event comes until the count is
reached. With both set, the count event comes first and the timeout does not fire afterwards
for the same records."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase

TIMEOUT = 600
# The exposure happens at most a poll round trip before the poll that sees it, and the event
# follows the timeout within a few cycles of pipeline.
EARLY, LATE = 40, 12


@pyuvm.test()
class DmaCoalesceTimeoutTest(DmaTestBase):
    SEED = 505

    def events(self):
        return [e for e in self.sb.event_log if e[0] == rm.RING_EPOCH]

    def first_poll_ps(self, value):
        """First poll of the current enable that read RING_WR >= value."""
        seen = [t for ring, v, t, _ in self.sb.wr_log[self.log_start:]
                if ring == rm.RING_EPOCH and v >= value]
        assert seen, f"RING_WR never read {value}"
        return seen[0]

    async def restart(self, count, timeout):
        await self.disable_ring(rm.RING_EPOCH)
        await self.check_idle()
        self.log_start = len(self.sb.wr_log)
        await self.enable_ring(rm.RING_EPOCH, size_code=5, count=count, timeout=timeout)

    def check_delay(self, event_ps, poll_ps, what):
        delay = (event_ps - poll_ps) / self.core_ps
        assert TIMEOUT - EARLY <= delay <= TIMEOUT + LATE, f"{what}: event {delay:.0f} core " \
            f"cycles after RING_WR showed the record, RING_TIMEOUT = {TIMEOUT}"
        return delay

    async def run_body(self):
        ring = self.sb.rings[rm.RING_EPOCH]
        delays = []
        # ---- One record: one event after the timeout ----------------------------------------
        self.log_start = 0
        await self.enable_ring(rm.RING_EPOCH, size_code=5, count=1000, timeout=TIMEOUT)
        before = len(self.events())
        self.send_epochs(1)
        await self.drain()
        await self.sleep_cycles(3 * TIMEOUT)
        got = self.events()[before:]
        assert len(got) == 1, f"one record, timeout {TIMEOUT}: {len(got)} events"
        delays.append(self.check_delay(got[0][2], self.first_poll_ps(1), "one record"))
        # ---- Several records within the timeout: one event, timed from the first -----------
        before = len(self.events())
        base = ring.consumed
        for _ in range(4):
            self.send_epochs(1)
            await self.sleep_cycles(TIMEOUT // 6)
        await self.drain()
        await self.sleep_cycles(3 * TIMEOUT)
        got = self.events()[before:]
        assert len(got) == 1, f"four records within the timeout: {len(got)} events"
        delays.append(self.check_delay(got[0][2], self.first_poll_ps(base + 1),
                                       "four records"))
        # ---- Timeout off: no event below the count -------------------------------------------
        await self.restart(count=1000, timeout=0)
        before = len(self.events())
        self.send_epochs(3)
        await self.drain()
        await self.sleep_cycles(4 * TIMEOUT)
        got = self.events()[before:]
        assert not got, f"timeout 0, count 1000: {len(got)} events for 3 records"
        # ---- Count and timeout: the count event, then no timeout event ----------------------
        await self.restart(count=4, timeout=TIMEOUT)
        ring.event_check = False
        before = len(self.events())
        self.epoch.gap = 0
        self.send_epochs(4)
        await self.drain()
        await self.sleep_cycles(3 * TIMEOUT)
        got = self.events()[before:]
        assert len(got) == 1, f"count 4 reached at once, timeout {TIMEOUT}: {len(got)} events"
        late = (got[0][2] - self.first_poll_ps(4)) / self.core_ps
        assert late < TIMEOUT // 2, f"count 4 reached: the event came {late:.0f} cycles after " \
            f"RING_WR = 4 was read (the count, not the timeout, must fire it)"
        await self.final_checks()
        self.report(f"coalesce timeout: event delays {[round(d) for d in delays]} core cycles "
                    f"for RING_TIMEOUT {TIMEOUT}")
