"""acg_top, one-sided resets while epoch records are written (integration guide, "Resets"; results
DMA unit page, "Clocks, resets and crossings" and "When a record is dropped").

Open-loop channels write epoch records while the port streams, with the outputs of the results
DMA and of the register interface checked against the clocks of the domains that sample them
(env/dma/dma_domain_checks.py, env/regs/axil_domain_checks.py).

Each reset is asserted while a write burst is open (between its AW and its B) where one comes
within two epochs.

1. A bus reset alone, asserted at a random instant between two core edges: the DMA's core side
   is reset with it (its rings read their reset values), the channels run on. The host enables
   the ring again: every record it then exposes equals the model's record of its channel and
   epoch, the first one of each channel a later epoch than the last one before the reset (no
   record repeated), and from there on no epoch is missing (none is lost while the ring has
   free slots). Records in flight at the reset and offered while the ring was disabled are the
   only ones lost.
2. A core reset alone, asserted at a random instant between two bus edges: the AXI4 manager
   finishes the bursts it had started (every AW gets its B); then the block is set up again
   and the new run's records equal the model's from its first epoch, with no record of the
   first run in the ring.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, Timer
from cocotb.utils import get_sim_time

from env.common.reset_edge import assert_resets, between_edges
from env.dma.dma_domain_checks import start_dma_sync_checkers
from env.regs import regmap as rm
from env.regs.axil_domain_checks import start_axil_sync_checkers
from env.top import top_track_base as ttb
from env.top.top_track_base import TopTrackTestBase

AFTER_GAP = 3       # records per channel required after the bus reset
BUS_QUIET_CYCLES = 16


@pyuvm.test()
class TopResetDomainsRecordsTest(TopTrackTestBase):
    CHANNELS = (0, 1)
    EPOCHS = 9               # epochs of samples played in the first run
    FIRST_RECORDS = 2        # records per channel before the bus reset
    WATCHDOG_CYCLES = 16_000_000

    async def run_body(self):
        dut = self.dut
        u = dut.u_dut
        self.SEED = cocotb.RANDOM_SEED  # the test list's seed: stimulus and reset instants
        rng = random.Random(self.SEED)
        start_dma_sync_checkers(u.u_dma, u.clk_core_i, u.clk_bus_i)
        start_axil_sync_checkers(u.u_axil_sub, u.clk_core_i, u.clk_bus_i)
        first = await self.run_tracking(keep_playing=True)
        # ---- 1. Bus reset alone between core edges --------------------------------------------
        await self.ring_host.detach()
        before = {c: len(g) for c, g in self.rec_sb.got.items()}
        open_at_bus = await self.burst_open()
        t = await between_edges(dut.clk_core_o, self.tb_cfg.core_ps, rng)
        dut.rst_bus_ni.value = 0
        self.acks.bus_reset()
        await ClockCycles(dut.clk_bus_o, rng.randint(20, 200))
        await FallingEdge(dut.clk_bus_o)
        dut.rst_bus_ni.value = 1
        await ClockCycles(dut.clk_bus_o, BUS_QUIET_CYCLES)
        for name, off in rm.RING_REGS.items():
            value = await self.env.regs.read(rm.reg(rm.RING_EPOCH, off))
            assert value == 0, f"after the bus reset at {t} ps: RING_{name} = {value:#x}"
        await self.host.enable_epoch_ring(ttb.RING_BASE, ttb.RING_SIZE_CODE, count=4,
                                          timeout=20_000)
        self.ring_host.attach(ttb.RING_BASE, ttb.RING_SIZE_CODE)
        self.rec_sb.allow_gap()

        def after() -> dict:
            return {c: len(g) - before[c] - self.rec_sb.lost.get(c, 0)
                    for c, g in self.rec_sb.got.items()}

        epoch_ps = self.epoch_samples * self.tb_cfg.rf_ps[0]
        waited = 0
        while min(after().values()) < AFTER_GAP:
            assert waited < (AFTER_GAP + 5) * epoch_ps, \
                f"after the bus reset at {t} ps: records per channel since the new enable " \
                f"{after()}, {AFTER_GAP} required"
            await Timer(epoch_ps // 4, "ps")
            waited += epoch_ps // 4
        await self.ring_host.poll_once()
        self.rec_sb.final_check()
        self.report(f"bus reset at {t} ps (write burst open: {open_at_bus}): records per "
                    f"channel before {before}, lost "
                    f"{self.rec_sb.lost}, after {after()}, all equal to the model")
        # ---- 2. Core reset alone between bus edges --------------------------------------------
        await self.ring_host.detach()
        open_at_core = await self.burst_open()
        t = await between_edges(dut.clk_bus_o, self.tb_cfg.bus_ps, rng)
        dut.rst_core_ni.value = 0
        await ClockCycles(dut.clk_bus_o, rng.randint(20, 200))
        await FallingEdge(dut.clk_core_o)
        dut.rst_core_ni.value = 1
        await ClockCycles(dut.clk_core_o, 16)
        for _ in range(20_000):
            if not any(self.acks.open.values()):
                break
            await ClockCycles(dut.clk_bus_o, 1)
        assert not any(self.acks.open.values()), f"after the core reset at {t} ps: write " \
            f"bursts without their B response {dict(self.acks.open)}"
        self.rec_sb.clear()
        self.host.gen.clear()
        await first["play"]
        await assert_resets([dut.rf_rst_ni])
        await Timer(16 * self.tb_cfg.rf_ps[0], "ps")
        dut.rf_rst_ni.value = (1 << self.cfg["num_ports"]) - 1
        await Timer(16 * self.tb_cfg.rf_ps[0], "ps")
        for agent in self.env.rf:
            agent.driver.reset_count()
        self.SEED += 1
        self.EPOCHS = 3
        self.FIRST_RECORDS = None
        second = await self.run_tracking()
        for row in self.summary(second["tracks"]):
            self.report(f"core reset at {t} ps (write burst open: {open_at_core}): channel "
                        f"{row['chan']}: {row['records']} records of the new run equal to the "
                        f"model")

    async def burst_open(self) -> bool:
        """Waits up to two epochs for a write burst between its AW and its B (the reset then
        meets it); whether one came."""
        limit = 2 * self.epoch_samples * self.tb_cfg.rf_ps[0]
        start = get_sim_time("ps")
        while get_sim_time("ps") - start < limit:
            if any(self.acks.open.values()):
                return True
            await FallingEdge(self.dut.clk_bus_o)
        return False
