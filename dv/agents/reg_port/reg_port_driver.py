"""Driver of a harness register port: presents an access on reg_addr_i, reg_write_i,
reg_wdata_i and reg_wstrb_i, toggles reg_go_i, and waits until reg_done_count_o moves; the
answer (reg_rdata_o, reg_error_o) goes back in the item."""

from __future__ import annotations

import pyuvm
from cocotb.triggers import RisingEdge


class RegPortDriver(pyuvm.uvm_driver):
    """ConfigDB: "dut"."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.go = 0

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.reg_go_i.value = 0
        dut.reg_addr_i.value = 0
        dut.reg_write_i.value = 0
        dut.reg_wdata_i.value = 0
        dut.reg_wstrb_i.value = 0

    async def run_phase(self):
        dut = self.dut
        while True:
            item = await self.seq_item_port.get_next_item()
            done = int(dut.reg_done_count_o.value)
            dut.reg_addr_i.value = item.addr
            dut.reg_write_i.value = int(item.write)
            dut.reg_wdata_i.value = item.wdata
            dut.reg_wstrb_i.value = item.wstrb
            self.go ^= 1
            dut.reg_go_i.value = self.go
            while int(dut.reg_done_count_o.value) == done:
                await RisingEdge(dut.clk_core_o)
            item.rdata = int(dut.reg_rdata_o.value)
            item.error = bool(int(dut.reg_error_o.value))
            item.cycle = int(dut.core_cycle_o.value)
            self.seq_item_port.item_done()
