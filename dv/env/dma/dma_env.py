"""Environment of the results-DMA tests: the memory agent (the cooperative AxiRam or the
adversarial subordinate, as the configuration "axi_mem_cfg" says) with its monitor on the
harness's transfer counters, the register-port agent, the scoreboard fed by both monitors, the
core-side event monitor, the epoch-input driver, the map and snapshot beat drivers, the read
client and the cycle watchdog. The ConfigDB entries come from DmaTestBase."""

from __future__ import annotations

import pyuvm

from agents.axi_mem.axi_mem_agent import AxiMemAgent
from env.regs import regmap as rm
from env.dma.dma_beat_driver import DmaBeatDriver
from env.dma.dma_epoch_driver import DmaEpochDriver
from env.dma.dma_monitor import DmaMonitor
from env.dma.dma_read_client import DmaReadClient
from env.dma.dma_reg_port import DmaRegPort
from env.dma.dma_scoreboard import DmaScoreboard
from agents.axi_mem.axi_count_tap import AxiCountTap
from env.common.watchdog import CycleWatchdog


class DmaEnv(pyuvm.uvm_env):
    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        dut = cdb.get(self, "", "dut")
        cdb.set(self, "mem*", "axi_mem_background", True)
        cdb.set(self, "mem*", "axi_mem_tap", AxiCountTap(dut))
        self.mem = AxiMemAgent("mem", self)
        self.regs = DmaRegPort("regs", self)
        cdb.set(self, "*", "mem", self.mem)
        cdb.set(self, "*", "regs", self.regs)
        self.sb = DmaScoreboard("sb", self)
        cdb.set(self, "*", "scoreboard", self.sb)
        self.monitor = DmaMonitor("monitor", self)
        self.epoch = DmaEpochDriver("epoch", self)
        self.map = DmaBeatDriver("map", self)
        self.snap = DmaBeatDriver("snap", self)
        self.reader = DmaReadClient("reader", self)
        self.watchdog = CycleWatchdog("watchdog", self)

    def connect_phase(self):
        self.mem.ap.connect(self.sb.axi_export.analysis_export)
        self.regs.ap.connect(self.sb.reg_export.analysis_export)
        self.map.ring, self.map.prefix = rm.RING_MAP, "map"
        self.snap.ring, self.snap.prefix = rm.RING_SNAP, "snap"
