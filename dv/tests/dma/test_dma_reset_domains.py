"""Results DMA, a reset of one clock domain alone (+reset_side=bus or core) asserted at a random
instant between two edges of the other domain's clock, under record traffic on every ring and,
for a bus reset, register traffic on the ring window. A bus reset comes just after an epoch
record was taken (its beats in assembly), a core reset while a write burst waits for its B.

Rules (integration guide, "Resets"; common cells page, "Reset scheme of the crossing cells"): no
reset crosses into another domain and no output of a domain changes between its clock edges.
Every output of the unit is checked against the clock of the domain that samples it
(env/dma/dma_domain_checks.py, on the unit's own ports).

Then the checks of env/dma/dma_reset_case.py: ring registers at their reset values, the bursts
started on a bus that was not reset completed with their B, no burst until a new enable, and a
new round that matches the model from its first record (no record lost or repeated). During a
bus reset every register access is answered (the harness bounds the wait), OKAY or SLVERR while
the rings are held in the reset (SLVERR with data 0), OKAY outside it (results DMA unit page,
"Register window across resets").
"""

from __future__ import annotations

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from env.dma.dma_domain_checks import start_dma_sync_checkers
from env.dma.dma_reset_case import reset_under_traffic
from env.dma.dma_test_base import DmaTestBase
from env.common.reset_edge import between_edges
from env.regs import regmap as rm

# Core cycles after the bus reset's release within which the window may still answer SLVERR:
# the release crosses to the core side through two synchronizers of two or three stages each.
SETTLE_CORE_CYCLES = 16


@pyuvm.test()
class DmaResetDomainsTest(DmaTestBase):
    SEED = 1414

    def build_phase(self):
        self.SEED = cocotb.RANDOM_SEED
        super().build_phase()

    async def run_body(self):
        side = cocotb.plusargs.get("reset_side", "bus")
        assert side in ("bus", "core"), f"+reset_side={side}: bus or core"
        u = self.dut.u_dut
        start_dma_sync_checkers(u, u.clk_core_i, u.clk_bus_i)
        rng = random.Random(self.SEED ^ 0x5EED)
        if side == "bus":
            # The bus reset lands between core edges; the core clock is the consumer's.
            clk, period = self.dut.clk_core_o, self.core_ps
        else:
            clk, period = self.dut.clk_bus_o, self.bus_ps
        self.assert_ps = None

        async def instant():
            # Bus reset: in the cycle after a randomly chosen epoch record of the stream was
            # taken (its beats leaving the record assembly); core reset: while a write burst
            # waits for its B (the bus side must finish it).
            if side == "bus":
                target = rng.randint(min(self.epoch.accepted + 1, 50), 50)
                await self.wait_for(f"epoch record {target} taken (of {self.epoch.offered})",
                                    lambda: self.epoch.accepted >= target, 4000, step=1)
            else:
                await self.wait_for("a write burst without its B", lambda: any(
                    self.sb.outstanding), 4000, step=1)
            self.assert_ps = await between_edges(clk, period, rng)

        reader = None
        if side == "bus":
            self.reg_log = []
            self.stop_reader = False
            reader = cocotb.start_soon(self.register_traffic(random.Random(rng.random())))
        text = await reset_under_traffic(self, core=side == "core", bus=side == "bus",
                                         delay_cycles=rng.randint(20, 100), instant=instant,
                                         hold_cycles=rng.randint(4, 40),
                                         quiet_port=side == "core")
        if reader is not None:
            self.stop_reader = True
            await reader
            self.check_register_answers()
        self.report(f"{side} reset at {self.assert_ps} ps: {text}")

    # ---- Register traffic across a bus reset ---------------------------------------------------
    READ_REGS = (rm.STATUS, rm.CTRL, rm.BASE_LO, rm.TIMEOUT)

    async def register_traffic(self, rng: random.Random) -> None:
        """Reads of ring registers that the scoreboard does not follow (RING_WR is its own), back
        to back or with short gaps, each recorded with its start, end and answer."""
        dut = self.dut
        while not self.stop_reader:
            r = rng.randrange(rm.NUM_RINGS)
            offset = rng.choice(self.READ_REGS)
            start = get_sim_time("ps")
            rdata, error = await self.regs.access(rm.reg(r, offset), False)
            self.reg_log.append((start, get_sim_time("ps"), r, offset, rdata, error))
            if rng.random() < 0.5:
                await ClockCycles(dut.clk_core_o, rng.randint(1, 8))
            await FallingEdge(dut.clk_core_o)

    def check_register_answers(self) -> None:
        assert self.assert_ps is not None, "the reset was never asserted"
        release = self.release_ps()
        settle = release + SETTLE_CORE_CYCLES * self.core_ps
        during = [e for e in self.reg_log if e[1] >= self.assert_ps and e[0] <= settle]
        assert during, "no register access overlapped the bus reset"
        for start, end, r, offset, rdata, error in self.reg_log:
            inside = end >= self.assert_ps and start <= settle
            where = f"{rm.RING_NAMES[r]} ring offset {offset:#x} read from {start} to {end} ps " \
                    f"(bus reset {self.assert_ps} .. {release} ps)"
            if error:
                assert inside, f"{where}: SLVERR outside the bus reset"
                assert rdata == 0, f"{where}: SLVERR with data {rdata:#x}"
        self.report(f"register reads: {len(self.reg_log)} in all, {len(during)} overlapping the "
                    f"bus reset, {sum(1 for e in during if e[5])} of them SLVERR")

    def release_ps(self) -> float:
        return self._release_ps

    async def run_phase(self):
        cocotb.start_soon(self._watch_release())
        await super().run_phase()

    async def _watch_release(self):
        self._release_ps = float("inf")
        while True:
            await RisingEdge(self.dut.rst_bus_ni)
            self._release_ps = get_sim_time("ps")
