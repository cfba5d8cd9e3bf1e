"""Register agent of the acquisition unit's window: one access at a time through the harness's
register port (reg_go_i toggle, answer counted by reg_done_count_o), every response checked."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import Lock, RisingEdge



class AcqRegAgent(pyuvm.uvm_component):
    """ConfigDB: "dut". access() returns (rdata, error); read() and write() fail the test on an
    unexpected error response. Every access is kept in log as (addr, write, data, error)."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.lock = Lock()
        self.go = 0
        self.log: list[tuple[int, bool, int, bool]] = []

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.reg_go_i.value = 0
        dut.reg_addr_i.value = 0
        dut.reg_write_i.value = 0
        dut.reg_wdata_i.value = 0
        dut.reg_wstrb_i.value = 0

    async def access(self, addr: int, write: bool, wdata: int = 0,
                     wstrb: int = 0xF, limit_cycles: int = 64) -> tuple[int, bool]:
        async with self.lock:
            dut = self.dut
            done = int(dut.reg_done_count_o.value)
            dut.reg_addr_i.value = addr
            dut.reg_write_i.value = int(write)
            dut.reg_wdata_i.value = wdata & 0xFFFFFFFF
            dut.reg_wstrb_i.value = wstrb
            self.go ^= 1
            dut.reg_go_i.value = self.go
            for _ in range(limit_cycles):
                await RisingEdge(dut.clk_o)
                if int(dut.reg_done_count_o.value) != done:
                    break
            else:
                raise AssertionError(f"register access at {addr:#07x} not answered within "
                                     f"{limit_cycles} cycles")
            rdata = int(dut.reg_rdata_o.value)
            error = bool(int(dut.reg_error_o.value))
        self.log.append((addr, write, wdata if write else rdata, error))
        return rdata, error

    async def read(self, addr: int, expect_error: bool = False) -> int:
        rdata, error = await self.access(addr, False)
        if error != expect_error:
            raise AssertionError(f"read {addr:#07x}: error = {error}, expected {expect_error}")
        return rdata

    async def write(self, addr: int, value: int, expect_error: bool = False) -> None:
        _, error = await self.access(addr, True, value)
        if error != expect_error:
            raise AssertionError(f"write {addr:#07x} = {value:#010x}: error = {error}, "
                                 f"expected {expect_error}")

    async def read40(self, lo: int, hi: int) -> int:
        return await self.read(lo) | ((await self.read(hi)) & 0xFF) << 32
