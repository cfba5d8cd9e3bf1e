"""Proves that the lock scoreboard fires: four channels on locked signals at 40 dB-Hz (no
symbol timing, the same parameters on every channel), with the model's copy of each channel's
cn0_ofs one unit larger than the value written to the design. The first C/N0 estimate (the
end of the first block) must be reported as a mismatch (the runner checks the message)."""

import pyuvm

from lock_test_base import LockTestBase


@pyuvm.test(expect_fail=True)
class LockSbFiresTest(LockTestBase):
    SEED = 15

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        chans = [c % self.NC for c in (0, 1, 2, 3)]
        sigs = {c: self.signal(100, cn0_dbhz=40.0, bit_offset=0) for c in chans}
        for c in chans:
            await self.program(c, **self.params(mode=0))
            self.model.params[c]["cn0_ofs"] += 1
        try:
            await self.send_channels([sigs[c].epochs(c) for c in chans])
            self.final()
        finally:
            self.drop_objection()
