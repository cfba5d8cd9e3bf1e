"""acg_top resets of the bus and core domains under register traffic (integration page,
"Resets": the resets may be asserted and released in any order; register-file unit page,
"Resets": an access in flight at a core reset ends with SLVERR, one offered while the core is in
reset waits; the register file is not reset by the bus).

A host thread writes and reads a set of RW registers (traffic set) with random gaps while the
test, at random times, resets:

1. the bus domain only: afterwards the register file's registers and the loop window keep their
   values; the ring registers are back at reset (the results DMA resets its core side on a bus
   reset too: its unit page, "Clocks, resets and crossings");
2. the core domain only: afterwards every register is back at its reset value unless written
   after the release;
3. both, the core released first; 4. both, the bus released first.

An access that overlaps a reset may be lost (a flushed manager access during a bus reset) or
answered SLVERR (core reset), and a write that overlaps one may or may not have taken effect:
the register then must read one of the values it could hold, and that value is kept. Every
other access must answer OKAY with the exact expected value. No access may hang (watchdog).
After each case the whole map is compared, and ID reads its value.
"""

from __future__ import annotations

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, SimTimeoutError, with_timeout
from cocotb.utils import get_sim_time

from env.regs import dma_regmap as dr
from env.regs import regmap as rm
from env.regs import regs_spec as rs
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase
from env.common.reset_edge import assert_resets
from uncertain import Uncertain

TRAFFIC_REGS = 10
# Bus cycles around a reset edge within which an access counts as overlapping it.
MARGIN_BUS_CYCLES = 40
# Longest wait for an answer: an access may wait out a reset (at most a few hundred cycles).
ACCESS_LIMIT_US = 20
# Bus cycles after a bus reset before the manager model issues again.
BUS_QUIET_CYCLES = 16


