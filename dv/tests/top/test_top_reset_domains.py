"""acg_top, a reset of one clock domain alone under register traffic, asserted at a random
instant between two edges of the other domain's clock: bus resets between core edges, core
resets between bus edges, in random order, several of each.

Rules: integration guide, "Resets" (no reset crosses into another domain, no output of a domain
changes between its clock edges; a bus reset alone, also under register traffic, never hangs
the register interface); register-interface unit page, "Resets" (a core reset while an access
waits for its answer completes it with SLVERR).

* The outputs of the register interface and of the results DMA are checked against the clock of
  the domain that samples them (env/regs/axil_domain_checks.py, env/dma/dma_domain_checks.py):
  a flop cleared by the other domain's reset changes at the reset's instant, between edges.
* Every access is answered (or, at a bus reset, flushed with the manager) within 20 us, and
  after each reset an access issued after the release is answered within 20 us of it. An
  access clear of every reset answers OKAY with the exact value (ID; RING_BASE_LO of the map
  ring, never written; IRQ_ENABLE as last written, 0 after a core reset). One that overlaps a
  reset may be flushed or answered SLVERR (read data 0).
* A core reset is asserted while an access waits for its answer (its address handshake at
  least three bus edges earlier, no answer yet). Unless the register file had answered it
  (a pulse of the register interface's reg_rsp_valid_i, register-interface unit page, "Core
  side") before the assertion, the answer must be SLVERR with data 0. Every core reset must meet
  at least one access that the register file had not answered.
"""

from __future__ import annotations

import random

import cocotb
import pyuvm
from cocotb.triggers import (ClockCycles, FallingEdge, RisingEdge, SimTimeoutError,
                             with_timeout)
from cocotb.utils import get_sim_time

from env.dma.dma_domain_checks import start_dma_sync_checkers
from env.regs import dma_regmap as dr
from env.regs import regmap as rm
from env.regs import regs_spec as rs
from env.regs.axil_domain_checks import start_axil_sync_checkers
from env.regs.axil_timeline import AxilTimeline
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase
from env.common.reset_edge import between_edges

ROUNDS = 3
ACCESS_LIMIT_US = 20
MARGIN_BUS_CYCLES = 40
BUS_QUIET_CYCLES = 16
WAITED_EDGES = 3
MAP_BASE_LO = dr.reg(1, dr.BASE_LO)


