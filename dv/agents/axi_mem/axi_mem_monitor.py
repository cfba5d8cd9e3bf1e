"""Passive monitor of the memory agent: publishes every AW, W, B, AR and R handshake of the
manager port on its analysis port as an AxiXferItem. The observation comes from a tap: by
default cocotbext-axi's channel monitors on the pins (AxiPinTap); a harness with transfer
counters gives its own tap (ConfigDB "axi_mem_tap"), which wakes once per handshake."""

from __future__ import annotations

import cocotb
import pyuvm

from agents.axi_mem.axi_pin_tap import AxiPinTap
from agents.axi_mem.axi_xfer_item import AxiXferItem


class AxiMemMonitor(pyuvm.uvm_monitor):
    def build_phase(self):
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        try:
            self.tap = pyuvm.ConfigDB().get(self, "", "axi_mem_tap")
        except pyuvm.UVMConfigItemNotFound:
            self.tap = None
        self.count = {kind: 0 for kind in ("aw", "w", "b", "ar", "r")}

    async def run_phase(self):
        tap = self.tap if self.tap is not None else AxiPinTap(self.dut)
        cocotb.start_soon(tap.run(self.publish))

    def publish(self, kind: str, cycle: int, time_ps: int, fields: dict) -> None:
        self.count[kind] += 1
        self.ap.write(AxiXferItem(kind, kind, cycle, time_ps, **fields))
