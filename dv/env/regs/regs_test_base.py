"""Base of the register, interrupt and Q-Channel tests at acg_top: the top-level environment
(TopTestBase: register agent, memory, interrupt monitor, Q-Channel agent, watchdog, reset of
every domain from a random initial state), a seeded random generator, raw AXI4-Lite accesses
(RegsBus) and an expected-value record of the register map (RegShadow) that tests update with
every access they make and check in full to prove that a refused access changed nothing."""

from __future__ import annotations

import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from env.regs.reg_shadow import RegShadow
from env.regs.regs_bus import OKAY, SLVERR, RegsBus
from env.common.reset_edge import assert_resets
from env.top.top_test_base import TopTestBase


class RegsTestBase(TopTestBase):
    """Subclasses set WATCHDOG_CYCLES and write run_body(). With SOFT set, a wrong answer or
    value of the checked accesses is logged and collected, the test goes on, and it fails at
    the end with every difference found (one run then shows the whole list)."""

    SOFT = False

    def build_phase(self):
        super().build_phase()
        self.rng = random.Random(cocotb.RANDOM_SEED)
        self.cfg_name = self.tb_cfg.name
        self.errors: list[str] = []

    async def reset_all(self, cycles: int = 16) -> None:
        """TopTestBase's sequence, with test_mode_i high while the resets fall. In simulation an
        asynchronous reset acts on an edge: a reset synchronizer whose random initial output is
        already 0 gives its domain no edge, and its flops would keep random values until the
        first clock edge (where the bound checkers already sample them). With the synchronizers
        bypassed (integration page, test_mode_i) every domain sees the falling edge itself;
        test_mode_i returns to 0 while the resets are still low, so the synchronized resets are
        low already and the release goes through the synchronizers as in operation."""
        dut = self.dut
        self.drive_idle_inputs()
        dut.test_mode_i.value = 1
        await assert_resets([dut.rst_core_ni, dut.rst_bus_ni, dut.rf_rst_ni])
        await Timer(cycles * self.tb_cfg.rf_ps[0], "ps")
        dut.test_mode_i.value = 0
        await Timer(4 * self.tb_cfg.rf_ps[0], "ps")
        dut.rst_bus_ni.value = 1
        dut.rst_core_ni.value = 1
        dut.rf_rst_ni.value = (1 << self.cfg["num_ports"]) - 1
        await ClockCycles(dut.clk_bus_o, 8)

    def fail(self, text: str) -> None:
        if not self.SOFT:
            raise AssertionError(text)
        self.logger.error(text)
        self.errors.append(text)

    def check(self, cond: bool, text: str) -> None:
        if not cond:
            self.fail(text)

    def shadow_of(self, regs) -> RegShadow:
        return RegShadow(regs, self.fail if self.SOFT else None)

    async def run_phase(self):
        await super().run_phase()
        assert not self.errors, f"{len(self.errors)} differences, first: {self.errors[0]}"

    def connect_phase(self):
        super().connect_phase()
        self.bus = RegsBus(self.env.regs)

    # ---- Clocks ----------------------------------------------------------------------------
    async def core_cycles(self, n: int) -> None:
        await ClockCycles(self.dut.clk_core_o, n)
        await FallingEdge(self.dut.clk_core_o)

    # ---- Checked accesses ------------------------------------------------------------------
    async def expect_read(self, addr: int, resp: int, what: str) -> int:
        got = await self.bus.read(addr)
        assert got is not None, f"{what}: read {addr:#07x} flushed"
        if got[0] != resp:
            self.fail(f"{what}: read {addr:#07x} answered {got[0]}, expected {resp}")
        elif resp == SLVERR and got[1] != 0:
            self.fail(f"{what}: read {addr:#07x} with SLVERR returned {got[1]:#x}")
        return got[1]

    async def expect_write(self, addr: int, value: int, resp: int, what: str) -> None:
        got = await self.bus.write(addr, value)
        if got != resp:
            self.fail(f"{what}: write {addr:#07x} = {value:#x} answered {got}, expected {resp}")

    async def expect_raw_write(self, addr: int, value: int, strb: int, resp: int,
                               what: str) -> None:
        got = await self.bus.raw_write(addr, value, strb)
        if got != resp:
            self.fail(f"{what}: write {addr:#07x} strobe {strb:#x} answered {got}, "
                      f"expected {resp}")

    async def expect_raw_read(self, addr: int, resp: int, what: str) -> int:
        got, data = await self.bus.raw_read(addr)
        if got != resp:
            self.fail(f"{what}: read {addr:#07x} answered {got}, expected {resp}")
        elif resp == SLVERR and data != 0:
            self.fail(f"{what}: read {addr:#07x} with SLVERR returned {data:#x}")
        return data

    async def check_all(self, shadow: RegShadow, when: str, skip=()) -> None:
        """Read every register of the shadow and compare (RO ones learnt on first read)."""
        for addr, reg in shadow.regs.items():
            if addr in skip:
                continue
            value = await self.expect_read(addr, OKAY, f"{when}: {reg.name}")
            shadow.check(addr, value, when)

    def report(self, text: str) -> None:
        self.logger.info(text)
