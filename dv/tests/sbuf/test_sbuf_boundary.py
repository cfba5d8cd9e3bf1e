"""acg_sbuf read status pinned at the overrun limit and at the write index, writer paused.

With the writer paused the write index is fixed, so every group's status is exact (no window of
write indices): by the read-status rules of the architecture's "Sample buffer" section, a group
whose last sample index is >= wr_idx is SbufNotWritten, else one whose first sample index is
< wr_idx - (8 sbuf_words - SbufGuardSamples) is SbufOverrun, else SbufOk. The expected status
is computed here from those two comparisons, independently of the model and of the driver's
checker (which allows the statuses of one more written word and so cannot pin a boundary)."""

import acg_model.params as mp
import pyuvm
from cocotb.triggers import ClockCycles

from env.sbuf.sbuf_test_base import SbufTestBase

ROW_WORDS = 4
NOT_WRITTEN = mp.SBUF_NOT_WRITTEN
OVERRUN = mp.SBUF_OVERRUN
OK = mp.SBUF_OK


@pyuvm.test()
class SbufBoundaryTest(SbufTestBase):
    """Reads at limit - 8, limit - 1 (a group spanning two rows), the limit, limit + 1 and
    bursts across the limit; reads ending at wr_idx - 1 and wr_idx, and bursts across the write
    index; each with the writer paused at a row boundary (wr_idx must then be eight samples per
    word written), and once more with the writer paused in the middle of a row (the rule is
    applied to the wr_idx the status reports, which must lie between the last whole row and the
    words taken). Every port is used; the samples of SbufOk groups are checked by the driver."""

    WATCHDOG_CYCLES = 400_000
    SEED = 11

    def build_phase(self):
        super().build_phase()
        self.seen = []
        check = self.drv.check_rsp

        def record(state, rsp):
            if state.in_flight:
                burst = state.in_flight[0]
                self.seen.append((burst.start, burst.next_group, rsp.status))
            check(state, rsp)

        self.drv.check_rsp = record

    def expected(self, first: int, wr_idx: int) -> int:
        last = first + self.lane - 1
        if last >= wr_idx:
            return NOT_WRITTEN
        if first < wr_idx - (self.capacity - mp.SBUF_GUARD_SAMPLES):
            return OVERRUN
        return OK

    async def pause_at(self, words: int) -> int:
        """Writes up to `words` words, waits until the writer is idle, returns wr_idx."""
        self.drv.queue_words(self.random_words(words - self.drv.written))
        await self.wait_written(words)
        await ClockCycles(self.dut.clk_o, 32)
        assert self.drv.running, "band not running"
        wr_idx = self.drv.wr_idx
        whole_rows = words - words % ROW_WORDS
        if words % ROW_WORDS == 0:
            assert wr_idx == 8 * words, f"wr_idx {wr_idx} with {words} words written"
        else:
            assert 8 * whole_rows <= wr_idx <= 8 * words, \
                f"wr_idx {wr_idx} with {words} words taken ({whole_rows} in whole rows)"
        return wr_idx

    async def read_case(self, wr_idx: int, bursts) -> None:
        counts = {OK: 0, NOT_WRITTEN: 0, OVERRUN: 0}
        for k, (start, groups) in enumerate(bursts):
            port = k % self.num_ports
            self.seen = []
            self.drv.request(port, start, groups, k % 4)
            await self.wait_idle([port])
            got = [s for (b, _, s) in self.seen if b == start]
            want = [self.expected(start + g * self.lane, wr_idx) for g in range(groups)]
            assert got == want, f"wr_idx {wr_idx}, port {port}, burst at {start} of {groups} " \
                f"groups: status {got}, rule gives {want}"
            for s in want:
                counts[s] += 1
        return counts

    def bursts(self, wr_idx: int):
        lim = wr_idx - (self.capacity - mp.SBUF_GUARD_SAMPLES)
        L = self.lane
        return [
            (lim - 8, 1), (lim - 1, 1), (lim, 1), (lim + 1, 1),
            (lim - L // 2, 1),              # spans the limit and, at a row boundary, two rows
            (lim - 3 * L - 1, 6),           # across the limit
            (lim - 2 * L, 4),               # across the limit, groups aligned to it
            (wr_idx - L, 1), (wr_idx - L + 1, 1), (wr_idx - 1, 1), (wr_idx - L - 29, 1),
            (wr_idx - 3 * L - 2, 5),        # across the write index
        ]

    async def run_body(self):
        self.drv.interval = 1
        self.drv.start_band()
        words = self.cfg["sbuf_words"]
        totals = {OK: 0, NOT_WRITTEN: 0, OVERRUN: 0}
        for target in (words + 64, words + 68, words + 70, 2 * words + 4):
            wr_idx = await self.pause_at(target)
            counts = await self.read_case(wr_idx, self.bursts(wr_idx))
            for s, n in counts.items():
                totals[s] += n
        self.logger.warning(f"groups checked exactly: {totals}")
        assert all(totals.values()), f"a status was never produced: {totals}"
