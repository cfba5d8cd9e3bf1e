"""Register-port agent: sequencer, driver and passive monitor of a harness register port;
`ap` is the monitor's analysis port, `access()` runs one RegAccessSeq and returns its item."""

from __future__ import annotations

import pyuvm

from agents.reg_port.reg_access_seq import RegAccessSeq
from agents.reg_port.reg_port_driver import RegPortDriver
from agents.reg_port.reg_port_monitor import RegPortMonitor


class RegPortAgent(pyuvm.uvm_agent):
    def build_phase(self):
        super().build_phase()
        self.seqr = pyuvm.uvm_sequencer("seqr", self)
        self.driver = RegPortDriver("driver", self)
        self.monitor = RegPortMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.ap = self.monitor.ap

    async def run_access(self, addr: int, write: bool, wdata: int = 0, wstrb: int = 0xF):
        seq = RegAccessSeq("access", addr, write, wdata, wstrb)
        await seq.start(self.seqr)
        return seq.item
