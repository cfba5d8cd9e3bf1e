"""acg_top reset under traffic on the record path: open-loop channels write epoch records while
the port streams; every reset is asserted in the middle, then the block is set up again (ring,
loop parameters, profile, channels) and the second run's records must equal the model's from
its first epoch, with no record of the first run in the ring."""

import pyuvm
from cocotb.triggers import Timer

from env.common.reset_edge import assert_resets
from env.top.top_track_base import TopTrackTestBase


@pyuvm.test()
class TopResetRecordsTest(TopTrackTestBase):
    CHANNELS = (0, 1)
    EPOCHS = 4
    SEED = 63
    WATCHDOG_CYCLES = 12_000_000

    async def run_body(self):
        first = await self.run_tracking(keep_playing=True)
        # Records are flowing and the port still streams: reset everything.
        await self.ring_host.detach()
        await self.reset_all()
        self.rec_sb.clear()
        await first["play"]
        await assert_resets([self.dut.rf_rst_ni])
        await Timer(16 * self.tb_cfg.rf_ps[0], "ps")
        self.dut.rf_rst_ni.value = (1 << self.cfg["num_ports"]) - 1
        await Timer(16 * self.tb_cfg.rf_ps[0], "ps")
        for agent in self.env.rf:
            agent.driver.reset_count()
        self.SEED += 1
        second = await self.run_tracking()
        for row in self.summary(second["tracks"]):
            self.report(f"reset records: channel {row['chan']}: {row['records']} records of "
                        f"the second run equal to the model")
