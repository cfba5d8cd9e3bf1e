"""acg_top acquisition handover with loaded lanes: the scenario of top_acq_handover (four GPS
L1 C/A satellites with 127-chip codes on port 0, one handover job per satellite, the job-done
records against the model and the float search, the handed-over channels' records against the
model chain) while 120 further channels, 60 on each lane, run open loop on codes of satellites
that are not in the sky (on noise), started before the first job, so that
both lanes are busy with slots of other channels when the handed-over channel asks for its
first one. Their epoch records are counted, not modelled (they are the load).

Measured per job: the handover latency from the confirmation to the first prompt accumulation
of the new channel (the requirements' "Handover from peak confirmation to first prompt
accumulation"), as ACQ_HO_LATENCY (confirmation to the scheduler's first slot grant,
acquisition unit page, "Handover latency") plus the time from that grant to the latest cycle
the lane can have accumulated the slot's first group, which a passive probe of the lane's slot
interface gives from the slot's grant and slot_done with the lane page's pipeline latencies
(TopSlotProbe). Both lanes must have been busy in at least MIN_BUSY of the cycles from the
job's publication to that slot's end (the load the test claims). Prints
`FIGURE acq_handover_latency_loaded <worst> cycles target <=<one epoch + 200>` (the epoch of
this test: one 127-chip period, 508 band samples, in core cycles at the test's clocks)."""

import acg_model
import numpy as np
import pyuvm

from env.regs import regmap as rm
from env.top.top_acq_base import ABSENT_PRNS
from env.top.top_slot_probe import TopSlotProbe
from env.top.top_track_base import PRNS
from test_top_acq_handover import TopAcqHandoverTest

NOISE_CHANNELS = range(8, 128)
MIN_BUSY = 0.4
START_AHEAD = 512


@pyuvm.test()
class TopAcqHandoverLoadedTest(TopAcqHandoverTest):
    SEED = 77
    FIGURE = "acq_handover_latency_loaded"
    LATENCY_TEXT = "confirmation to first accumulation"
    BLOCK_SAMPLES = 18_000
    WATCHDOG_CYCLES = 40_000_000

    def build_phase(self):
        super().build_phase()
        self.slots = TopSlotProbe("slots", self)

    def connect_phase(self):
        super().connect_phase()
        self.noise = [c for c in NOISE_CHANNELS if c < self.cfg["num_channels"]]
        self.run_sb.ignored = set(self.noise)
        self.handover_starts: dict[int, int] = {}

    async def start_stream(self) -> None:
        await super().start_stream()
        await self.start_noise_channels()

    async def start_noise_channels(self) -> None:
        """Open-loop channels on codes of satellites not in the sky, started at one band sample
        a little ahead of the writer (on whole lane groups), each at its own code phase and
        Doppler; the writer may pass that sample during the STARTs (a channel started behind
        it catches up)."""
        rng = np.random.default_rng(self.SEED + 1)
        sky = set(PRNS[:self.SATS])
        prns = [p for p in range(1, 33) if p not in sky]
        wr = await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        start_idx = (wr + START_AHEAD) // 64 * 64
        for k, chan in enumerate(self.noise):
            gen = dict(acg_model.gps_ca_gen_cfg(prns[k % len(prns)]))
            gen["code_len"] = self.CODE_LEN
            cfg = acg_model.make_chan_cfg(gen, band=0, epoch_periods=1, loop_closed=0)
            start = {"start_idx": start_idx, "code_chip": int(rng.integers(self.CODE_LEN)),
                     "code_frac": int(rng.integers(1 << 32)), "sec_idx": 0, "period_idx": 0,
                     "carr_phase": int(rng.integers(1 << 32))}
            shadow = {"code_rate": self.code_rate_word(),
                      "carr_rate": self.hz_word(float(rng.uniform(-3000, 3000))) & 0xFFFF_FFFF,
                      "profile": 0, "tap_spacing": 0}
            await self.host.start_channel(chan, cfg, start, shadow)
        self.report(f"acq handover loaded: {len(self.noise)} channels started on noise from "
                    f"band sample {start_idx} (PRNs {sorted(set(prns))[:4]}... not in the sky; "
                    f"the jobs also search PRNs {ABSENT_PRNS})")

    def predict(self, desc, channels=None):
        model = super().predict(desc, channels)
        if model.handover is not None:
            self.slots.arm(model.handover.chan)
        return model

    async def handover_latency(self, chan: int, gen: int, limit_epochs: int = 8) -> int:
        register = await super().handover_latency(chan, gen, limit_epochs)
        slot = self.slots.result(chan)
        assert slot is not None and slot.complete(), \
            f"channel {chan}: the probe saw no first slot granted and done"
        acc = slot.accumulation_bound(self.cfg["lane_samples"])
        latency = register + (acc - slot.grant_cycle)
        busy = [b / max(1, slot.cycles) for b in slot.busy]
        self.report(f"acq handover loaded: channel {chan}: ACQ_HO_LATENCY {register}, first "
                    f"slot granted in cycle {slot.grant_cycle} (start {slot.start_idx}, "
                    f"{slot.max_groups} groups), done in {slot.done_cycle} (next "
                    f"{slot.next_idx}), first accumulation at the latest in {acc}: {latency} "
                    f"cycles from the confirmation; lanes busy "
                    f"{', '.join(f'{100 * b:.0f} %' for b in busy)} of the {slot.cycles} "
                    f"cycles since the job")
        assert slot.start_idx == self.predicted_start(chan), \
            f"channel {chan}: first slot from sample {slot.start_idx}, the handover starts " \
            f"at {self.predicted_start(chan)}"
        assert min(busy) >= MIN_BUSY, f"stimulus: lanes busy {busy} of the cycles around the " \
            f"handover of channel {chan} (at least {MIN_BUSY} each expected)"
        return latency

    def predicted_start(self, chan: int) -> int:
        """The start index of the channel's last handover in the model's expectations."""
        return self.handover_starts[chan]

    def expect_run(self, handover, gen, epochs=None):
        self.handover_starts[handover.chan] = int(handover.start["start_idx"])
        return super().expect_run(handover, gen, epochs)

    async def wait_records(self, limit_epochs: int = 30) -> None:
        await super().wait_records(limit_epochs)
        counts = [self.run_sb.ignored_count.get(c, 0) for c in self.noise]
        self.report(f"acq handover loaded: noise channels gave {min(counts)} to {max(counts)} "
                    f"epoch records each")
        assert min(counts) >= self.EPOCHS, f"stimulus: a noise channel gave only " \
            f"{min(counts)} epoch records"
