"""acg_lock: every channel of every lane closes an epoch in the same cycle (the epoch queues
filled, then released together), twice, the second time with the epochs of one channel queued
back to back. Checked: every output bit-exact against the model; the intake at most one epoch
every four cycles and, while both lanes offer, alternating between the lanes (round robin); no
channel with two epochs in the unit (scoreboard); the last output at most 4 NC + LockLatency
+ 8 cycles after the release (the unit page's "about 4 x 128 + LockLatency", with the
four-phase frame's alignment). Prints `FIGURE lock_all_close_<cfg> <cycles> cycles target
<=<4 NC + LockLatency + 8>`."""

import pyuvm
from cocotb.triggers import FallingEdge

from lock_test_base import LockTestBase


@pyuvm.test()
class LockAllCloseTest(LockTestBase):
    SEED = 101

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        nc = self.NC
        for c in range(nc):
            await self.program(c, **self.params(mode=0, ps=3, win=4, sym_len=4))
        self.env.driver.release(False)
        await self.send([ep for c in range(nc) for ep in
                         self.prompt_epochs(c, [(3000 + c, -c)], ps=3, gen=1)], wait=False)
        await FallingEdge(self.dut.clk)
        start = self.now()
        self.env.driver.release(True)
        await self.drain(max_cycles=20 * nc + 2000)
        last = max(cyc[-1] for cyc in self.sb.out_cycles.values())
        took = last - start
        target = 4 * nc + self.latency() + 8
        taken = sorted((item["cycle"], item["lane"]) for item in self.sb.taken)
        gaps = [b[0] - a[0] for a, b in zip(taken, taken[1:])]
        assert min(gaps) >= 4, f"two epochs taken {min(gaps)} cycles apart"
        if self.NL > 1:
            lanes = [lane for _, lane in taken[:nc - 2]]
            assert all(a != b for a, b in zip(lanes, lanes[1:])), \
                f"intake lanes not alternating while both offer: {lanes[:16]}"
        # One channel's epochs back to back behind the others.
        self.env.driver.release(False)
        burst = self.prompt_epochs(0, [(3000, 0)] * 6, ps=3, gen=1, idx_base=1)
        await self.send([ep for c in range(1, nc) for ep in
                         self.prompt_epochs(c, [(3000, 0)], ps=3, gen=1, idx_base=1)] + burst,
                        wait=False)
        self.env.driver.release(True)
        await self.drain(max_cycles=40 * nc + 4000)
        self.final()
        suffix = "handset" if self.cfg_name == "handset" else "wearable"
        self.report(f"FIGURE lock_all_close_{suffix} {took} cycles target <={target}")
        assert took <= target, f"the last of {nc} epochs out after {took} cycles"
        self.drop_objection()
