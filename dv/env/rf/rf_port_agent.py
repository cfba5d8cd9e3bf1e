"""RF-port agent: sequencer and playback driver of one sample port (active only; the samples a
port received are known from the items, so the agent needs no monitor)."""

import pyuvm

from env.rf.rf_port_driver import RfPortDriver


class RfPortAgent(pyuvm.uvm_agent):
    """ConfigDB: "rf_cfg" (RfPortConfig) and "rf_ctrl" (RfPlayerCtrl) for this agent."""

    def build_phase(self):
        self.cfg = pyuvm.ConfigDB().get(self, "", "rf_cfg")
        self.seqr = pyuvm.uvm_sequencer("seqr", self)
        self.driver = RfPortDriver("driver", self)

    def connect_phase(self):
        self.driver.cfg = self.cfg
        self.driver.ctrl = pyuvm.ConfigDB().get(self, "", "rf_ctrl")
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
