"""Environment of the front-end unit tests: one RF-port agent per port, one write monitor and
scoreboard per band (on the harness's band writer outputs), the band event monitor and the cycle
watchdog."""

import pyuvm

from env.fe.band_evt_monitor import BandEvtMonitor
from env.common.bit_handle import BitHandle
from env.rf.rf_port_agent import RfPortAgent
from env.rf.rf_port_config import RfPortConfig
from env.sbuf.sbuf_scoreboard import SbufScoreboard
from env.sbuf.sbuf_wr_monitor import SbufWrMonitor
from env.common.watchdog import CycleWatchdog


class FeEnv(pyuvm.uvm_env):
    """ConfigDB (set by the test for "*"): "dut", "tb_cfg", "rf_ctrl", "watchdog_cycles"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        tb_cfg = cdb.get(self, "", "tb_cfg")
        cfg = tb_cfg.cfg
        cdb.set(self, "*", "watchdog_period_ps", tb_cfg.core_ps)
        cdb.set(self, "*", "num_bands", cfg["num_bands"])
        self.watchdog = CycleWatchdog("watchdog", self)
        self.evt = BandEvtMonitor("evt", self)
        self.rf = []
        for p in range(cfg["num_ports"]):
            bits = cfg["port_sample_bits"]
            cdb.set(self, f"rf{p}", "rf_cfg", RfPortConfig(p, bits, bits))
            self.rf.append(RfPortAgent(f"rf{p}", self))
        word_bits = 16 * cfg["sbuf_comp_bits"]
        self.wr_mon = []
        self.sb = []
        for b in range(cfg["num_bands"]):
            handles = (self.dut.clk_core_o, BitHandle(self.dut.band_wr_valid_o, b, 1),
                       BitHandle(self.dut.band_wr_sos_o, b, 1),
                       BitHandle(self.dut.band_wr_word_o, b * word_bits, word_bits))
            cdb.set(self, f"wr_mon{b}", "band", b)
            cdb.set(self, f"wr_mon{b}", "wr_handles", handles)
            cdb.set(self, f"wr_mon{b}", "wr_reset", self.dut.rst_core_ni)
            self.wr_mon.append(SbufWrMonitor(f"wr_mon{b}", self))
            self.sb.append(SbufScoreboard(f"sb{b}", self))

    def connect_phase(self):
        for mon, sb in zip(self.wr_mon, self.sb):
            mon.ap.connect(sb.analysis_export)

