"""Results DMA, interrupt coalescing by count (interfaces page, RING_CTRL [31:16]): with a
count N and no timeout, the ring's threshold event fires once per N records exposed, never
before the N-th record of the group is acknowledged (the scoreboard checks every event) and
within a few cycles of the write index that completes the group. Count 0 gives one event per
record. Records are offered far enough apart that each is exposed on its own, so that the
event count is exact. Rewriting RING_CTRL while the ring runs changes only the count: the ring
keeps its write index and its records. With records back to back (several exposed at once)
the events may cover more than N records each: then no event may come early and, once the ring
is idle, fewer than N records may be left without an event."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_test_base import DmaTestBase

EVENT_LATENCY = 64  # core cycles from the poll that saw the index to the event, at most


@pyuvm.test()
class DmaCoalesceCountTest(DmaTestBase):
    SEED = 404

    def ring_events(self, r):
        return [e for e in self.sb.event_log if e[0] == r]

    def check_timing(self, r, first_event, first_record, count):
        """Event k (from first_event on) comes no later than EVENT_LATENCY core cycles after
        the first poll that saw RING_WR reach the end of its group."""
        events = self.ring_events(r)[first_event:]
        for k, (_, _, ps) in enumerate(events):
            target = first_record + (k + 1) * max(1, count)
            seen = [t for ring, value, t, _ in self.sb.wr_log if ring == r and value >= target]
            assert seen, f"event {k} of count {count}: RING_WR never read {target}"
            late = (ps - seen[0]) / self.core_ps
            assert late <= EVENT_LATENCY, f"event {k} of count {count} came {late:.0f} core " \
                f"cycles after RING_WR = {target} was read"

    async def phase(self, count, records, expect_events):
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        before = len(self.ring_events(r))
        first_record = ring.consumed
        self.send_epochs(records)
        await self.drain()
        await self.sleep_cycles(3000)
        got = len(self.ring_events(r)) - before
        assert got == expect_events, f"count {count}: {got} threshold events for {records} " \
            f"records, expected {expect_events}"
        self.check_timing(r, before, first_record, count)
        return got

    async def run_body(self):
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        await self.enable_ring(r, size_code=6, count=5)
        self.epoch.gap = 200
        self.epoch.min_gap = 200
        results = [await self.phase(5, 25, 5)]
        # Count 0: every record. The ring keeps running across the rewrite.
        wr = await self.regs.ring_read(r, rm.WR)
        await self.regs.ring_write(r, rm.CTRL, rm.ctrl_value(6, 0))
        ring.set_count(0)
        assert await self.regs.ring_read(r, rm.WR) == wr, "RING_CTRL rewrite moved RING_WR"
        status = await self.regs.ring_read(r, rm.STATUS)
        assert status & rm.STATUS_RUNNING, "RING_CTRL rewrite stopped the ring"
        results.append(await self.phase(0, 7, 7))
        await self.regs.ring_write(r, rm.CTRL, rm.ctrl_value(6, 3))
        ring.set_count(3)
        results.append(await self.phase(3, 9, 3))
        # Back to back records, several exposed at once.
        self.epoch.gap = 0
        self.epoch.min_gap = 0
        ring.drop_ok = True
        ring.event_check = False
        await self.regs.ring_write(r, rm.CTRL, rm.ctrl_value(6, 4))
        ring.set_count(4)
        before = len(self.ring_events(r))
        log_start = len(self.sb.wr_log)
        self.send_epochs(16)
        await self.drain()
        await self.sleep_cycles(3000)
        exposed = ring.consumed - 41
        events = self.ring_events(r)[before:]
        got = len(events)
        assert 1 <= got <= exposed // 4, f"count 4: {got} events for {exposed} records exposed"
        # The index the design had at the last event is at most the first value polled after it.
        last_ps = events[-1][2]
        after = [v for ring_id, v, t, _ in self.sb.wr_log[log_start:]
                 if ring_id == r and t >= last_ps]
        at_last = (after[0] if after else ring.consumed) - 41
        assert exposed - at_last < 4, f"count 4: {exposed - at_last} records exposed after the " \
            f"last event and no event for them"
        await self.final_checks()
        self.report(f"coalesce count: events {results + [got]} for counts 5, 0, 3, 4")
