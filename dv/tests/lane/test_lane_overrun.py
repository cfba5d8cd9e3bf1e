"""acg_lane: a channel lagging behind the writer across the buffer wraparound is stopped as
overrun and never fed stale samples.

Two channels share a band whose writer moves at one word per cycle; the test scheduler gives
the victim channel one slot of 16 groups for every four 256-group slots of the other, so the
victim's lag grows until the writer laps its read index, after the write index has passed a
multiple of the buffer size. The read port returns that group as SbufOverrun (with zero data).
The victim must emit its open epoch up to the overrun group with the overrun flag, its
slot_done must carry overrun at that group, and it must get no further epoch; its
accumulators must be the model's for the samples before the overrun group only. The other
channel runs on, bit-exact.
"""

import pyuvm

from env.lane.lane_cfg import SBUF_WORD_SAMPLES
from lane_test_base import LaneTestBase


@pyuvm.test()
class LaneOverrunTest(LaneTestBase):

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.load_stimulus()
        self.set_profiles({p: self.random_profile() for p in range(self.cfg["num_profiles"])})
        size = SBUF_WORD_SAMPLES * self.cfg["sbuf_words"]
        wr0 = size - 4000
        # The writer moves at the lane's full rate (eight samples per cycle at L = 8); at L = 4
        # a writer of 8/3 samples per cycle keeps the other channel within the window.
        period = 1 if self.L == SBUF_WORD_SAMPLES else 3
        await self.setup_writers([wr0] * self.nb, [period] * self.nb)
        victim = self.random_channel(0, wr0 - self.window + 6000, code_len=(100, 200))
        other = self.random_channel(1, wr0 - 2000, code_len=(100, 200))
        victim.min_epochs = 1
        other.min_epochs = 3
        await self.start_channel(victim)
        await self.start_channel(other)
        script = []
        for _ in range(60):
            script += [(victim.chan, 16)] + [(other.chan, 256)] * 4
        await self.run_script(script)
        await self.wait_done(400_000)
        bad = (int(self.dut.first_bad_idx_o.value)) & ((1 << 48) - 1)
        assert bad != (1 << 48) - 1, "no group came back as overrun: the victim did not lag"
        victim.overrun_idx = bad
        mon = self.monitor
        vd = [d for d in mon.dones if d["chan"] == victim.chan]
        assert vd and vd[-1]["overrun"] and vd[-1]["next_idx"] == bad, \
            f"victim's last slot_done {vd[-1:]} (overrun group at {bad})"
        ve = [e for e in mon.epochs if e["chan"] == victim.chan]
        assert ve and ve[-1]["flags"]["overrun"] and ve[-1]["end_idx"] == bad, \
            f"victim's last epoch {ve[-1:]}"
        assert not any(e["flags"]["overrun"] for e in ve[:-1]), "overrun flagged twice"
        assert bad // size >= 1 or self.wr_idx(0) // size > wr0 // size, \
            "the writer did not wrap the buffer"
        self.check()
        self.drop_objection()
