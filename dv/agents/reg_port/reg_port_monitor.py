"""Passive monitor of a harness register port: takes the request from the port's inputs when
reg_go_i toggles and its answer when reg_done_count_o moves, and publishes the completed
access (RegPortItem) on its analysis port. One access is open at a time, as the port allows."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import Timer

from agents.reg_port.reg_port_item import RegPortItem


class RegPortMonitor(pyuvm.uvm_monitor):
    """ConfigDB: "dut"."""

    def build_phase(self):
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.open = None
        self.count = 0
        self.errors: list[str] = []

    async def run_phase(self):
        # The answer count starts from its random initial state and is cleared at time 0.
        await Timer(1, "ns")
        cocotb.start_soon(self._requests())
        cocotb.start_soon(self._answers())

    async def _requests(self):
        dut = self.dut
        while True:
            await dut.reg_go_i.value_change
            if self.open is not None:
                self.errors.append(f"access to {int(dut.reg_addr_i.value):#07x} started with "
                                   f"{self.open} unanswered")
            self.open = RegPortItem("observed", int(dut.reg_addr_i.value),
                                    bool(int(dut.reg_write_i.value)),
                                    int(dut.reg_wdata_i.value), int(dut.reg_wstrb_i.value))

    async def _answers(self):
        dut = self.dut
        while True:
            await dut.reg_done_count_o.value_change
            item = self.open
            self.open = None
            if item is None:
                self.errors.append("register answer without an access")
                continue
            item.rdata = int(dut.reg_rdata_o.value)
            item.error = bool(int(dut.reg_error_o.value))
            item.cycle = int(dut.core_cycle_o.value)
            self.count += 1
            self.ap.write(item)

    def check_phase(self):
        assert not self.errors, f"{self.get_full_name()}: {self.errors[0]}"
