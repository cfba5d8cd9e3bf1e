"""acg_sched: the 48-bit sample index wrap (architecture, "Sample buffer": absolute write index;
doc/units/sched.rst: next_idx, ready_idx and avail are 48-bit adds and subtracts).

The writers start a few epochs below 2^48 and wrap to 0 while channels of every band run epoch
slots across the wrap, one channel started so that an epoch boundary falls exactly on 2^48 and
one started after the wrap on a small index. Checks: no overrun, every channel running, every
channel closes its epochs on both sides of the wrap (a slot end whose next_idx is below its
start index counts as crossing), the slot that crosses the wrap has the exact length
(checked with every other grant against the reference model, which computes modulo 2^48), no
lane-model error (no read at or beyond the write index).
"""

import pyuvm

from env.lane.lane_cfg import CHAN_RUNNING
from sched_test_base import SchedTestBase, legal_cfg

TOP = 1 << 48
EPOCH = {0: 4096, 1: 818}      # samples per epoch of each band: about 81,900 core cycles each
EPOCH_CYCLES = 81_920


@pyuvm.test()
class SchedIndexWrapTest(SchedTestBase):
    MAX_CYCLES = 1_500_000
    SEED = 13

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.setup_nominal_bands([TOP - 3 * EPOCH[0], TOP - 2 * EPOCH[1]])
        nch = 6
        bands = {k: self.band_of(k) for k in range(nch)}
        for k in range(nch):
            self.epoch_len[k] = EPOCH[bands[k]]
        await self.load_lane_model(gap_cycles=1)
        for k in range(nch - 1):
            b = bands[k]
            if k == 0:
                start = TOP - 2 * EPOCH[0]    # boundaries on 2^48 itself
            else:
                start = (self.wr_idx(b) - 512 - 320 * k) % TOP
            item = await self.start_channel(k, start, cfg=legal_cfg(band=b))
            assert item.answer == "done", f"START of local {k}: {item.answer}"
        # Run until every writer has wrapped and gone a few epochs further.
        for _ in range(1000):
            if all(2 * EPOCH[b] < self.wr_idx(b) < TOP // 2 for b in range(self.nb)):
                break
            await self.cycles(2000)
        last = nch - 1
        item = await self.start_channel(last, self.wr_idx(bands[last]) - 1024,
                                        cfg=legal_cfg(band=bands[last]))
        assert item.answer == "done"
        await self.cycles(4 * EPOCH_CYCLES)
        mon = self.env.monitor
        assert not mon.overruns, f"{len(mon.overruns)} overrun events across the wrap"
        crossing = {}
        for d in mon.dones:
            k = d["chan"] // self.cfg["num_lanes"]
            crossing.setdefault(k, []).append(d)
        for k in range(nch):
            assert self.state(k) == CHAN_RUNNING, f"local {k} in state {self.state(k)}"
            dones = crossing.get(k, [])
            closed = [d for d in dones if d["epoch_closed"]]
            assert len(closed) >= 3, f"local {k}: {len(closed)} epochs closed"
            if k == last:
                continue
            high = [d for d in closed if d["next_idx"] > TOP // 2]
            low = [d for d in closed if d["next_idx"] < TOP // 2]
            assert high and low, f"local {k}: epochs closed only on one side of the wrap"
        on_wrap = [d for d in crossing.get(0, []) if d["epoch_closed"] and d["next_idx"] == 0]
        assert on_wrap, "local 0 never closed the epoch whose boundary is 2^48"
        self.check_common()
        self.drop_objection()
