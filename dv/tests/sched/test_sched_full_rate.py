"""acg_sched: the channels of one lane at the specification's tracking load meet their
deadlines.

Handset: the tracking-capacity target puts 64 channels at 20.46 Msps and 64 at 4.092 Msps on two
lanes, so one lane serves 32 channels on a band decimated by 4 and 32 on a band decimated by 20
(81.84 Msps ports), with 1 ms epochs (20,460 and 4,092 samples). Wearable: its 8 channels at
4.092 Msps. The writers advance one word per 160 and per 800 core cycles (409.2 MHz), the lane
model takes one group per cycle with two idle cycles between slots, and the channels start at
random epoch phases up to half an epoch behind the writer. Over three epochs: no overrun,
every channel running and, after the first epoch, within one epoch of its writer at every slot
end, every grant checked against the reference model, every epoch from each channel's third on run
as one slot (the page's epoch slots: the length is known from the second boundary on and the
lane model's epochs are of constant length), and the lane model busy at most half of the
cycles (the target's lane budget), measured and logged.
"""

import pyuvm

from env.lane.lane_cfg import CHAN_RUNNING
from sched_test_base import SchedTestBase, legal_cfg

CORE_HZ = 409_200_000


@pyuvm.test()
class SchedFullRateTest(SchedTestBase):
    EPOCHS = 3
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        handset = self.cfg["num_bands"] == 2
        rates = [20_460_000, 4_092_000] if handset else [4_092_000]
        decim = [4, 20] if handset else [20]
        period = [8 * CORE_HZ // r for r in rates]          # 160, 800 cycles per word
        epoch = [r // 1000 for r in rates]                  # samples per 1 ms epoch
        nch = self.num_local
        await self.setup_bands([3 * 20460 + 4096, 3 * 4092 + 4096][:self.nb], period, decim)
        for k in range(nch):
            band = (k % 2) if handset else 0
            self.epoch_len[k] = epoch[band]
        await self.load_lane_model(gap_cycles=2)
        for k in range(nch):
            band = (k % 2) if handset else 0
            lag = 1024 + self.rng.randrange(0, epoch[band] // 2)
            item = await self.start_channel(k, self.wr_idx(band) - lag,
                                            cfg=legal_cfg(band=band))
            assert item.answer == "done"
        t0 = self.now()
        busy0 = int(self.dut.busy_cycles_o.value)
        run = self.EPOCHS * CORE_HZ // 1000
        await self.cycles(run)
        cycles = self.now() - t0
        busy = int(self.dut.busy_cycles_o.value) - busy0
        mon = self.env.monitor
        assert not mon.overruns, f"{len(mon.overruns)} overruns at the tracking target load"
        for k in range(nch):
            assert self.state(k) == CHAN_RUNNING, f"local channel {k}: state {self.state(k)}"
        worst = 0
        for d in mon.dones:
            if d["cycle"] < t0 + CORE_HZ // 1000:
                continue  # the first epoch catches up from the start lags
            k = d["chan"] // self.cfg["num_lanes"]
            band = self.chan_band[k]
            lag = self.wr_at(band, d["cycle"]) - d["next_idx"]
            worst = max(worst, lag / epoch[band])
            assert lag <= epoch[band], \
                f"channel {d['chan']} {lag} samples behind its writer at cycle {d['cycle']}"
        slots = len(mon.dones)
        share = busy / cycles
        self.logger.info(f"{nch} channels, {slots} slots in {cycles} cycles; lane model busy "
                         f"{100 * share:.1f} %; worst lag {worst:.3f} epoch")
        assert share <= 0.5, f"lane busy {100 * share:.1f} % of the cycles"
        per_chan = {}
        for d in mon.dones:
            per_chan[d["chan"]] = per_chan.get(d["chan"], 0) + int(d["epoch_closed"])
        for k in range(nch):
            closed = per_chan.get(self.chan(k), 0)
            assert closed >= self.EPOCHS - 1, f"local channel {k} closed {closed} epochs"
        # One slot per epoch once the epoch length is known (from the second boundary on).
        split = []
        for k in range(nch):
            dones = [d for d in mon.dones if d["chan"] == self.chan(k)]
            boundaries = 0
            for prev, d in zip(dones, dones[1:]):
                boundaries += int(prev["epoch_closed"])
                if boundaries >= 2 and not prev["epoch_closed"] and d["epoch_closed"]:
                    split.append((k, d["cycle"]))
                    break
        assert not split, f"{len(split)} channels ran a whole epoch in more than one slot " \
            f"after their second boundary, first {split[:3]}"
        self.check_common()
        self.drop_objection()

    def wr_at(self, band, cycle):
        log = self.env.monitor.wr[band]
        lo, hi = 0, len(log)
        while lo < hi:
            mid = (lo + hi) // 2
            if log[mid][0] <= cycle:
                lo = mid + 1
            else:
                hi = mid
        return log[lo - 1][1] if lo else 0
