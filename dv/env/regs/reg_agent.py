"""AXI4-Lite register agent on cocotbext-axi's AxiLiteMaster, with the register helpers the
tests use (whole-word read and write with response checking, 48-bit LO/HI pairs, polling)."""

from __future__ import annotations

import logging

import pyuvm
from cocotb.triggers import ClockCycles, Timer
from cocotbext.axi import AxiLiteBus, AxiLiteMaster, AxiResp

from env.regs.reg_access_error import RegAccessError
from env.common.signal_view import PortView


class RegAgent(pyuvm.uvm_component):
    """ConfigDB: "dut" (harness with s_axil_* ports, clk_bus_o, rst_bus_ni). Every access checks
    its response: OKAY unless the caller expects SLVERR."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.bus_ps = pyuvm.ConfigDB().get(self, "", "bus_period_ps")
        self.master = None
        self.accesses = 0

    def connect_phase(self):
        bus = AxiLiteBus.from_prefix(PortView(self.dut), "s_axil")
        self.master = AxiLiteMaster(bus, self.dut.clk_bus_o, self.dut.rst_bus_ni,
                                    reset_active_level=False)
        for channel in (self.master.write_if.aw_channel, self.master.write_if.w_channel,
                        self.master.write_if.b_channel, self.master.read_if.ar_channel,
                        self.master.read_if.r_channel):
            channel.log.setLevel(logging.WARNING)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)

    @staticmethod
    def _check(kind: str, addr: int, resp: int, expect_error: bool) -> None:
        want = AxiResp.SLVERR if expect_error else AxiResp.OKAY
        if resp != want:
            raise RegAccessError(f"{kind} {addr:#07x}: response {AxiResp(resp).name}, "
                                 f"expected {want.name}")

    async def write(self, addr: int, value: int, expect_error: bool = False) -> None:
        """Whole-word write (WSTRB = 0xF)."""
        resp = await self.master.write(addr, (value & 0xFFFFFFFF).to_bytes(4, "little"))
        self.accesses += 1
        self._check("write", addr, int(resp.resp), expect_error)

    async def write_bytes(self, addr: int, data: bytes, expect_error: bool = True) -> None:
        """A write of fewer than four bytes (a partial strobe), refused by the register map."""
        resp = await self.master.write(addr, data)
        self.accesses += 1
        self._check("partial write", addr, int(resp.resp), expect_error)

    async def read(self, addr: int, expect_error: bool = False) -> int:
        resp = await self.master.read(addr, 4)
        self.accesses += 1
        self._check("read", addr, int(resp.resp), expect_error)
        return int.from_bytes(resp.data, "little")

    async def read48(self, lo_addr: int) -> int:
        """A 48-bit LO/HI pair: LO first (it captures HI), then HI."""
        lo = await self.read(lo_addr)
        hi = await self.read(lo_addr + 4)
        return lo | ((hi & 0xFFFF) << 32)

    async def poll(self, addr: int, mask: int, value: int, timeout_ns: float,
                   interval_ns: float = 200.0) -> int:
        """Read addr until (data & mask) == value; fails after timeout_ns of simulated time."""
        waited = 0.0
        while True:
            data = await self.read(addr)
            if (data & mask) == value:
                return data
            if waited >= timeout_ns:
                raise RegAccessError(f"poll {addr:#07x}: {data:#010x} & {mask:#x} never became "
                                     f"{value:#x} within {timeout_ns} ns")
            await Timer(interval_ns, "ns")
            waited += interval_ns

    async def idle(self, cycles: int) -> None:
        await ClockCycles(self.dut.clk_bus_o, cycles)
