"""acg_lock: the time bit synchronization by energy search takes at 35 dB-Hz, the longest over
the 20 bit offsets of lock_bitsync_base, against the one second the unit page gives for its
decision ("NCONF = 50: 50 rounds of 20 ms, the one second of the thesis"), counted from the
channel's first epoch: the earliest the page allows is the end of the first round (k = 2 L - 1)
plus 49 rounds. Prints `FIGURE lock_bitsync_time_35dbhz <seconds> s target <=1.02`. The page
states no other bound (doc/known_issues.rst)."""

import pyuvm

from lock_bitsync_base import L, LockBitSyncBase

TARGET_S = (2 * L + 49 * L) * 1e-3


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
                    f"<={TARGET_S:.2f}")
        assert worst <= TARGET_S, f"bit sync after {worst:.3f} s, beyond {TARGET_S:.2f} s"
        self.drop_objection()
