"""acg_lock: the time bit synchronization by energy search takes at 35 dB-Hz, the longest over
the 20 bit offsets of lock_bitsync_base, counted from the channel's first epoch, against the
unit page's bit-sync time ("Bit-sync time", derived from the search's statistics with the reset
parameters): reported after 1.02 s (the earliest decision) in about half of the cases, within
about 2.6 s with probability 0.95 and within about 3.4 s with probability 0.999. The figure is
the longest of 20 channels, so its target is the page's 0.999 bound, 3.4 s (all 20 within it
with a probability of about 0.98; the 0.95 bound would hold for all 20 with about 0.36).
Prints `FIGURE lock_bitsync_time_35dbhz <seconds> s target <=3.4`."""

import pyuvm

from lock_bitsync_base import LockBitSyncBase

TARGET_S = 3.4


@pyuvm.test()
class LockBitSyncTimeTest(LockBitSyncBase):
    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.run_offsets()
        missing = [off for off, r in self.results.items() if r["first"] is None]
        assert not missing, f"no bit sync at offsets {missing}"
        worst = max((r["first"] + 1) * 1e-3 for r in self.results.values())
        suffix = "" if self.cfg_name == "handset" else "_w"
        self.report(f"FIGURE lock_bitsync_time_35dbhz{suffix} {worst:.3f} s target "
                    f"<={TARGET_S:.1f}")
        assert worst <= TARGET_S, f"bit sync after {worst:.3f} s, beyond {TARGET_S:.1f} s"
        self.drop_objection()
