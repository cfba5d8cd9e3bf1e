"""acg_sched: earliest-deadline-first order of the grants under load, on both bands.

Channels start at different distances behind their band's writer, on bands of different
decimation factors, with different epoch lengths; the lane model takes one group per cycle with
random idle cycles between slots. Every grant is checked against the reference model (the
unit page's eligibility, need and EDF key on the epoch deadline in core-clock time, each band
converted with its own sample period): the winner takes part and is ready, has the earliest
deadline among the channels taking part within the key's resolution, its slot covers exactly
min(groups written, SlotGroupsMax) groups from the channel's read index, no channel ready and
taking part waits longer than one slot of every other channel, and no channel has two slots in
flight. The channels keep up (no overrun) since the load stays near half the lane.
"""

import pyuvm

from env.lane.lane_cfg import CHAN_RUNNING
from sched_test_base import SchedTestBase, legal_cfg


@pyuvm.test()
class SchedEdfOrderTest(SchedTestBase):
    RUN_CYCLES = 120_000
    MAX_CYCLES = 200_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        handset = self.cfg["num_bands"] == 2
        nch = 24 if handset else 8
        # Writers: band 0 decimated by 4, band 1 by 20 (word periods in the same ratio).
        decim = [4, 20] if handset else [4]
        period = [32, 160] if handset else [32]
        base = [3 * self.window, 3 * self.window + 5000][:self.nb]
        await self.setup_bands(base, period, decim)
        await self.load_lane_model(gap_cycles=0)
        for k in range(nch):
            band = (k % 3 == 2) if handset else 0
            lag = self.rng.randrange(64, self.window // 2) & ~7
            self.epoch_len[k] = self.rng.randrange(1500, 6000)
            await self.load_lane_model(gap_cycles=self.rng.randrange(0, 4))
            item = await self.start_channel(k, self.wr_idx(band) - lag,
                                            cfg=legal_cfg(band=int(band)))
            assert item.answer == "done", f"START of local channel {k} was {item.answer}"
        # Random idle cycles between slots while the channels run.
        end = self.now() + self.RUN_CYCLES
        while self.now() < end:
            self.dut.gap_cycles_i.value = self.rng.choice([0, 0, 1, 3, 7])
            await self.cycles(2000)
        mon = self.env.monitor
        assert len(mon.grants) > 200, f"only {len(mon.grants)} grants in {self.RUN_CYCLES} cycles"
        for k in range(nch):
            assert self.state(k) == CHAN_RUNNING, f"local channel {k} in state {self.state(k)}"
        assert not mon.overruns, f"{len(mon.overruns)} overruns at half load"
        self.check_common()
        self.drop_objection()
