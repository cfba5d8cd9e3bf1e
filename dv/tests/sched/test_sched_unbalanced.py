"""acg_sched: an unbalanced channel set (doc/units/sched.rst, "Lane assignment": all 64
channels at 20.46 Msps on even channel numbers load lane 0 to 40.0 % plus the per-slot
overhead).

Handset: every local channel of lane 0 (global channels 0, 2, .., 126) on a band at D = 4
(20.46 Msps, one word per 160 core cycles), 1 ms epochs of 20,460 samples, started at random
epoch phases; the lane model takes one group per cycle with two idle cycles between slots.
Wearable: its 8 channels at the same rate (the heaviest single-rate set of its lane). Over
three epochs: no overrun, every channel running, every grant against the reference model, and
the lane model's busy fraction over the last epoch (after the first two, which run in short
slots) within the page's load figure: at least the channels' sample rate over the lane's group
rate and at most that plus the slot overhead (one slot per epoch per channel, gap and grant
path), and at most 50 %. The load register LANE_LOAD is measured at acg_top (top_capacity).
"""

import pyuvm

from env.lane.lane_cfg import CHAN_RUNNING
from sched_test_base import SchedTestBase, legal_cfg

CORE_HZ = 409_200_000
RATE = 20_460_000
GAP = 2
OVERHEAD_CYCLES = 16      # per slot beyond its groups: the gap and the grant handshake


@pyuvm.test()
class SchedUnbalancedTest(SchedTestBase):
    EPOCHS = 3
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        lane = self.cfg["lane_samples"]
        epoch = RATE // 1000
        period = 8 * CORE_HZ // RATE                       # 160 cycles per word
        await self.setup_bands([3 * epoch + 4096] * self.nb, [period] * self.nb, [4] * self.nb)
        nch = self.num_local
        for k in range(nch):
            self.epoch_len[k] = epoch
        await self.load_lane_model(gap_cycles=GAP)
        for k in range(nch):
            lag = 1024 + self.rng.randrange(0, epoch // 2) // 64 * 64
            item = await self.start_channel(k, self.wr_idx(0) - lag, cfg=legal_cfg(band=0))
            assert item.answer == "done"
        await self.cycles((self.EPOCHS - 1) * CORE_HZ // 1000)
        t0 = self.now()
        busy0 = int(self.dut.busy_cycles_o.value)
        slots0 = int(self.dut.slots_o.value)
        await self.cycles(CORE_HZ // 1000)
        cycles = self.now() - t0
        busy = int(self.dut.busy_cycles_o.value) - busy0
        slots = int(self.dut.slots_o.value) - slots0
        mon = self.env.monitor
        assert not mon.overruns, f"{len(mon.overruns)} overruns with the unbalanced set"
        for k in range(nch):
            assert self.state(k) == CHAN_RUNNING, f"local {k}: state {self.state(k)}"
        load = nch * RATE / lane / CORE_HZ
        share = busy / cycles
        with_overhead = (busy + slots * (GAP + OVERHEAD_CYCLES)) / cycles
        self.logger.info(f"{nch} channels at {RATE / 1e6} Msps on one lane: {slots} slots, lane "
                         f"busy {100 * share:.2f} % (page {100 * load:.2f} % plus overhead, "
                         f"{100 * with_overhead:.2f} % with it)")
        # One slot per epoch, two where the epoch is longer than NeedMax groups (page,
        # "Epoch slots and readiness"), and a slot more where an epoch straddles the window.
        per_epoch = -(-(epoch // lane) // self.unit["need_max"])
        assert slots <= nch * (per_epoch + 1), f"{slots} slots for {nch} channels in one epoch"
        assert share >= 0.98 * load, f"lane busy {100 * share:.2f} %, the set needs " \
            f"{100 * load:.2f} %"
        assert share <= load + slots * OVERHEAD_CYCLES / cycles + 0.01, \
            f"lane busy {100 * share:.2f} % beyond the page's {100 * load:.2f} % and overhead"
        assert with_overhead <= 0.5, f"lane load {100 * with_overhead:.1f} % with overhead"
        self.check_common()
        self.drop_objection()