@pyuvm.test()
class TopResetDomainsTest(RegsTestBase):
    WATCHDOG_CYCLES = 6_000_000
    SOFT = True

    async def run_body(self):
        dut = self.dut
        u = dut.u_dut
        start_dma_sync_checkers(u.u_dma, u.clk_core_i, u.clk_bus_i)
        start_axil_sync_checkers(u.u_axil_sub, u.clk_core_i, u.clk_bus_i)
        self.timeline = AxilTimeline(dut).start()
        self.answers_ps: list[int] = []   # rises of the register file's answer pulse
        cocotb.start_soon(self.watch_answers(u.u_axil_sub.reg_rsp_valid_i))
        irq_en = next(r for r in rs.all_regs(self.cfg) if r.addr == rm.IRQ_ENABLE)
        self.irq_mask = irq_en.write_mask & irq_en.read_mask
        self.irq_value = 0
        self.windows: list[list[float]] = []     # [assertion, release] per reset, ps
        self.core_resets: list[tuple[int, int]] = []  # (last bus edge before it, ps)
        self.quiet = False
        self.stop = False
        self.completed_starts: list[float] = []
        self.counts = {"clear": 0, "overlap": 0, "flushed": 0, "slverr": 0}
        task = cocotb.start_soon(self.traffic(random.Random(self.rng.getrandbits(32))))
        sides = ["bus", "core"] * ROUNDS
        self.rng.shuffle(sides)
        for side in sides:
            await ClockCycles(dut.clk_bus_o, self.rng.randint(100, 400))
            await (self.bus_reset() if side == "bus" else self.core_reset())
            await self.progress(side)
        await ClockCycles(dut.clk_bus_o, 200)
        self.stop = True
        await task
        self.check_core_reset_answers()
        self.report(f"one-sided resets {sides}; accesses {self.counts}")

    # ---- Resets --------------------------------------------------------------------------------
    async def bus_reset(self):
        """Between two core edges and away from the bus edges (the manager model acts at bus
        edges; a reset in the instant of its own processing is the model's problem, not the
        design's). No new access from two bus cycles before the assertion until the manager
        model has restarted after the release."""
        dut = self.dut
        self.quiet = True
        await ClockCycles(dut.clk_bus_o, 2)
        while True:
            t = await between_edges(dut.clk_core_o, self.tb_cfg.core_ps, self.rng)
            last = self.timeline.edge_ps
            if t - last >= 150 and last + self.tb_cfg.bus_ps - t >= 150:
                break
        dut.rst_bus_ni.value = 0
        self.windows.append([t, float("inf")])
        await ClockCycles(dut.clk_bus_o, self.rng.randint(20, 200))
        await FallingEdge(dut.clk_bus_o)
        dut.rst_bus_ni.value = 1
        self.windows[-1][1] = get_sim_time("ps")
        await ClockCycles(dut.clk_bus_o, BUS_QUIET_CYCLES)
        self.quiet = False

    async def core_reset(self):
        """Between two bus edges, while an access waits for its answer, three to five bus edges
        after its address handshake (up to 2,000 bus cycles for one to come)."""
        dut = self.dut
        for _ in range(2000):
            acc = self.timeline.open
            # Early in its wait, so that the register file has not answered it yet.
            if acc is not None and \
                    WAITED_EDGES <= self.timeline.edge - acc["hs_edge"] <= WAITED_EDGES + 2:
                break
            await FallingEdge(dut.clk_bus_o)
        t = await between_edges(dut.clk_bus_o, self.tb_cfg.bus_ps, self.rng)
        dut.rst_core_ni.value = 0
        self.core_resets.append((self.timeline.edge, t))
        self.windows.append([t, float("inf")])
        self.irq_value = 0
        await ClockCycles(dut.clk_core_o, self.rng.randint(20, 200))
        await FallingEdge(dut.clk_core_o)
        dut.rst_core_ni.value = 1
        self.windows[-1][1] = get_sim_time("ps")

    async def progress(self, side: str):
        """The access in flight at the reset ends, and one issued after the release is
        answered, within ACCESS_LIMIT_US of the release (the next reset would otherwise flush a
        hung access)."""
        release = self.windows[-1][1]
        limit = release + ACCESS_LIMIT_US * 1_000_000
        while not any(start >= release for start in self.completed_starts):
            if get_sim_time("ps") > limit:
                raise AssertionError(f"{side} reset {self.windows[-1]} ps: no access issued "
                                     f"after its release answered within {ACCESS_LIMIT_US} us "
                                     f"(the register interface hangs)")
            await ClockCycles(self.dut.clk_bus_o, 16)

    def overlaps(self, start: float, end: float) -> bool:
        margin = MARGIN_BUS_CYCLES * self.tb_cfg.bus_ps
        return any(start < b + margin and end > a - margin for a, b in self.windows)

    # ---- Traffic -------------------------------------------------------------------------------
    async def traffic(self, rng: random.Random):
        dut = self.dut
        while not self.stop:
            while self.quiet:
                await FallingEdge(dut.clk_bus_o)
            pick = rng.random()
            start = get_sim_time("ps")
            if pick < 0.3:
                what, addr, write = "read ID", rm.ID, False
            elif pick < 0.55:
                what, addr, write = "read RING_BASE_LO of the map ring", MAP_BASE_LO, False
            elif pick < 0.75:
                what, addr, write = "read IRQ_ENABLE", rm.IRQ_ENABLE, False
            else:
                what, addr, write = "write IRQ_ENABLE", rm.IRQ_ENABLE, True
            value = rng.getrandbits(32)
            access = self.bus.write(addr, value) if write else self.bus.read(addr)
            try:
                res = await with_timeout(access, ACCESS_LIMIT_US, "us")
            except SimTimeoutError:
                raise AssertionError(f"{what} issued at {start} ps: no answer within "
                                     f"{ACCESS_LIMIT_US} us (resets {self.windows})") from None
            self.completed_starts.append(start)
            self.judge(what, addr, write, value, res, start, get_sim_time("ps"))
            if rng.random() < 0.5:
                await ClockCycles(dut.clk_bus_o, rng.randint(1, 20))

    def judge(self, what, addr, write, value, res, start, end):
        resp = res if write or res is None else res[0]
        where = f"{what} from {start} to {end} ps"
        if self.overlaps(start, end):
            self.counts["overlap"] += 1
            self.counts["flushed"] += res is None
            self.counts["slverr"] += resp == SLVERR
            self.check(resp in (None, OKAY, SLVERR), f"{where}, overlapping a reset: {res}")
            if not write and resp == SLVERR:
                self.check(res[1] == 0, f"{where}: SLVERR with data {res[1]:#x}")
            if addr == rm.IRQ_ENABLE:
                self.irq_value = None  # the reset may have come before or after the access
            return
        self.counts["clear"] += 1
        if write:
            self.check(resp == OKAY, f"{where}, clear of any reset: {res}")
            self.irq_value = value & self.irq_mask
            return
        self.check(resp == OKAY, f"{where}, clear of any reset: {res}")
        if resp != OKAY:
            return
        expect = {rm.ID: rm.ID_VALUE, MAP_BASE_LO: 0, rm.IRQ_ENABLE: self.irq_value}[addr]
        if expect is None:
            self.irq_value = res[1]
        else:
            self.check(res[1] == expect, f"{where}: {res[1]:#x}, expected {expect:#x}")

    # ---- Answers of the accesses a core reset met ----------------------------------------------
    async def watch_answers(self, valid):
        while True:
            await RisingEdge(valid)
            self.answers_ps.append(int(get_sim_time("ps")))

    def check_core_reset_answers(self):
        for edge, t in self.core_resets:
            unanswered = 0
            for acc in self.timeline.done:
                if not (acc["hs_edge"] <= edge - WAITED_EDGES and acc["rsp_edge"] > edge):
                    continue
                kind = "write" if acc["write"] else "read"
                where = f"{kind} of {acc['addr']:#07x} (address handshake at {acc['hs_ps']} ps) " \
                        f"waiting at the core reset of {t} ps, answered " \
                        f"{acc['rsp_edge'] - edge} bus edges later"
                if any(acc["hs_ps"] <= a < t for a in self.answers_ps):
                    self.report(f"{where}, the register file's answer before the reset: "
                                f"response {acc['resp']}")
                    continue
                unanswered += 1
                self.report(f"{where}, not answered by the register file: response "
                            f"{acc['resp']}")
                self.check(acc["resp"] == SLVERR, f"{where}: response {acc['resp']}, expected "
                           f"SLVERR (the register file had not answered it)")
                if not acc["write"]:
                    self.check(acc["rdata"] == 0, f"{where}: data {acc['rdata']:#x}")
            self.check(unanswered >= 1, f"core reset at {t} ps: no access that the register "
                       f"file had not answered waited across it (the SLVERR rule not exercised)")
