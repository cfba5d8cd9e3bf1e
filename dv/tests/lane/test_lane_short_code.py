"""acg_lane: the shortest codes the specification admits (code_len 2 to 5).

The specification (architecture, "Overrun and errors") makes code_len < 2 illegal, so codes of
2 to 5 chips are legal channels; at CodeRateMax several period ends fall within one lane group.
Channels with code_len 2, 3, 4 and 5, one to four periods per epoch, must run and match the
model like any other channel.
"""

import pyuvm

from env.lane.lane_cfg import CODE_RATE_MAX
from lane_test_base import LaneTestBase


@pyuvm.test()
class LaneShortCodeTest(LaneTestBase):

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.load_stimulus()
        self.set_profiles({p: self.random_profile() for p in range(self.cfg["num_profiles"])})
        await self.setup_writers_for(3000, 30_000, 4500 + 10 * 64 * self.L, channels=4)
        chans = []
        for k, code_len in enumerate((2, 3, 4, 5)):
            ch = self.random_channel(k, 3000 + 500 * k, code_len=(code_len, code_len + 1),
                                     periods=(1, 5))
            ch.cfg["lfsr_a_short"] = 0
            ch.shadow["code_rate"] = CODE_RATE_MAX
            ch.min_epochs = 3
            chans.append(ch)
            await self.start_channel(ch)
        await self.run_script([(chans[i % 4].chan, 64) for i in range(40)])
        await self.wait_done(100_000)
        self.check()
        self.drop_objection()
