"""AXI4-Lite accesses that the register agent cannot make: any address and any strobe (a
misaligned address with a full strobe, a zero strobe), answers returned instead of checked, and
accesses that a bus reset may flush (cocotbext-axi then answers None).

The raw accesses drive the AXI4-Lite channels of the agent's AxiLiteMaster directly; they are
only made while the master has nothing in flight, so that no answer can reach the wrong caller.
"""

from __future__ import annotations

import random

from cocotb.triggers import ClockCycles
from cocotbext.axi import AxiResp

OKAY = int(AxiResp.OKAY)
SLVERR = int(AxiResp.SLVERR)


class RegsBus:
    """Wraps a RegAgent (env.regs.reg_agent) of the acg_top environment."""

    def __init__(self, regs):
        self.regs = regs
        self.accesses = 0

    @property
    def master(self):
        return self.regs.master

    def _require_idle(self) -> None:
        if not self.master.write_if.idle() or not self.master.read_if.idle():
            raise AssertionError("raw AXI4-Lite access while the master has one in flight")

    # ---- Raw channel accesses ------------------------------------------------------------------
    async def raw_write(self, addr: int, data: int, strb: int) -> int:
        """One AW + W beat with this address and strobe; returns BRESP."""
        self._require_idle()
        wif = self.master.write_if
        aw = wif.aw_channel._transaction_obj()
        aw.awaddr = addr
        aw.awprot = 0
        w = wif.w_channel._transaction_obj()
        w.wdata = data & 0xFFFFFFFF
        w.wstrb = strb & 0xF
        await wif.aw_channel.send(aw)
        await wif.w_channel.send(w)
        b = await wif.b_channel.recv()
        self.accesses += 1
        return int(b.bresp)

    async def raw_read(self, addr: int) -> tuple[int, int]:
        """One AR beat with this address; returns (RRESP, RDATA)."""
        self._require_idle()
        rif = self.master.read_if
        ar = rif.ar_channel._transaction_obj()
        ar.araddr = addr
        ar.arprot = 0
        await rif.ar_channel.send(ar)
        r = await rif.r_channel.recv()
        self.accesses += 1
        return int(r.rresp), int(r.rdata)

    # ---- Whole-word accesses with the answer returned ------------------------------------------
    async def write(self, addr: int, value: int):
        """Whole-word write; returns BRESP, or None when a bus reset flushed the access."""
        resp = await self.master.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        self.accesses += 1
        return None if resp is None else int(resp.resp)

    async def read(self, addr: int):
        """Whole-word read; returns (RRESP, data), or None when a bus reset flushed it."""
        resp = await self.master.read(addr, 4)
        self.accesses += 1
        if resp is None:
            return None
        return int(resp.resp), int.from_bytes(resp.data, "little")

    async def gap(self, rng: random.Random, longest: int) -> None:
        """A random idle gap of 0..longest bus cycles (0 half of the time: back to back)."""
        if longest and rng.random() < 0.5:
            await ClockCycles(self.regs.dut.clk_bus_o, rng.randint(1, longest))
