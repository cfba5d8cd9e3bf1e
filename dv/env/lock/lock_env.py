"""Environment of the lock unit's harness: the epoch driver with its sequencer, the passive
monitor of the transfer log, the register agent, the scoreboard fed by analysis FIFOs."""

from __future__ import annotations

import pyuvm

from env.lock.lock_driver import LockDriver
from env.lock.lock_monitor import LockMonitor
from env.lock.lock_reg_agent import LockRegAgent
from env.lock.lock_scoreboard import LockScoreboard


class LockEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.seqr = pyuvm.uvm_sequencer("seqr", self)
        self.driver = LockDriver("driver", self)
        self.monitor = LockMonitor("monitor", self)
        self.regs = LockRegAgent("regs", self)
        self.sb = LockScoreboard("sb", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.monitor.epoch_ap.connect(self.sb.epoch_fifo.analysis_export)
        self.monitor.out_ap.connect(self.sb.out_fifo.analysis_export)
        self.monitor.evt_ap.connect(self.sb.evt_fifo.analysis_export)
        self.monitor.reset_ap.connect(self.sb.reset_fifo.analysis_export)