@pyuvm.test()
class TopRegsResetTest(RegsTestBase):
    """Resets in any order under traffic."""

    WATCHDOG_CYCLES = 6_000_000
    SOFT = True

    async def run_body(self):
        cfg = self.cfg
        self.regs_all = rs.all_regs(cfg)
        self.shadow = self.shadow_of(self.regs_all)
        self.unsure = Uncertain()
        rw = [r for r in self.regs_all if r.access == rs.RW and r.write_mask]
        self.rng.shuffle(rw)
        self.traffic, self.quiet = rw[:TRAFFIC_REGS], rw[TRAFFIC_REGS:]
        self.windows: list[tuple[float, float]] = []   # reset assertion .. release, ps
        self.resets: list = []        # per reset: which addresses it returns to reset values
        self.bus_ps = self.tb_cfg.bus_ps
        self.stop = True
        self.reset_pending = False
        await self.sweep("bus")
        await self.sweep("core")
        # A clean reset of every domain, then the random cases.
        await self.reset("both_core_first")
        self.was_reset(self.scope("core"))
        self.shadow_reset_traffic()
        await ClockCycles(self.dut.clk_bus_o, 16)
        await self.check_map("sweeps")
        for case in ("bus", "core", "both_core_first", "both_bus_first"):
            await self.fill_quiet()
            self.stop = False
            task = cocotb.start_soon(self.traffic_thread(random.Random(self.rng.getrandbits(32))))
            await ClockCycles(self.dut.clk_bus_o, self.rng.randint(100, 600))
            await self.reset(case)
            await ClockCycles(self.dut.clk_bus_o, self.rng.randint(200, 600))
            self.stop = True
            await task
            self.was_reset(self.scope(case))
            await ClockCycles(self.dut.clk_bus_o, 8)
            await self.check_map(case)
            self.report(f"reset case {case}: map checked")

    # ---- One access, a reset at each bus cycle of its way -----------------------------------
    SWEEP_TARGETS = (("register file", 0x00044), ("ring window", 0x0804C),
                     ("loop window", 0x0A148))
    SWEEP_CYCLES = 24

    async def sweep(self, kind: str):
        """For a register of the register file and of each window, a read and a write; the
        reset of one domain starts 1..24 bus cycles (and half a cycle) after the access was
        issued. The access ends (flushed by a bus reset, OKAY or SLVERR) and the next one is
        answered. A hang is recorded, and a core reset (which ends any wait of the register
        port) recovers."""
        dut = self.dut
        for name, addr in self.SWEEP_TARGETS:
            reg = self.shadow.regs[addr]
            for write in (False, True):
                for delay in range(1, self.SWEEP_CYCLES + 1):
                    kind_of = "write" if write else "read"
                    what = f"{kind} reset {delay} bus cycles into a {kind_of} of {reg.name} " \
                        f"({name})"
                    value = (0x5A5A_0000 | delay) & reg.write_mask
                    access = self.bus.write(addr, value) if write else self.bus.read(addr)
                    task = cocotb.start_soon(access)
                    await ClockCycles(dut.clk_bus_o, delay)
                    await self.reset(kind)
                    step = "the access itself"
                    try:
                        res = await with_timeout(task, ACCESS_LIMIT_US, "us")
                        step = "the next access (ID)"
                        after = await with_timeout(self.bus.read(rm.ID), ACCESS_LIMIT_US, "us")
                    except SimTimeoutError:
                        self.fail(f"{what}: no answer to {step} within {ACCESS_LIMIT_US} us")
                        await self.reset("core")
                        await task
                        break
                    ok = (res is None and kind == "bus") or res in (OKAY, SLVERR) or \
                        (not write and res is not None and res[0] in (OKAY, SLVERR))
                    self.check(ok, f"{what}: answer {res}")
                    self.check(after == (OKAY, rm.ID_VALUE), f"{what}: then ID read {after}")
            mask = reg.write_mask & reg.read_mask
            self.unsure.add(addr, {reg.reset} | {(0x5A5A_0000 | d) & mask
                                                 for d in range(self.SWEEP_CYCLES + 1)})
            self.shadow.forget(addr)
        self.report(f"{kind} reset swept over single accesses")

    def shadow_reset_traffic(self):
        for reg in self.traffic:
            self.unsure.allowed.pop(reg.addr, None)
            self.shadow.set(reg.addr, reg.reset)
        for _, addr in self.SWEEP_TARGETS:
            self.unsure.allowed.pop(addr, None)
            self.shadow.set(addr, self.shadow.regs[addr].reset)

    # ---- Expected values -------------------------------------------------------------------
    async def fill_quiet(self):
        for reg in self.quiet:
            value = self.rng.getrandbits(32) & reg.write_mask
            await self.expect_write(reg.addr, value, OKAY, f"fill {reg.name}")
            self.shadow.written(reg.addr, value)

    @staticmethod
    def scope(case: str):
        """The addresses a reset of this case returns to their reset values."""
        if case == "bus":
            return lambda addr: dr.RING_WINDOW <= addr < dr.RING_WINDOW + 0x1000
        return lambda addr: True

    def was_reset(self, scope):
        """Every register of the scope outside the traffic set is back at its reset value (the
        traffic set was tracked access by access)."""
        traffic = {r.addr for r in self.traffic}
        for reg in self.regs_all:
            if reg.addr in traffic or not scope(reg.addr):
                continue
            if reg.reset is not None or reg.access in (rs.WO, rs.CMD):
                self.shadow.set(reg.addr, 0 if reg.reset is None else reg.reset)
            else:
                self.shadow.forget(reg.addr)

    async def check_map(self, case: str):
        when = f"after the {case} reset"
        for addr, reg in self.shadow.regs.items():
            got = await self.expect_read(addr, OKAY, f"{when}: {reg.name}")
            self.unsure.resolve(self.shadow, addr, got, when)
        self.check(not self.unsure.allowed, f"{when}: unresolved {self.unsure.allowed}")

    # ---- Resets ----------------------------------------------------------------------------
    async def reset(self, case: str):
        """Assert and release the resets of the case; the window (assertion .. release) is
        recorded at the assertion, open-ended until the release."""
        dut = self.dut
        hold = self.rng.randint(20, 200)
        # The edges come between bus clock edges: the manager model acts only at clock edges,
        # and a reset in the same instant as its own processing leaves it with a stale answer
        # slot (a limitation of the model, not of the design).
        # Likewise no access is issued by the traffic thread in the two cycles before the edge
        # (accesses already in flight, and new ones while a core reset is held, are the point),
        # nor while the manager itself is in a bus reset and for BUS_QUIET_CYCLES after it (the
        # model restarts its channel processes then, and may lose an access given meanwhile).
        self.reset_pending = True
        if not self.stop:
            await ClockCycles(dut.clk_bus_o, 2)
        await FallingEdge(dut.clk_bus_o)
        self.resets.append(self.scope(case))
        self.windows.append((get_sim_time("ps"), float("inf")))
        if case == "bus":
            await assert_resets([dut.rst_bus_ni])
            await ClockCycles(dut.clk_bus_o, hold)
            dut.rst_bus_ni.value = 1
            await ClockCycles(dut.clk_bus_o, BUS_QUIET_CYCLES)
            self.reset_pending = False
        elif case == "core":
            await assert_resets([dut.rst_core_ni])
            self.reset_pending = False
            await ClockCycles(dut.clk_core_o, hold)
            dut.rst_core_ni.value = 1
        else:
            await assert_resets([dut.rst_core_ni, dut.rst_bus_ni])
            await ClockCycles(dut.clk_bus_o, hold)
            first, second = ((dut.rst_core_ni, dut.rst_bus_ni) if case == "both_core_first"
                             else (dut.rst_bus_ni, dut.rst_core_ni))
            first.value = 1
            if case == "both_bus_first":
                await ClockCycles(dut.clk_bus_o, BUS_QUIET_CYCLES)
                self.reset_pending = False
            await ClockCycles(dut.clk_bus_o, self.rng.randint(2, 100))
            second.value = 1
            if case == "both_core_first":
                await ClockCycles(dut.clk_bus_o, BUS_QUIET_CYCLES)
                self.reset_pending = False
        self.windows[-1] = (self.windows[-1][0], get_sim_time("ps"))

    def overlaps(self, start: float, end: float) -> bool:
        margin = MARGIN_BUS_CYCLES * self.bus_ps
        return any(start < b + margin and end > a - margin for a, b in self.windows)

    # ---- Traffic ---------------------------------------------------------------------------
    async def answered(self, access, what: str):
        """An access must be answered (or flushed by a bus reset) within ACCESS_LIMIT_US."""
        try:
            return await with_timeout(access, ACCESS_LIMIT_US, "us")
        except SimTimeoutError:
            raise AssertionError(f"{what}: no answer within {ACCESS_LIMIT_US} us (resets "
                                 f"{self.windows})") from None

    async def traffic_thread(self, rng: random.Random):
        shadow = self.shadow
        seen = len(self.resets)
        ops = 0
        while not self.stop:
            ops += 1
            if ops % 100 == 0:
                self.logger.info(f"traffic: {ops} accesses")
            while seen < len(self.resets):
                # A reset began: every traffic register in its scope whose last write ended
                # before it (a definite value) is back at its reset value; an uncertain one may
                # be too.
                scope = self.resets[seen]
                seen += 1
                for r in self.traffic:
                    if not scope(r.addr):
                        continue
                    if r.addr in self.unsure.allowed:
                        self.unsure.add(r.addr, {r.reset})
                    else:
                        shadow.set(r.addr, r.reset)
            while self.reset_pending:
                await FallingEdge(self.dut.clk_bus_o)
            reg = rng.choice(self.traffic)
            start = get_sim_time("ps")
            if rng.random() < 0.5:
                value = rng.getrandbits(32) & reg.write_mask
                resp = await self.answered(self.bus.write(reg.addr, value), f"write {reg.name}")
                end = get_sim_time("ps")
                new = value & reg.read_mask
                if self.overlaps(start, end):
                    self.check(resp in (None, OKAY, SLVERR), f"write {reg.name}: answer {resp}")
                    values = {new, reg.reset}
                    if reg.addr in shadow.expected:
                        values.add(shadow.expected[reg.addr])
                    self.unsure.add(reg.addr, values)
                    shadow.forget(reg.addr)
                else:
                    self.check(resp == OKAY, f"write {reg.name} clear of any reset: answer {resp}")
                    self.unsure.allowed.pop(reg.addr, None)
                    shadow.written(reg.addr, value)
            else:
                got = await self.answered(self.bus.read(reg.addr), f"read {reg.name}")
                end = get_sim_time("ps")
                if self.overlaps(start, end):
                    self.check(got is None or got[0] in (OKAY, SLVERR), f"read {reg.name}: {got}")
                    if got is not None and got[0] == SLVERR:
                        self.check(got[1] == 0, f"read {reg.name}: SLVERR with data {got[1]:#x}")
                else:
                    ok = got is not None and got[0] == OKAY
                    self.check(ok, f"read {reg.name} clear of any reset: answer {got}")
                    if ok:
                        self.unsure.resolve(shadow, reg.addr, got[1], f"traffic read {reg.name}")
            if rng.random() < 0.5:
                await ClockCycles(self.dut.clk_bus_o, rng.randint(1, 30))
