"""AXI4-Lite accesses that the register helpers do not make: any address and any strobe (a
misaligned address with a full strobe, a zero strobe), answers returned instead of checked, and
accesses that a bus reset may flush (then answered None).

Every access is one sequence on the register-bus agent (agents.axil), so its monitor and the
register-bus scoreboard see it like any other."""

from __future__ import annotations

import random

from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)


class RegsBus:
    """Wraps the register-bus agent (agents.axil.axil_agent.AxilAgent) of the acg_top
    environment."""

    def __init__(self, regs):
        self.regs = regs
        self.accesses = 0

    # ---- Raw channel accesses ------------------------------------------------------------------
    async def raw_write(self, addr: int, data: int, strb: int) -> int:
        """One AW + W beat with this address and strobe; returns BRESP."""
        self.accesses += 1
        return await self.regs.raw_write(addr, data, strb)

    async def raw_read(self, addr: int) -> tuple[int, int]:
        """One AR beat with this address; returns (RRESP, RDATA)."""
        self.accesses += 1
        return await self.regs.raw_read(addr)

    # ---- Whole-word accesses with the answer returned ------------------------------------------
    async def write(self, addr: int, value: int):
        """Whole-word write; returns BRESP, or None when a bus reset flushed the access."""
        self.accesses += 1
        return await self.regs.bus_write(addr, value)

    async def read(self, addr: int):
        """Whole-word read; returns (RRESP, data), or None when a bus reset flushed it."""
        self.accesses += 1
        return await self.regs.bus_read(addr)

    async def gap(self, rng: random.Random, longest: int) -> None:
        """A random idle gap of 0..longest bus cycles (0 half of the time: back to back)."""
        if longest and rng.random() < 0.5:
            await ClockCycles(self.regs.dut.clk_bus_o, rng.randint(1, longest))
