"""acg_top tracking with every clock gate allowed (power control unit page, "Clock gates";
registers page, PWR_CG_EN, PWR_CYCLES, PWR_GATED): PWR_CG_EN is set for every present unit
(band buffers, acquisition, loop engine with the lock unit, DMA core side, every lane) before
the band starts, then the open-loop tracking scenario of TopTrackTestBase runs: every band word
and every epoch record must equal the model's, in order (no work lost with the clocks gated).
A gated unit's clock stops while it is idle: lane 0's clock (the clock pin of
gen_lane[0].u_lane, probed passively) shows fewer rising edges than the core clock over the
run, and PWR_GATED_LO/HI[l] of every lane counts gated cycles, fewer than PWR_CYCLES (which
counts every core cycle since the clear: at least the core edges counted by the test over the
same interval). The gated fraction per lane is reported."""

import cocotb
import pyuvm
from cocotb.triggers import RisingEdge

from env.pwr import pwr_regmap as pr
from env.top.top_track_base import TopTrackTestBase


@pyuvm.test()
class TopPwrCgTest(TopTrackTestBase):
    CHANNELS = (0, 1, 2, 3)
    EPOCHS = 8
    SEED = 23
    CODE_ERR_CHIPS = 0.1
    FREQ_ERR_HZ = 20.0

    async def set_up_host(self, tracks, engine):
        regs = self.env.regs
        want = pr.cg_all(self.cfg["num_bands"], self.cfg["num_lanes"])
        await regs.write(pr.PWR_CG_EN, want)
        got = await regs.read(pr.PWR_CG_EN)
        assert got == want, f"PWR_CG_EN reads {got:#x}, wrote {want:#x}"
        await regs.write(pr.PWR_CTRL, 1)
        self.edges = {"core": 0, "lane0": 0}
        self.counting = True
        cocotb.start_soon(self.count(self.dut.clk_core_o, "core"))
        cocotb.start_soon(self.count(self.lane_clock(), "lane0"))
        await super().set_up_host(tracks, engine)

    def lane_clock(self):
        try:
            return self.dut.u_dut.gen_lane[0].u_lane.clk_i
        except AttributeError as err:
            raise AssertionError(f"lane 0's clock pin not found at gen_lane[0].u_lane: {err}")

    async def count(self, clock, name: str) -> None:
        while self.counting:
            await RisingEdge(clock)
            self.edges[name] += 1

    async def run_body(self):
        await self.run_tracking()
        self.counting = False
        regs = self.env.regs
        cycles = await regs.read48(pr.PWR_CYCLES_LO)
        core, lane = self.edges["core"], self.edges["lane0"]
        assert cycles >= core, f"PWR_CYCLES {cycles} below the {core} core edges counted"
        assert 0 < lane < core, f"lane 0's clock: {lane} rising edges against {core} core edges"
        for ln in range(self.cfg["num_lanes"]):
            gated = await regs.read48(pr.gated_lo(ln))
            assert 0 < gated < cycles, f"PWR_GATED[{ln}] {gated} of PWR_CYCLES {cycles}"
            self.report(f"clock gates: lane {ln} gated {gated} of {cycles} core cycles "
                        f"({100.0 * gated / cycles:.1f} %)")
        self.report(f"clock gates: lane 0's clock {lane} edges against {core} core edges "
                    f"({100.0 * (core - lane) / core:.1f} % stopped); every record equal to "
                    "the model")
