"""acg_lock: register commands while epochs flow. Channels of every lane stream epochs while
the test programs (WRITE), reads back (READ: the staging registers and LOCK_RB) and RESETs
other channels that have no epoch in flight, and each command's end is timed: busy clears at
most LockLatency + 4 cycles after the LOCK_CMD write (the unit page's bound; the status is
polled, one read every three cycles). The streaming channels' outputs are bit-exact against the
model, so the command did not disturb them; the commanded channels then run and match the
model from their restart."""

import pyuvm

from acg_model import lock
from lock_test_base import LockTestBase


@pyuvm.test()
class LockCmdTrafficTest(LockTestBase):
    SEED = 121
    GAP_PCT = 10

    async def timed_command(self, word):
        _, err = await self.regs.access(lock.REG_LOCK_CMD, True, word)
        assert not err
        t0 = self.regs.req_cycle
        self.check()
        self.regs_model.access(lock.REG_LOCK_CMD, True, word)
        while True:
            status, _ = await self.regs.access(lock.REG_LOCK_CMD_STATUS, False)
            if not status & lock.STATUS_BUSY:
                break
        took = self.regs.req_cycle - t0
        assert status == self.regs_model.status, f"status {status:#x}"
        return took

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        nc = self.NC
        stream = [c % nc for c in (0, 1, 2, 3)]
        quiet = sorted({c % nc for c in (4, 5, 6, 7)} - set(stream)) or [nc - 1]
        sigs = {c: self.signal(1200, cn0_dbhz=40.0, bit_offset=3) for c in stream + quiet}
        for c in stream + quiet:
            await self.program(c, **self.params(sigs[c]))
        await self.send_channels([sigs[c].epochs(c, last_idx=100) for c in stream + quiet])
        worst = 0
        bound = self.latency() + 4 + 3
        for rnd in range(6):
            first = 100 + 150 * rnd
            await self.send_channels([sigs[c].epochs(c, first_idx=first, last_idx=first + 150,
                                                     idx_base=first) for c in stream],
                                     wait=False)
            for c in quiet:
                if rnd % 3 == 0:
                    words = lock.encode_staging(self.params(sigs[c], ps=3 + rnd % 2))
                    for off in lock.STAGING:
                        await self.regs.checked(off, True, words[off])
                    worst = max(worst, await self.timed_command(lock.CMD_WRITE << 8 | c))
                elif rnd % 3 == 1:
                    worst = max(worst, await self.timed_command(lock.CMD_READ << 8 | c))
                    for off in (*lock.STAGING, *range(lock.REG_LOCK_RB, lock.REG_LOCK_RB + 16, 4)):
                        await self.regs.checked(off, False)
                else:
                    worst = max(worst, await self.timed_command(lock.CMD_RESET << 8 | c))
            await self.drain()
            await self.send_channels([sigs[c].epochs(c, first_idx=first, last_idx=first + 40,
                                                     idx_base=first) for c in quiet])
        self.final()
        self.report(f"commands behind traffic: busy cleared after at most {worst} cycles "
                    f"(bound {bound} with the polling)")
        assert worst <= bound, f"a command busy for {worst} cycles"
        self.drop_objection()
