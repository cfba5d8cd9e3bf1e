"""Environment of the acquisition unit harness: register agent, memory agent of the DMA read
client, map-sink agent with its monitor, handover agent, sample players, the scoreboard fed by
analysis FIFOs, and the cycle watchdog."""

from __future__ import annotations

import pyuvm

from env.acq.acq_ho_agent import AcqHoAgent
from env.acq.acq_map_agent import AcqMapAgent
from env.acq.acq_mem_agent import AcqMemAgent
from env.acq.acq_player import AcqPlayer
from env.acq.acq_reg_agent import AcqRegAgent
from env.acq.acq_scoreboard import AcqScoreboard
from env.common.watchdog import CycleWatchdog


class AcqEnv(pyuvm.uvm_env):
    def build_phase(self):
        self.regs = AcqRegAgent("regs", self)
        self.mem_agent = AcqMemAgent("mem_agent", self)
        self.map_agent = AcqMapAgent("map_agent", self)
        self.ho = AcqHoAgent("ho", self)
        self.player = AcqPlayer("player", self)
        self.sb = AcqScoreboard("sb", self)
        self.watchdog = CycleWatchdog("watchdog", self)

    def connect_phase(self):
        self.map_agent.monitor.ap.connect(self.sb.map_fifo.analysis_export)
        self.ho.ap.connect(self.sb.ho_fifo.analysis_export)
        self.mem_agent.ap.connect(self.sb.rd_fifo.analysis_export)
