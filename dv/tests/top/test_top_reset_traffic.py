"""acg_top reset under traffic: every reset asserted while the ports stream and a band writes
(the stream goes on through the reset), then the block is programmed again and the second band
start must match the model word for word (no word of the first run leaks into the second, the
first word carries sos, WR_IDX restarts)."""

import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm
from env.common.reset_edge import assert_resets
from env.top.top_test_base import TopTestBase, fe_model_args
from env.rf.rf_stimulus import composite_codes


@pyuvm.test()
class TopResetTrafficTest(TopTestBase):
    """Reset in the middle of a stream, then a clean second run."""

    WATCHDOG_CYCLES = 3_000_000

    async def run_body(self):
        bits = self.cfg["port_sample_bits"]
        fe = fe_model_args(fmt=0, decim=2, shift=8)
        i1, q1 = composite_codes(seed=5, n_samples=20000, bits=2, port_bits=bits)
        _, first = await self.start_and_play(0, 0, fe, i1, q1, wait_done=False, min_words=1)
        # Reset somewhere in the middle of the stream, on every domain at once.
        await Timer(8000 * self.tb_cfg.rf_ps[0], "ps")
        await self.reset_all()
        # The stream goes on through the reset; once it has ended, the ports alone are reset
        # again so that their sample counts restart where the next block begins.
        await first
        await assert_resets([self.dut.rf_rst_ni])
        await Timer(16 * self.tb_cfg.rf_ps[0], "ps")
        self.dut.rf_rst_ni.value = (1 << self.cfg["num_ports"]) - 1
        await Timer(16 * self.tb_cfg.rf_ps[0], "ps")
        for agent in self.env.rf:
            agent.driver.reset_count()
        # Second run from a clean start.
        i2, q2 = composite_codes(seed=6, n_samples=12000, bits=2, port_bits=bits)
        await self.start_and_play(0, 0, fe, i2, q2)
        await self.drain()
        wr_idx = await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        assert wr_idx == 8 * len(self.env.sb[0].expected), f"WR_IDX {wr_idx} after the restart"
        assert self.env.wr_mon[0].starts == 2, "expected one sos word per band start"
